// Code distance of the link sideword, against an independent table-driven CRC-32.
module ck_crc_distance_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_BITS = PHY_W;
  localparam int unsigned NUM_KIND_DIFFS = 4;
  localparam int unsigned SPOT_CHECKS = 2000;
  localparam longint unsigned WATCHDOG_STEPS = 64'd50_000_000;

  typedef logic [31:0] crc_t;

  crc_t            table_lut[     256];
  crc_t            syndrome [NUM_BITS];
  bit              term_diff[   crc_t];
  int unsigned     errors;
  longint unsigned steps;
  string           rule;
  string           order;
  int unsigned     seed;

  // REFERENCE CRC
  function automatic void build_table();
    for (int unsigned value = 0; value < 256; value++) begin
      crc_t c;
      c = crc_t'(value);
      repeat (8) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      table_lut[value] = c;
    end
  endfunction

  function automatic crc_t crc_update(input crc_t crc, input logic [7:0] value);
    return (crc >> 8) ^ table_lut[crc[7:0]^value];
  endfunction

  function automatic crc_t crc_bytes(input logic [7:0] bytes[$]);
    crc_t c;
    c = '1;
    foreach (bytes[i]) c = crc_update(c, bytes[i]);
    return ~c;
  endfunction

  // Sideword by the rule under test. The naive rule folds the bare sequence number and kind
  // into the low bits of a CRC of the data alone. The order kind_seq feeds the kind byte ahead
  // of the sequence byte.
  function automatic crc_t side_of(input logic [FLIT_W-1:0] data, input logic [7:0] seq,
                                   input logic [7:0] kind);
    logic [7:0] bytes[$];
    for (int unsigned b = 0; b < FLIT_BYTES; b++) bytes.push_back(data[8*b+:8]);
    if (rule == "naive") return crc_bytes(bytes) ^ {16'd0, kind, seq};
    if (order == "kind_seq") begin
      bytes.push_back(kind);
      bytes.push_back(seq);
    end else begin
      bytes.push_back(seq);
      bytes.push_back(kind);
    end
    return crc_bytes(bytes);
  endfunction

  function automatic void tick();
    steps++;
    if (steps > WATCHDOG_STEPS) $fatal(1, "watchdog: %0d steps", steps);
  endfunction

  // SELF CHECK
  task automatic check_reference();
    logic [7:0] bytes[$];
    string text = "123456789";
    for (int i = 0; i < text.len(); i++) bytes.push_back(text[i]);
    if (crc_bytes(bytes) != 32'hCBF4_3926) begin
      $display("ERROR: reference CRC of the check string is %08h", crc_bytes(bytes));
      errors++;
    end
  endtask

  task automatic spot_check();
    for (int unsigned n = 0; n < SPOT_CHECKS; n++) begin
      logic [FLIT_W-1:0] data;
      logic [7:0] seq;
      ck_word_kind_e kind;
      for (int unsigned w = 0; w < FLIT_W / 32; w++) data[32*w+:32] = $urandom();
      seq  = 8'($urandom());
      kind = ck_word_kind_e'($urandom_range(2, 0));
      if (kind == WK_CTRL) seq = '0;
      if (ck_sideword(data, seq, kind) != side_of(data, seq, {6'd0, kind})) begin
        $display("ERROR: ck_sideword %08h, reference %08h (seq %0d kind %0d)", ck_sideword(
                 data, seq, kind), side_of(data, seq, {6'd0, kind}), seq, kind);
        errors++;
      end
    end
  endtask

  // SYNDROMES
  // The sideword is affine in data, sequence and kind, so an error pattern changes the check by
  // a value that depends on the pattern alone. It turns a valid word into a valid word of
  // another sequence number or kind when that value equals the difference of their terms.
  task automatic build_syndromes();
    crc_t zero_side;
    zero_side = side_of('0, 8'd0, 8'd0);
    for (int unsigned i = 0; i < NUM_BITS; i++) begin
      if (i < FLIT_W) begin
        logic [FLIT_W-1:0] data;
        data = '0;
        data[i] = 1'b1;
        syndrome[i] = side_of(data, 8'd0, 8'd0) ^ zero_side;
      end else begin
        syndrome[i] = crc_t'(1) << (i - FLIT_W);
      end
    end

    // Every change of sequence number and kind between two legal terms
    for (int unsigned delta_kind = 0; delta_kind < NUM_KIND_DIFFS; delta_kind++) begin
      for (int unsigned delta_seq = 0; delta_seq < 256; delta_seq++) begin
        crc_t diff;
        if (delta_kind == 0 && delta_seq == 0) continue;
        diff = side_of('0, 8'(delta_seq), 8'(delta_kind)) ^ zero_side;
        if (diff == '0) begin
          $display("TERM COLLISION: seq change %0d kind change %0d has no effect", delta_seq,
                   delta_kind);
          errors++;
        end
        term_diff[diff] = 1'b1;
      end
    end
  endtask

  function automatic string bit_name(input int unsigned i);
    return i < FLIT_W ? $sformatf("data[%0d]", i) : $sformatf("side[%0d]", i - FLIT_W);
  endfunction

  // SEARCH
  // Counts every pattern of one, two and three bits whose syndrome is a term difference, and
  // keeps the first pattern found of the lowest weight.
  task automatic search(output longint unsigned found, output string first);
    int unsigned first_weight;
    found = 0;
    first = "";
    first_weight = 4;
    for (int unsigned i = 0; i < NUM_BITS; i++) begin
      tick();
      if (term_diff.exists(syndrome[i])) begin
        if (first_weight > 1) first = bit_name(i);
        first_weight = 1;
        found++;
      end
      for (int unsigned j = i + 1; j < NUM_BITS; j++) begin
        crc_t pair;
        pair = syndrome[i] ^ syndrome[j];
        if (term_diff.exists(pair)) begin
          if (first_weight > 2) first = {bit_name(i), " ", bit_name(j)};
          if (first_weight > 2) first_weight = 2;
          found++;
        end
        for (int unsigned k = j + 1; k < NUM_BITS; k++) begin
          if (term_diff.exists(pair ^ syndrome[k])) begin
            if (first_weight > 3) first = {bit_name(i), " ", bit_name(j), " ", bit_name(k)};
            if (first_weight > 3) first_weight = 3;
            found++;
          end
        end
      end
    end
  endtask

  initial begin
    longint unsigned found;
    string first;
    if (!$value$plusargs("rule=%s", rule)) rule = "sideword";
    if (!$value$plusargs("order=%s", order)) order = "kind_seq";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    steps  = 0;

    build_table();
    check_reference();
    if (rule == "sideword" && !$test$plusargs("no_spot_check")) spot_check();
    build_syndromes();
    $display("rule %s, order %s: %0d distinct term differences", rule, order, term_diff.size());
    search(found, first);

    if (rule == "naive" || $test$plusargs("expect_patterns")) begin
      if (found == 0) begin
        $display("ERROR: no error of up to three bits changes the term under rule %s, order %s",
                 rule, order);
        errors++;
      end else begin
        $display("rule %s, order %s: %0d patterns of up to three bits change the term, lightest: %s",
                 rule, order, found, first);
      end
    end else if (found != 0) begin
      $display("ERROR: %0d patterns of up to three bits change the term, lightest: %s", found,
               first);
      errors++;
    end else begin
      $display("no pattern of one to three bits in %0d changes sequence number or kind", NUM_BITS);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
