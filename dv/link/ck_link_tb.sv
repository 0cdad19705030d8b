// Two link ends joined by the PHY model, with router models, scoreboards and directed tests.
module ck_link_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned ID_LSB = 160;
  localparam int unsigned UP_TIMEOUT = 3000;
  localparam int unsigned DRAIN_TIMEOUT = 20000;
  localparam int unsigned CREDIT_SETTLE = 200;
  localparam int unsigned KEEPALIVE_SETTLE = 700;  // keepalive interval of 256, twice, and the loop
  localparam int unsigned RANDOM_PACKETS_MIN = 1000;
  localparam int unsigned RANDOM_PACKETS_MAX = 1500;
  localparam int unsigned RANDOM_ONE_IN_MIN = 400;
  localparam int unsigned RANDOM_ONE_IN_MAX = 1200;
  localparam int unsigned RANDOM_FORCED = 8;  // corrupted words per direction
  localparam int unsigned RANDOM_FORCED_SPAN = 4000;  // words
  localparam int unsigned RANDOM_MIN_ERRORS = 8;  // corrupted words reaching each receiver
  localparam int unsigned RANDOM_QUIET = 100;  // cycles without errors before the counts

  // PACKET RECORD
  class packet_c;
    int unsigned id;
    int unsigned vc;
    int unsigned len;
    ck_flit_t    flits                                                [$];
    logic        cut;  // the sending side was reset inside the packet
  endclass

  // CLOCK, RESETS AND ENABLES
  logic            clk;
  logic            phy_rst_n;
  logic            rst_n                         [NUM_SIDES];
  logic            enable                        [NUM_SIDES];
  longint unsigned cycle;
  longint unsigned watchdog_limit = 200000;
  int unsigned     credit_settle = CREDIT_SETTLE;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // LINK SIGNALS
  ck_link_status_t                                 status       [NUM_SIDES];
  ck_phy_tx_t                                      phy_tx       [NUM_SIDES];
  ck_phy_rx_t                                      phy_rx       [NUM_SIDES];
  logic                                            tx_valid     [NUM_SIDES];
  ck_flit_t                                        tx_flit      [NUM_SIDES];
  logic                                            tx_ready     [NUM_SIDES];
  logic            [NUM_VCS-1:0][CREDIT_CNT_W-1:0] tx_credit    [NUM_SIDES];
  logic                                            tx_restart   [NUM_SIDES];
  logic                                            tx_load      [NUM_SIDES];
  logic            [NUM_VCS-1:0][       OCC_W-1:0] tx_load_count[NUM_SIDES];
  logic                                            rx_valid     [NUM_SIDES];
  ck_flit_t                                        rx_flit      [NUM_SIDES];
  logic                                            rx_free_valid[NUM_SIDES];
  ck_vc_t                                          rx_free_vc   [NUM_SIDES];
  logic            [NUM_VCS-1:0][       OCC_W-1:0] rx_occupancy [NUM_SIDES];
  ck_link_evt_t                                    evt          [NUM_SIDES];
  logic                                            link_up      [NUM_SIDES];
  ck_link_pwr_ctl_t                                pwr_ctl      [NUM_SIDES];
  ck_link_pwr_t                                    pwr          [NUM_SIDES];

  // DESIGN AND ROUTER MODELS
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    assign link_up[side] = status[side].state == LINK_UP;

    ck_link link (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .enable       (enable[side]),
        .status       (status[side]),
        .phy_tx       (phy_tx[side]),
        .phy_rx       (phy_rx[side]),
        .tx_valid     (tx_valid[side]),
        .tx_flit      (tx_flit[side]),
        .tx_ready     (tx_ready[side]),
        .tx_credit    (tx_credit[side]),
        .tx_restart   (tx_restart[side]),
        .tx_load      (tx_load[side]),
        .tx_load_count(tx_load_count[side]),
        .rx_valid     (rx_valid[side]),
        .rx_flit      (rx_flit[side]),
        .rx_free_valid(rx_free_valid[side]),
        .rx_free_vc   (rx_free_vc[side]),
        .rx_occupancy (rx_occupancy[side]),
        .pwr_ctl      (pwr_ctl[side]),
        .pwr          (pwr[side]),
        .evt          (evt[side])
    );

    ck_link_tb_source #(
        .SIDE(side)
    ) source (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .link_up      (link_up[side]),
        .tx_valid     (tx_valid[side]),
        .tx_flit      (tx_flit[side]),
        .tx_ready     (tx_ready[side]),
        .tx_credit    (tx_credit[side]),
        .tx_restart   (tx_restart[side]),
        .tx_load      (tx_load[side]),
        .tx_load_count(tx_load_count[side])
    );

    ck_link_tb_sink #(
        .SIDE(side)
    ) sink (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .rx_valid     (rx_valid[side]),
        .rx_flit      (rx_flit[side]),
        .rx_free_valid(rx_free_valid[side]),
        .rx_free_vc   (rx_free_vc[side]),
        .rx_occupancy (rx_occupancy[side])
    );
  end

  ck_phy_bfm #(
      .LATENCY(10)
  ) phy (
      .clk  (clk),
      .rst_n(phy_rst_n),
      .a_tx (phy_tx[0]),
      .a_rx (phy_rx[0]),
      .b_tx (phy_tx[1]),
      .b_rx (phy_rx[1])
  );

  // SCOREBOARD
  // Direction d runs from side d to side 1 - d. The link is one FIFO per direction, so packets
  // must arrive in the order their headers were taken, each exactly once. Packets below
  // loss_ok_below were in flight at a reset and may be lost or completed with poisoned filler.
  packet_c     sent         [NUM_SIDES] [$];
  packet_c     by_id        [NUM_SIDES] [int unsigned];
  packet_c     sending      [NUM_SIDES];
  packet_c     receiving    [NUM_SIDES];
  int unsigned receive_index[NUM_SIDES];
  int unsigned loss_ok_below[NUM_SIDES];
  int unsigned delivered    [NUM_SIDES];
  int unsigned lost         [NUM_SIDES];
  int unsigned filled       [NUM_SIDES];
  int unsigned errors;
  int unsigned evt_count    [NUM_SIDES] [string];
  logic        rx_busy      [NUM_SIDES];

  function automatic int unsigned id_of(input ck_flit_t flit);
    return flit.data[ID_LSB+:24];
  endfunction

  task automatic fail(input string message);
    $display("ERROR [%0d]: %s", cycle, message);
    errors++;
  endtask

  function automatic void permit_loss(input int unsigned dir);
    int unsigned started;
    started = dir == 0 ? g_side[0].source.next_id : g_side[1].source.next_id;
    if (started > loss_ok_below[dir]) loss_ok_below[dir] = started;
  endfunction

  // Transmit side, read before the edge updates anything
  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (!rst_n[side]) begin
        // Flops take the asynchronous reset at the first edge when reset starts at time zero
        if (cycle > 1 && tx_ready[side]) fail($sformatf("side %0d tx_ready high in reset", side));
        if (cycle > 1 && rx_valid[side]) fail($sformatf("side %0d rx_valid high in reset", side));
        if (sending[side] != null) begin
          sending[side].cut = 1'b1;
          sending[side] = null;
        end
        receiving[side] = null;
        rx_busy[side]   = 1'b0;
        permit_loss(side);
        permit_loss(1 - side);
        continue;
      end
      // After a partner reset the link takes the rest of the open packet and drops it
      if (tx_ready[side] && !link_up[side] && sending[side] == null) begin
        fail($sformatf("side %0d tx_ready high while the link is not up", side));
      end
      if (tx_restart[side]) begin
        permit_loss(side);
        permit_loss(1 - side);
      end
      if (tx_valid[side] && tx_ready[side]) begin
        ck_flit_t flit;
        flit = tx_flit[side];
        if (flit.head) begin
          packet_c packet;
          ck_hdr_flit_t header;
          header = flit.data;
          packet = new();
          packet.id = id_of(flit);
          packet.vc = flit.vc;
          packet.len = 32'(header.hdr.route.len);
          packet.cut = 1'b0;
          sent[side].push_back(packet);
          by_id[side][packet.id] = packet;
          sending[side] = packet;
        end
        if (sending[side] == null) begin
          fail($sformatf("side %0d payload taken outside a packet", side));
        end else begin
          sending[side].flits.push_back(flit);
          if (flit.tail) sending[side] = null;
        end
      end
    end
  end

  // Receive side
  task automatic receive_flit(input int unsigned side, input ck_flit_t flit);
    int unsigned dir;
    packet_c expected;
    dir = 1 - side;

    if (flit.head) begin
      int unsigned id;
      if (receiving[side] != null) fail($sformatf("side %0d header inside a packet", side));
      id = id_of(flit);
      while (sent[dir].size() != 0 && sent[dir][0].id != id) begin
        if (sent[dir][0].id >= loss_ok_below[dir]) begin
          fail($sformatf("dir %0d packet %0d lost", dir, sent[dir][0].id));
        end
        lost[dir]++;
        void'(sent[dir].pop_front());
      end
      if (sent[dir].size() == 0) begin
        fail($sformatf("dir %0d packet %0d not expected (duplicate or unknown)", dir, id));
        receiving[side] = null;
        rx_busy[side]   = 1'b1;
        return;
      end
      receiving[side] = sent[dir].pop_front();
      receive_index[side] = 0;
      rx_busy[side] = 1'b1;
    end

    if (!rx_busy[side]) begin
      fail($sformatf("side %0d payload outside a packet", side));
      return;
    end
    expected = receiving[side];
    if (expected == null) begin
      if (flit.tail) rx_busy[side] = 1'b0;
      return;
    end

    if (32'(flit.vc) != expected.vc) begin
      fail($sformatf(
           "dir %0d packet %0d flit %0d VC %0d, expected %0d",
           dir,
           expected.id,
           receive_index[side],
           flit.vc,
           expected.vc
           ));
    end
    if (flit.tail != (receive_index[side] == expected.len)) begin
      fail($sformatf(
           "dir %0d packet %0d tail at flit %0d of %0d",
           dir,
           expected.id,
           receive_index[side],
           expected.len
           ));
    end
    if (receive_index[side] >= expected.flits.size()) begin
      if (!flit.poison || expected.id >= loss_ok_below[dir]) begin
        fail($sformatf(
             "dir %0d packet %0d flit %0d was never sent and is not poisoned filler",
             dir,
             expected.id,
             receive_index[side]
             ));
      end
    end else begin
      ck_flit_t want;
      want = expected.flits[receive_index[side]];
      if (flit.poison && !want.poison) begin
        if (expected.id >= loss_ok_below[dir]) begin
          fail($sformatf(
               "dir %0d packet %0d flit %0d poisoned", dir, expected.id, receive_index[side]));
        end
      end else if (flit.poison != want.poison) begin
        fail($sformatf(
             "dir %0d packet %0d flit %0d lost its poison", dir, expected.id, receive_index[side]));
      end else if (flit.head ? flit.data[191:0] != want.data[191:0] : flit.data != want.data) begin
        fail($sformatf(
             "dir %0d packet %0d flit %0d data differs", dir, expected.id, receive_index[side]));
      end
    end
    if (flit.poison && !(receive_index[side] < expected.flits.size() &&
                         expected.flits[receive_index[side]].poison)) begin
      if (flit.tail) filled[dir]++;
    end

    receive_index[side]++;
    if (flit.tail) begin
      delivered[dir]++;
      receiving[side] = null;
      rx_busy[side]   = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (rst_n[side] && rx_valid[side]) receive_flit(side, rx_flit[side]);
    end
  end

  // Events
  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (rst_n[side]) begin
        if (evt[side].crc_error) evt_count[side]["crc_error"]++;
        if (evt[side].seq_error) evt_count[side]["seq_error"]++;
        if (evt[side].replay) evt_count[side]["replay"]++;
        if (evt[side].retrain) evt_count[side]["retrain"]++;
        if (evt[side].lost_word) evt_count[side]["lost_word"]++;
        if (evt[side].partner_reset) evt_count[side]["partner_reset"]++;
        if (evt[side].lost_packet) evt_count[side]["lost_packet"]++;
      end
    end
  end

  function automatic int unsigned events(input int unsigned side, input string name);
    return evt_count[side].exists(name) ? evt_count[side][name] : 0;
  endfunction

  // WORD WATCH
  // Finds what a word on the wire is, for corrupting the right one.
  typedef enum int {
    W_NONE,
    W_HEADER,
    W_PAYLOAD,
    W_CARRIER,
    W_NAK,
    W_REPLAY,
    W_TRAIN,
    W_OTHER_CTL
  } wire_kind_e;

  function automatic wire_kind_e wire_kind(input int unsigned dir);
    ck_phy_word_t word;
    ck_ctl_word_t control;
    packet_c packet;
    int unsigned id;
    if (!phy_tx[dir].valid) return W_NONE;
    word = phy_tx[dir].word;
    if (ck_sideword(word.data, '0, WK_CTRL) == word.side) begin
      control = word.data;
      case (control.ctl)
        CTL_CARRIER: return W_CARRIER;
        CTL_NAK: return W_NAK;
        CTL_REPLAY: return W_REPLAY;
        CTL_TRAIN: return W_TRAIN;
        default: return W_OTHER_CTL;
      endcase
    end
    id = word.data[ID_LSB+:24];
    if (by_id[dir].exists(id)) begin
      packet = by_id[dir][id];
      if (packet.flits.size() != 0 && packet.flits[0].data[191:0] == word.data[191:0]) begin
        return W_HEADER;
      end
    end
    return W_PAYLOAD;
  endfunction

  // Corrupts the count-th word of the given kind that dir sends from now, at data bit bit_index.
  task automatic corrupt_next(input int unsigned dir, input wire_kind_e kind,
                              input int unsigned count, input int unsigned bit_index,
                              input int unsigned timeout);
    int unsigned seen;
    seen = 0;
    for (int unsigned n = 0; n < timeout; n++) begin
      @(negedge clk);
      if (wire_kind(dir) == kind) begin
        seen++;
        if (seen == count) begin
          phy.corrupt_word(dir, 0, bit_index);
          $display("[%0d] corrupted a %s word of dir %0d at bit %0d", cycle, kind.name(), dir,
                   bit_index);
          return;
        end
      end
    end
    fail($sformatf("no %s word on dir %0d within %0d cycles", kind.name(), dir, timeout));
  endtask

  task automatic wait_word(input int unsigned dir, input wire_kind_e kind,
                           input int unsigned timeout);
    for (int unsigned n = 0; n < timeout; n++) begin
      @(negedge clk);
      if (wire_kind(dir) == kind) return;
    end
    fail($sformatf("no %s word on dir %0d within %0d cycles", kind.name(), dir, timeout));
  endtask

  // WIRE MONITOR
  // Checks every word each side puts on phy_tx against the framing rules, independently of the
  // receiver: only valid words, sequenced words in order except after a REPLAY marker, nothing
  // while in reset, disabled or in the quiet time after reset.
  localparam int unsigned QUIET_CYCLES = 1280;

  logic            wire_known   [NUM_SIDES];
  logic [7:0]      wire_next    [NUM_SIDES];
  longint unsigned released_at  [NUM_SIDES];
  int unsigned     disabled_for [NUM_SIDES];
  int unsigned     wire_count   [NUM_SIDES] [string];
  logic            wire_check_on = 1'b1;
  logic            was_up       [NUM_SIDES];  // sent a word other than TRAIN since reset
  logic            resume_due   [NUM_SIDES];  // back in training, no REPLAY yet
  int unsigned     resumes      [NUM_SIDES];  // returns from training that began with REPLAY

  function automatic logic [31:0] crc_prefix(input logic [FLIT_W-1:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < FLIT_BYTES; byte_index++) begin
      crc = ck_crc32_update(crc, data[8*byte_index+:8]);
    end
    return crc;
  endfunction

  function automatic int unsigned wire_words(input int unsigned side, input string name);
    return wire_count[side].exists(name) ? wire_count[side][name] : 0;
  endfunction

  function automatic void clear_wire_counts();
    for (int side = 0; side < NUM_SIDES; side++) wire_count[side].delete();
  endfunction

  task automatic check_wire_word(input int unsigned side, input ck_phy_word_t word);
    logic [31:0] prefix;
    logic [31:0] kind_crc[2];
    int found_seq;
    int found_kind;
    prefix = crc_prefix(word.data);
    if (~ck_crc32_update(ck_crc32_update(prefix, 8'(WK_CTRL)), 8'd0) == word.side) begin
      ck_ctl_word_t control;
      control = word.data;
      wire_count[side][control.ctl.name()]++;
      if (control.ctl == CTL_REPLAY) begin
        wire_known[side] = 1'b1;
        wire_next[side]  = control.arg;
      end
      return;
    end
    kind_crc[0] = ck_crc32_update(prefix, 8'(WK_SEQ));
    kind_crc[1] = ck_crc32_update(prefix, 8'(WK_POISON));
    found_seq = -1;
    found_kind = 0;
    for (int kind = 0; kind < 2 && found_seq < 0; kind++) begin
      if (~ck_crc32_update(kind_crc[kind], wire_next[side]) == word.side) begin
        found_seq  = wire_next[side];
        found_kind = kind;
      end
    end
    for (int seq = 0; seq < 256 && found_seq < 0; seq++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (~ck_crc32_update(kind_crc[kind], 8'(seq)) == word.side) begin
          found_seq  = seq;
          found_kind = kind;
        end
      end
    end
    if (found_seq < 0) begin
      fail($sformatf("side %0d sent a word that matches no kind and sequence number", side));
      return;
    end
    wire_count[side]["SEQUENCED"]++;
    if (wire_known[side] && 8'(found_seq) != wire_next[side]) begin
      fail($sformatf("side %0d sent sequence number %0d, expected %0d without a REPLAY marker",
                     side, found_seq, wire_next[side]));
    end
    wire_known[side] = 1'b1;
    wire_next[side]  = 8'(found_seq + 1);
  endtask

  // CORRUPTED WORDS
  // Words that reach a receiver with an injected error, direction d to side 1 - d. A word whose
  // sideword still matches a kind and a sequence number is not counted, because a random error
  // can hit the same bit as a forced one and restore the word.
  int unsigned corrupt_delivered[NUM_SIDES];

  function automatic logic word_intact(input ck_phy_word_t word);
    logic [31:0] prefix;
    logic [31:0] kind_crc[2];
    prefix = crc_prefix(word.data);
    if (~ck_crc32_update(ck_crc32_update(prefix, 8'(WK_CTRL)), 8'd0) == word.side) return 1'b1;
    kind_crc[0] = ck_crc32_update(prefix, 8'(WK_SEQ));
    kind_crc[1] = ck_crc32_update(prefix, 8'(WK_POISON));
    for (int seq = 0; seq < 256; seq++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (~ck_crc32_update(kind_crc[kind], 8'(seq)) == word.side) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    for (int dir = 0; dir < NUM_SIDES; dir++) begin
      if (rst_n[1-dir] && phy.out_lane[dir].valid && phy.out_lane[dir].flipped &&
          !word_intact(phy.out_lane[dir].word)) begin
        corrupt_delivered[dir]++;
      end
    end
  end

  // Every return from training after the first bring-up must send REPLAY before any sequenced
  // word, even with nothing to resend.
  task automatic check_resume(input int unsigned side);
    case (wire_kind(side))
      W_TRAIN: if (was_up[side]) resume_due[side] = 1'b1;
      W_REPLAY: begin
        if (resume_due[side]) resumes[side]++;
        resume_due[side] = 1'b0;
        was_up[side] = 1'b1;
      end
      W_HEADER, W_PAYLOAD: begin
        if (resume_due[side]) begin
          fail($sformatf("side %0d resumed after training without a REPLAY", side));
        end
        resume_due[side] = 1'b0;
        was_up[side] = 1'b1;
      end
      default: was_up[side] = 1'b1;
    endcase
  endtask

  task automatic expect_resumes(input int unsigned side, input int unsigned least);
    if (resumes[side] < least) begin
      fail($sformatf("side %0d resumed %0d times with a REPLAY, expected at least %0d", side,
                     resumes[side], least));
    end
  endtask

  // Both sides back up with a REPLAY first, and no packet lost
  task automatic expect_clean_resume();
    for (int side = 0; side < NUM_SIDES; side++) expect_resumes(side, 1);
    for (int side = 0; side < NUM_SIDES; side++) expect_no_events(side, "lost_packet");
  endtask

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (!rst_n[side]) begin
        if (cycle > 1 && phy_tx[side].valid) fail($sformatf("side %0d phy_tx valid in reset", side));
        wire_known[side]  = 1'b1;
        wire_next[side]   = '0;
        released_at[side] = cycle + 1;
        was_up[side]      = 1'b0;
        resume_due[side]  = 1'b0;
        continue;
      end
      disabled_for[side] = enable[side] ? 0 : disabled_for[side] + 1;
      // The survivor of a partner reset restarts its numbering from what the partner expects.
      if (evt[side].partner_reset) wire_known[side] = 1'b0;
      if (!phy_tx[side].valid || !wire_check_on) continue;
      if (cycle < released_at[side] + QUIET_CYCLES) begin
        fail($sformatf("side %0d sent a word %0d cycles after its reset", side,
                       cycle - released_at[side]));
      end
      if (disabled_for[side] > 2) fail($sformatf("side %0d sent a word while disabled", side));
      check_resume(side);
      check_wire_word(side, phy_tx[side].word);
    end
  end

  // POWER MANAGER MODEL
  // One torus port of the power manager per side: the idle count, the entry request and the
  // demand that wakes the port or refuses the partner's request.
  int unsigned pwr_idle = 0;  // PWR_IDLE, zero disables low power
  logic        force_wake    [NUM_SIDES] = '{1'b0, 1'b0};  // demand without traffic
  logic        override_ctl  [NUM_SIDES] = '{1'b0, 1'b0};  // the test drives pwr_ctl itself
  ck_link_pwr_ctl_t override_value[NUM_SIDES];
  int unsigned idle_count    [NUM_SIDES];
  int unsigned entries       [NUM_SIDES];
  int unsigned refusals      [NUM_SIDES];
  int unsigned wake_errors   [NUM_SIDES];

  function automatic logic out_demand(input int unsigned side);
    return side == 0 ? !g_side[0].source.done() : !g_side[1].source.done();
  endfunction

  function automatic logic in_empty(input int unsigned side);
    return side == 0 ? g_side[0].sink.empty() : g_side[1].sink.empty();
  endfunction

  function automatic logic port_idle(input int unsigned side);
    return !out_demand(side) && in_empty(side) && link_up[side] && pwr[side].state == PWR_ON &&
           pwr[side].idle;
  endfunction

  function automatic int unsigned idle_limit();
    return pwr_idle != 0 && pwr_idle < 16 ? 16 : pwr_idle;
  endfunction

  always @(negedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      logic idle;
      ck_link_pwr_ctl_t control;
      if (!rst_n[side]) begin
        idle_count[side] = 0;
        pwr_ctl[side] = '0;
        continue;
      end
      idle = port_idle(side);
      control.request = idle && pwr_idle != 0 && idle_count[side] >= idle_limit();
      control.wake = out_demand(side) || !in_empty(side) || pwr_idle == 0 || force_wake[side];
      control.ram_sleep = pwr[side].state == PWR_LOW;
      idle_count[side] = idle && !pwr[side].refused && pwr_idle != 0 ? idle_count[side] + 1 : 0;
      pwr_ctl[side] = override_ctl[side] ? override_value[side] : control;
    end
  end

  // POWER CHECKS
  // The sideband and the port state follow the Power rules of the specification.
  logic            lp_req_d      [NUM_SIDES];
  logic            lp_ack_seen   [NUM_SIDES];
  longint unsigned lp_rise_cycle [NUM_SIDES];
  logic            lp_quiet      [NUM_SIDES];  // from lp_req rising until training
  ck_pwr_state_e   state_d       [NUM_SIDES];
  longint unsigned wake_demand_at[NUM_SIDES];
  logic            wake_timing   [NUM_SIDES];
  longint unsigned wake_latency  [NUM_SIDES][$];

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (!rst_n[side]) begin
        lp_req_d[side] = 1'b0;
        lp_quiet[side] = 1'b0;
        state_d[side] = PWR_ON;
        wake_timing[side] = 1'b0;
        continue;
      end
      if (phy_tx[side].lp_req && !lp_req_d[side]) begin
        if (phy_tx[side].valid) begin
          fail($sformatf("side %0d raised lp_req with valid high (status %s, port %s)", side,
                         status[side].state.name(), pwr[side].state.name()));
        end
        lp_rise_cycle[side] = cycle;
        lp_ack_seen[side] = 1'b0;
        // A link training without lock pulses lp_req to wake its partner, in state training.
        lp_quiet[side] = !(status[side].state inside {LINK_TRAIN, LINK_DOWN});
        if (lp_quiet[side] && pwr_idle == 0 && !override_ctl[side])
          fail($sformatf("side %0d raised lp_req with low power disabled", side));
      end
      if (phy_tx[side].lp_req && phy_rx[side].lp_ack) lp_ack_seen[side] = 1'b1;
      if (!phy_tx[side].lp_req && lp_req_d[side] && !lp_ack_seen[side] &&
          cycle - lp_rise_cycle[side] < 256 && status[side].state == LINK_LOW) begin
        fail($sformatf("side %0d dropped lp_req before lp_ack rose", side));
      end
      if (lp_quiet[side] && status[side].state inside {LINK_TRAIN, LINK_DOWN}) lp_quiet[side] = 1'b0;
      if (lp_quiet[side] && phy_tx[side].valid && status[side].state == LINK_LOW)
        fail($sformatf("side %0d sent a word in low power", side));
      if (lp_quiet[side] && status[side].state != LINK_LOW)
        fail($sformatf("side %0d status %s while its lp_req is up or its wake unfinished", side,
                       status[side].state.name()));
      if (pwr[side].state == PWR_ENTRY && tx_ready[side])
        fail($sformatf("side %0d takes flits during the entry handshake", side));
      if (pwr[side].state inside {PWR_LOW, PWR_WAKE} && tx_ready[side])
        fail($sformatf("side %0d takes flits in low power", side));
      if (pwr[side].state == PWR_LOW && state_d[side] != PWR_LOW) entries[side]++;
      if (pwr[side].refused) refusals[side]++;
      if (pwr[side].wake_error) wake_errors[side]++;

      // Wake latency: from demand on a sleeping port to its first sequenced word
      if (pwr[side].state == PWR_LOW && pwr_ctl[side].wake && out_demand(side) &&
          !wake_timing[side]) begin
        wake_timing[side] = 1'b1;
        wake_demand_at[side] = cycle;
      end
      lp_req_d[side] = phy_tx[side].lp_req;
      state_d[side]  = pwr[side].state;
    end
  end

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (rst_n[side] && wake_timing[side] && phy_tx[side].valid &&
          wire_kind(side) inside {W_HEADER, W_PAYLOAD}) begin
        wake_latency[side].push_back(cycle - wake_demand_at[side]);
        $display("[%0d] side %0d first flit %0d cycles after demand woke it", cycle, side,
                 cycle - wake_demand_at[side]);
        wake_timing[side] = 1'b0;
      end
    end
  end

  logic lp_trace = 1'b0;
  ck_link_state_e status_d[NUM_SIDES];

  always @(posedge clk) begin
    if (lp_trace) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (rst_n[side] && phy_tx[side].valid && wire_kind(side) == W_OTHER_CTL) begin
          ck_ctl_word_t control;
          control = phy_tx[side].word.data;
          $display("[%0d] side %0d sends %s %0d", cycle, side, control.ctl.name(), control.arg);
        end
        if (pwr[side].state != state_d[side] || status[side].state != status_d[side] ||
            phy_tx[side].lp_req != lp_req_d[side]) begin
          $display("[%0d] side %0d port %s status %s lp_req %0d lp_ack %0d lock %0d wake_det %0d",
                   cycle, side, pwr[side].state.name(), status[side].state.name(),
                   phy_tx[side].lp_req, phy_rx[side].lp_ack, phy_rx[side].lock,
                   phy_rx[side].wake_det);
        end
        status_d[side] = status[side].state;
      end
    end
  end

  function automatic logic both_low();
    return pwr[0].state == PWR_LOW && pwr[1].state == PWR_LOW;
  endfunction

  task automatic wait_both_low(input string what, input int unsigned timeout);
    for (int unsigned n = 0; n < timeout; n++) begin
      @(negedge clk);
      if (both_low()) return;
    end
    fail($sformatf("both sides not in low power %0d cycles after %s (states %s %s)", timeout,
                   what, pwr[0].state.name(), pwr[1].state.name()));
  endtask

  task automatic wait_sources_done(input int unsigned timeout);
    for (int unsigned n = 0; n < timeout && !sources_done(); n++) @(negedge clk);
  endtask

  task automatic power_summary();
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display("side %0d power: %0d entries, %0d refusals, %0d wake errors, LP words REQ %0d ACK %0d NAK %0d",
               side, entries[side], refusals[side], wake_errors[side],
               wire_words(side, "CTL_LP_REQ"), wire_words(side, "CTL_LP_ACK"),
               wire_words(side, "CTL_LP_NAK"));
    end
  endtask

  // BRING-UP AND DRAIN
  task automatic reset_all(input logic enable_during_reset);
    phy_rst_n = 1'b0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      rst_n[side]  = 1'b0;
      enable[side] = enable_during_reset;
    end
    repeat (8) @(posedge clk);
    @(negedge clk);
    phy_rst_n = 1'b1;
    rst_n[0]  = 1'b1;
    rst_n[1]  = 1'b1;
  endtask

  task automatic wait_up(input string what);
    for (int unsigned n = 0; n < UP_TIMEOUT; n++) begin
      @(negedge clk);
      if (link_up[0] && link_up[1]) return;
    end
    fail($sformatf(
         "links not up %0d cycles after %s (states %s %s)",
         UP_TIMEOUT,
         what,
         status[0].state.name(),
         status[1].state.name()
         ));
  endtask

  task automatic bring_up();
    reset_all(1'b0);
    repeat (5) @(negedge clk);
    enable[0] = 1'b1;
    enable[1] = 1'b1;
    wait_up("enable");
  endtask

  function automatic void sink_delay(input int unsigned side, input int unsigned low,
                                     input int unsigned high);
    if (side == 0) begin
      g_side[0].sink.min_delay = low;
      g_side[0].sink.max_delay = high;
    end else begin
      g_side[1].sink.min_delay = low;
      g_side[1].sink.max_delay = high;
    end
  endfunction

  task automatic send(input int unsigned count_a, input int unsigned count_b);
    g_side[0].source.packets_to_send = g_side[0].source.next_id + count_a;
    g_side[1].source.packets_to_send = g_side[1].source.next_id + count_b;
  endtask

  function automatic logic sources_done();
    return g_side[0].source.done() && g_side[1].source.done();
  endfunction

  function automatic logic all_received(input int unsigned dir);
    foreach (sent[dir][i]) begin
      if (sent[dir][i].id >= loss_ok_below[dir]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Waits for every packet to arrive and every credit to return, then checks the counts.
  task automatic drain();
    int unsigned n;
    for (n = 0; n < DRAIN_TIMEOUT; n++) begin
      @(negedge clk);
      if (sources_done() && all_received(
              0
          ) && all_received(
              1
          ) && g_side[0].sink.idle() && g_side[1].sink.idle()) begin
        break;
      end
    end
    if (n == DRAIN_TIMEOUT) begin
      fail($sformatf("not drained: %0d and %0d packets outstanding", sent[0].size(), sent[1].size()
           ));
      foreach (sent[0][i]) $display("  dir 0 outstanding packet %0d", sent[0][i].id);
      foreach (sent[1][i]) $display("  dir 1 outstanding packet %0d", sent[1][i].id);
    end
    repeat (credit_settle) @(negedge clk);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (g_side[0].source.owed[v] != 0)
        fail($sformatf("side 0 VC %0d owes %0d credits at the end", v, g_side[0].source.owed[v]));
      if (g_side[1].source.owed[v] != 0)
        fail($sformatf("side 1 VC %0d owes %0d credits at the end", v, g_side[1].source.owed[v]));
    end
    foreach (sent[0][i]) lost[0]++;
    foreach (sent[1][i]) lost[1]++;
  endtask

  task automatic expect_events(input int unsigned side, input string name,
                               input int unsigned least);
    if (events(side, name) < least) begin
      fail($sformatf(
           "side %0d counted %0d %s events, expected at least %0d",
           side,
           events(
               side, name
           ),
           name,
           least
           ));
    end
  endtask

  task automatic expect_no_events(input int unsigned side, input string name);
    if (events(side, name) != 0) begin
      fail($sformatf("side %0d counted %0d %s events, expected none", side, events(side, name), name
           ));
    end
  endtask

  task automatic wait_mid_packet(input int unsigned side, input int unsigned timeout);
    for (int unsigned n = 0; n < timeout; n++) begin
      @(negedge clk);
      if (side == 0 ? g_side[0].source.mid_packet() : g_side[1].source.mid_packet()) return;
    end
    fail($sformatf("side %0d never mid-packet", side));
  endtask

  task automatic reset_side(input int unsigned side, input int unsigned cycles);
    @(negedge clk);
    rst_n[side]  = 1'b0;
    enable[side] = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n[side] = 1'b1;
    repeat (4) @(negedge clk);
    enable[side] = 1'b1;
  endtask

  // TESTS
  task automatic test_bringup();
    bring_up();
    send(40, 40);
    drain();
    for (int side = 0; side < NUM_SIDES; side++) begin
      expect_no_events(side, "crc_error");
      expect_no_events(side, "seq_error");
      expect_no_events(side, "retrain");
      expect_no_events(side, "lost_word");
      expect_no_events(side, "lost_packet");
    end
  endtask

  // The source offers a packet in the first cycle after reset, with the link enabled throughout.
  task automatic test_first_cycle();
    g_side[0].source.force_early = 1'b1;
    g_side[0].source.packets_to_send = 3;
    reset_all(1'b1);
    wait_up("reset");
    send(10, 10);
    drain();
  endtask

  task automatic test_crc(input int unsigned dir, input wire_kind_e kind, input int unsigned nth);
    bring_up();
    send(60, 60);
    corrupt_next(dir, kind, nth, 17, 5000);
    drain();
    expect_events(1 - dir, "crc_error", 1);
    expect_no_events(0, "lost_packet");
    expect_no_events(1, "lost_packet");
  endtask

  // A packet with a long gap in one direction while the other direction runs.
  task automatic test_gap(input int unsigned latency, input int unsigned gap, input logic full);
    phy.set_latency(latency);
    bring_up();
    g_side[0].source.long_gap_packet = 2;
    g_side[0].source.long_gap_at_flit = 3;
    g_side[0].source.long_gap_cycles = gap;
    g_side[0].source.min_len = 8;
    if (full) begin
      g_side[1].source.min_len = 8;
      sink_delay(0, 2, 12);
      sink_delay(1, 2, 12);
    end
    send(6, full ? 300 : 80);
    repeat (gap + 200) @(negedge clk);
    if (full) begin
      $display("side 1 full rate: %0d stall cycles, longest run %0d",
               g_side[1].source.stall_cycles, g_side[1].source.longest_stall);
      if (g_side[1].source.longest_stall > 8) begin
        fail($sformatf(
             "side 1 stalled %0d cycles in a row while side 0 held a packet open",
             g_side[1].source.longest_stall
             ));
      end
    end
    drain();
  endtask

  task automatic test_loss_of_sync();
    bring_up();
    send(120, 120);
    wait_mid_packet(0, 2000);
    phy.drop_lock(0, 40);
    repeat (300) @(negedge clk);
    wait_mid_packet(1, 2000);
    phy.drop_lock(1, 25);
    drain();
    expect_events(1, "retrain", 1);
    expect_events(0, "retrain", 1);
    expect_clean_resume();
  endtask

  // A burst of bad words: the first draws a NAK and starts a replay, the rest end in a retrain
  // before the replay is done. The resume must still begin with REPLAY.
  task automatic test_sync_loss_in_replay();
    bring_up();
    send(120, 120);
    wait_mid_packet(0, 2000);
    for (int unsigned index = 0; index < 12; index++) phy.corrupt_word(0, index, 60 + index);
    drain();
    expect_events(1, "crc_error", 8);
    expect_events(1, "retrain", 1);
    expect_events(0, "replay", 1);
    expect_clean_resume();
  endtask

  task automatic test_partner_reset(input int unsigned side);
    int unsigned acted_before;
    bring_up();
    // The first bring-up is an action on a fresh partner on both sides
    acted_before = events(1 - side, "partner_reset");
    send(60, 60);
    wait_mid_packet(side, 2000);
    wait_mid_packet(1 - side, 2000);
    if (side == 0) g_side[0].source.force_early = 1'b1;
    else g_side[1].source.force_early = 1'b1;
    reset_side(side, 12);
    wait_up("partner reset");
    send(60, 60);
    drain();
    expect_events(1 - side, "partner_reset", acted_before + 1);
    $display("partner reset of side %0d: lost %0d and %0d, filled %0d and %0d", side, lost[0],
             lost[1], filled[0], filled[1]);
  endtask

  // Random bit errors at a rate drawn per direction. RANDOM_FORCED more words per direction are
  // corrupted at random places in the first RANDOM_FORCED_SPAN words, so that no seed runs with
  // too few errors. Every corrupted word that reaches a receiver must be counted there.
  task automatic test_random();
    int unsigned locks;
    int unsigned packets;
    int unsigned one_in[NUM_SIDES];
    int unsigned position;
    bring_up();
    packets = $urandom_range(RANDOM_PACKETS_MAX, RANDOM_PACKETS_MIN);
    for (int side = 0; side < NUM_SIDES; side++) begin
      one_in[side] = $urandom_range(RANDOM_ONE_IN_MAX, RANDOM_ONE_IN_MIN);
      phy.set_error_rate(side, one_in[side]);
    end
    for (int dir = 0; dir < NUM_SIDES; dir++) begin
      position = 0;
      for (int unsigned n = 0; n < RANDOM_FORCED; n++) begin
        position += $urandom_range(RANDOM_FORCED_SPAN / RANDOM_FORCED, 20);
        phy.corrupt_word(dir, position, $urandom_range(PHY_W - 1, 0));
      end
    end
    $display("random: %0d packets per side, error rates one in %0d and %0d", packets, one_in[0],
             one_in[1]);
    g_side[0].source.gap_permille = 100;
    g_side[1].source.gap_permille = 50;
    g_side[0].source.idle_permille = 300;
    g_side[1].source.idle_permille = 100;
    g_side[0].source.poison_permille = 10;
    g_side[1].source.poison_permille = 10;
    sink_delay(0, 0, 80);
    sink_delay(1, 10, 60);
    send(packets, packets);
    locks = $urandom_range(2, 1);
    for (int unsigned n = 0; n < locks; n++) begin
      repeat ($urandom_range(3000, 500)) @(negedge clk);
      phy.drop_lock($urandom_range(1, 0), $urandom_range(40, 5));
    end
    drain();

    // Errors seen by each receiver
    for (int side = 0; side < NUM_SIDES; side++) phy.set_error_rate(side, 0);
    repeat (RANDOM_QUIET) @(negedge clk);
    for (int dir = 0; dir < NUM_SIDES; dir++) begin
      $display("random: dir %0d errors injected %0d, delivered %0d, crc_error at side %0d %0d",
               dir, phy.error_count[dir], corrupt_delivered[dir], 1 - dir,
               events(1 - dir, "crc_error"));
      if (corrupt_delivered[dir] < RANDOM_MIN_ERRORS) begin
        fail($sformatf("dir %0d delivered %0d corrupted words, expected at least %0d", dir,
                       corrupt_delivered[dir], RANDOM_MIN_ERRORS));
      end
      if (events(1 - dir, "crc_error") != corrupt_delivered[dir]) begin
        fail($sformatf("side %0d counted %0d crc_error events for %0d corrupted words", 1 - dir,
                       events(1 - dir, "crc_error"), corrupt_delivered[dir]));
      end
      if (wire_words(1 - dir, "CTL_NAK") == 0) fail($sformatf("side %0d sent no NAK", 1 - dir));
    end
    for (int side = 0; side < NUM_SIDES; side++) expect_events(side, "retrain", 1);
  endtask

  // A NAK that never arrives, so the receiver has to repeat it.
  task automatic test_lost_nak();
    bring_up();
    send(60, 60);
    corrupt_next(0, W_HEADER, 4, 30, 5000);
    corrupt_next(1, W_NAK, 1, 40, 2000);
    drain();
    expect_events(0, "replay", 1);
  endtask

  // The replay after the first NAK is lost on the wire, so the receiver keeps waiting, repeats
  // its NAK and the transmitter replays a second time.
  task automatic test_repeated_nak();
    bring_up();
    send(60, 60);
    corrupt_next(0, W_HEADER, 3, 30, 5000);
    wait_word(1, W_NAK, 2000);
    phy.drop_words(0, 1000000);
    repeat (60) @(negedge clk);
    phy.drop_words(0, 0);
    drain();
    expect_events(0, "replay", 2);
    expect_no_events(1, "retrain");
  endtask

  // Everything from side 1 is lost for a while, so side 0 replays on its ACK timeout. The
  // words it resends are held already and must be dropped without a NAK.
  task automatic test_ack_timeout();
    bring_up();
    send(40, 0);
    repeat (40) @(negedge clk);
    phy.drop_words(1, 1000000);
    repeat (600) @(negedge clk);
    phy.drop_words(1, 0);
    drain();
    expect_events(0, "replay", 1);
    expect_no_events(1, "crc_error");
    expect_no_events(1, "seq_error");
    expect_no_events(1, "retrain");
  endtask

  // Once side 1 has announced that it has seen enough training words, every TRAIN word from
  // side 0 is hit for a while. Side 0 comes up on side 1's words, and side 1 has to come up on
  // the first good word after training from side 0, although its run of good words was broken.
  task automatic test_train_tail_error();
    ck_ctl_word_t control;
    logic seen_sent;
    int unsigned hit;
    reset_all(1'b0);
    repeat (5) @(negedge clk);
    enable[0] = 1'b1;
    enable[1] = 1'b1;
    seen_sent = 1'b0;
    for (int unsigned n = 0; n < UP_TIMEOUT && !seen_sent; n++) begin
      @(negedge clk);
      if (wire_kind(1) == W_TRAIN) begin
        control   = phy_tx[1].word.data;
        seen_sent = control.arg[0];
      end
    end
    if (!seen_sent) fail("side 1 never sent a TRAIN word with arg bit 0 set");
    hit = 0;
    for (int unsigned n = 0; n < 300; n++) begin
      if (wire_kind(0) == W_TRAIN) begin
        phy.corrupt_word(0, 0, 100);
        hit++;
      end
      @(negedge clk);
    end
    $display("[%0d] hit %0d TRAIN words of side 0", cycle, hit);
    if (hit == 0) fail("no TRAIN word of side 0 was hit");
    wait_up("training words hit");
    send(20, 20);
    drain();
  endtask

  // Side 1 is reset, comes up, its first word after bring-up is corrupted, and it is reset
  // again within a round trip. Side 0 must take the second reset as a new one, so nothing it
  // holds for replay reaches the new side 1 twice.
  task automatic test_reset_twice();
    int unsigned acted_before;
    bring_up();
    acted_before = events(0, "partner_reset");
    send(200, 200);
    wait_mid_packet(0, 2000);
    reset_side(1, 12);
    $display("[%0d] side 1 reset released", cycle);
    for (int unsigned n = 0; n < UP_TIMEOUT && !link_up[1]; n++) @(negedge clk);
    if (!link_up[1]) fail($sformatf("side 1 not up %0d cycles after its reset", UP_TIMEOUT));
    $display("[%0d] side 1 up, corrupting its next word", cycle);
    phy.corrupt_word(1, 0, 9);
    repeat (6) @(negedge clk);
    reset_side(1, 12);
    $display("[%0d] side 1 reset again", cycle);
    wait_up("second reset");
    $display("[%0d] both up", cycle);
    drain();
    expect_events(0, "partner_reset", acted_before + 2);
  endtask

  // Credit carriers lost on the wire without a loss of lock, after the last packet. Nothing
  // else is sent, so only a repeated carrier can return the credits.
  task automatic test_lost_carrier();
    bring_up();
    send(30, 0);
    for (int unsigned n = 0; n < 20000 && !g_side[0].source.done(); n++) @(negedge clk);
    phy.drop_words(1, 1000000);
    repeat (300) @(negedge clk);
    phy.drop_words(1, 0);
    begin
      int unsigned owed;
      owed = 0;
      for (int unsigned v = 0; v < NUM_VCS; v++) owed += g_side[0].source.owed[v];
      $display("[%0d] %0d words of side 1 lost, %0d credits of side 0 owed", cycle,
               phy.dropped_count[1], owed);
      if (owed == 0) fail("no credit of side 0 was owed after the carriers were lost");
    end
    credit_settle = KEEPALIVE_SETTLE;
    drain();
  endtask

  // One corrupted header: exactly one NAK back and one replay, because the replay arrives well
  // within the 128-cycle NAK repeat time.
  task automatic test_single_nak();
    int unsigned naks_before;
    int unsigned replays_before;
    bring_up();
    repeat (100) @(negedge clk);
    naks_before = wire_words(1, "CTL_NAK");
    replays_before = wire_words(0, "CTL_REPLAY");
    send(60, 60);
    corrupt_next(0, W_HEADER, 5, 21, 5000);
    drain();
    if (wire_words(1, "CTL_NAK") - naks_before != 1) begin
      fail($sformatf("side 1 sent %0d NAK words for one corrupted header, expected 1",
                     wire_words(1, "CTL_NAK") - naks_before));
    end
    if (wire_words(0, "CTL_REPLAY") - replays_before != 1) begin
      fail($sformatf("side 0 sent %0d REPLAY words for one NAK, expected 1",
                     wire_words(0, "CTL_REPLAY") - replays_before));
    end
    if (wire_words(0, "CTL_NAK") != 0) fail("side 0 sent a NAK without an error on its input");
    expect_events(1, "crc_error", 1);
    expect_no_events(0, "crc_error");
  endtask

  // An up link with nothing to send puts only keepalive carriers on the wire.
  task automatic test_idle_quiet();
    int unsigned window;
    window = 2048;
    bring_up();
    send(30, 30);
    drain();
    repeat (50) @(negedge clk);
    clear_wire_counts();
    repeat (window) @(negedge clk);
    for (int side = 0; side < NUM_SIDES; side++) begin
      int unsigned carriers;
      int unsigned total;
      carriers = wire_words(side, "CTL_CARRIER");
      total = 0;
      foreach (wire_count[side][name]) total += wire_count[side][name];
      $display("side %0d idle for %0d cycles: %0d words, %0d carriers", side, window, total,
               carriers);
      if (total != carriers) fail($sformatf("side %0d sent words other than CARRIER while idle", side));
      if (carriers > window / 256 + 1) begin
        fail($sformatf("side %0d sent %0d carriers in %0d idle cycles, keepalive allows %0d", side,
                       carriers, window, window / 256 + 1));
      end
    end
  endtask

  // Links up with nothing to send for a while, then traffic, then a loss of sync with the link
  // idle. No word was ever bad, so no NAK may be sent.
  task automatic test_quiet_no_nak();
    bring_up();
    repeat (1000) @(negedge clk);
    send(10, 10);
    drain();
    phy.drop_lock(0, 30);
    repeat (200) @(negedge clk);
    wait_up("loss of sync");
    expect_events(1, "retrain", 1);
    repeat (1000) @(negedge clk);
    send(10, 10);
    drain();
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (wire_words(side, "CTL_NAK") != 0)
        fail($sformatf("side %0d sent %0d NAK words without a bad word", side,
                       wire_words(side, "CTL_NAK")));
    end
  endtask

  // Every eighth word from side 0 is hit during training, so side 1 never receives 16 good TRAIN
  // words in a row. It must neither announce seen nor leave training until the errors stop.
  task automatic test_train_broken_run();
    int unsigned words;
    ck_ctl_word_t control;
    reset_all(1'b0);
    repeat (5) @(negedge clk);
    enable[0] = 1'b1;
    enable[1] = 1'b1;
    words = 0;
    for (int unsigned n = 0; n < QUIET_CYCLES + 1500; n++) begin
      if (phy_tx[0].valid) begin
        words++;
        if (words % 8 == 0) phy.corrupt_word(0, 0, 40 + words % 200);
      end
      if (wire_kind(1) == W_TRAIN) begin
        control = phy_tx[1].word.data;
        if (control.arg[0]) begin
          fail($sformatf("side 1 announced seen after at most 7 good TRAIN words in a row"));
          break;
        end
      end
      if (status[1].state == LINK_UP) begin
        fail("side 1 left training without 16 good TRAIN words in a row");
        break;
      end
      @(negedge clk);
    end
    $display("[%0d] hit %0d of %0d words from side 0 during training", cycle, words / 8, words);
    if (words < 500) fail("side 0 sent too few words during training for the check to mean much");
    wait_up("training errors stopped");
    send(20, 20);
    drain();
  endtask

  // EARLY CREDITS
  // With PWR_IDLE at zero an idle link must keep sending keepalive carriers, so the partner never
  // goes 1,024 cycles without a word and never retrains. A keepalive is due after 256 silent
  // cycles and then waits up to the 14-cycle carrier deadline.
  task automatic test_idle_keepalive();
    int unsigned window;
    longint unsigned last_word[NUM_SIDES];
    longint unsigned longest_gap[NUM_SIDES];
    window = 6000;
    bring_up();
    send(30, 30);
    drain();
    repeat (50) @(negedge clk);
    clear_wire_counts();
    for (int side = 0; side < NUM_SIDES; side++) begin
      last_word[side]   = cycle;
      longest_gap[side] = 0;
    end
    for (int unsigned n = 0; n < window; n++) begin
      @(negedge clk);
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (!link_up[side]) fail($sformatf("side %0d left up while idle", side));
        if (phy_tx[side].valid) begin
          if (cycle - last_word[side] > longest_gap[side]) longest_gap[side] = cycle - last_word[side];
          last_word[side] = cycle;
        end
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display("side %0d idle for %0d cycles: %0d carriers, longest gap %0d cycles", side, window,
               wire_words(side, "CTL_CARRIER"), longest_gap[side]);
      if (longest_gap[side] > 256 + 16) begin
        fail($sformatf("side %0d was silent for %0d cycles with the keepalive at 256", side,
                       longest_gap[side]));
      end
      if (wire_words(side, "CTL_CARRIER") < window / (256 + 16) - 1) begin
        fail($sformatf("side %0d sent only %0d keepalive carriers", side,
                       wire_words(side, "CTL_CARRIER")));
      end
      expect_no_events(side, "retrain");
      expect_no_events(side, "crc_error");
    end
  endtask

  // At light load a packet must not draw a CARRIER per payload word. Only side 0 sends, so side 1
  // sends only carriers. A free on the idle side 1 leaves in a CARRIER two cycles later, and a
  // credit word on phy_rx is on tx_credit three cycles later.
  localparam int unsigned FREE_TO_WIRE = 2;
  localparam int unsigned WIRE_TO_CREDIT = 3;

  logic            light_watch = 1'b0;
  longint unsigned light_free[$];
  longint unsigned light_rx[$];
  int unsigned     light_credits;

  always @(posedge clk) begin
    if (light_watch) begin
      if (rx_free_valid[1]) light_free.push_back(cycle);
      if (phy_tx[1].valid && light_free.size() != 0 &&
          cycle - light_free[0] >= FREE_TO_WIRE) begin
        if (cycle - light_free[0] != FREE_TO_WIRE || wire_kind(1) != W_CARRIER) begin
          fail($sformatf("free in cycle %0d, first word after it a %s in cycle %0d", light_free[0],
                         wire_kind(1).name(), cycle));
        end
        light_free.delete();
      end
      if (phy_rx[0].valid) light_rx.push_back(cycle);
      while (light_rx.size() != 0 && cycle - light_rx[0] > WIRE_TO_CREDIT) void'(light_rx.pop_front());
      if (tx_credit[0] != '0) begin
        light_credits++;
        if (light_rx.size() == 0 || cycle - light_rx[0] != WIRE_TO_CREDIT) begin
          fail($sformatf("credit on tx_credit in cycle %0d without a word on phy_rx %0d cycles before",
                         cycle, WIRE_TO_CREDIT));
        end
      end
    end
  end

  task automatic test_light_load();
    int unsigned packets;
    int unsigned words;
    int unsigned carriers;
    packets = 40;
    bring_up();
    g_side[0].source.min_len = 8;
    repeat (300) @(negedge clk);
    clear_wire_counts();
    light_credits = 0;
    light_watch = 1'b1;
    for (int unsigned k = 0; k < packets; k++) begin
      send(1, 0);
      repeat (150) @(negedge clk);
    end
    light_watch = 1'b0;
    carriers = wire_words(1, "CTL_CARRIER");
    words = 0;
    foreach (wire_count[1][name]) words += wire_count[1][name];
    $display("light load: %0d packets of 9 flits, side 1 sent %0d words, %0d of them CARRIER, %0d credit returns seen",
             packets, words, carriers, light_credits);
    $display("light load: %0.2f control words per packet", real'(words) / real'(packets));
    if (words != carriers) fail("side 1 sent words other than CARRIER");
    if (words > 2 * packets) begin
      fail($sformatf("side 1 sent %0d control words for %0d packets, at most two per packet expected",
                     words, packets));
    end
    if (light_credits != packets) begin
      fail($sformatf("%0d credit returns for %0d packets", light_credits, packets));
    end
    drain();
  endtask

  // LOW-POWER TESTS
  // Side 1 holds the last packets long after the traffic stops, so their credits are still owed
  // when side 0 becomes idle. Entry must wait for them, and every credit must arrive.
  task automatic test_lp_entry_credit();
    bring_up();
    pwr_idle = 16;
    sink_delay(1, 300, 400);
    send(12, 0);
    wait_sources_done(5000);
    for (int unsigned n = 0; n < 5000 && !both_low(); n++) begin
      @(negedge clk);
      if (!in_empty(1) && (pwr[0].state == PWR_LOW || pwr[1].state != PWR_ON)) begin
        fail($sformatf("side 1 holds a packet with port states %s %s", pwr[0].state.name(),
                       pwr[1].state.name()));
      end
    end
    if (!both_low()) fail("no low-power entry after the held packets were freed");
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (g_side[0].source.owed[v] != 0)
        fail($sformatf(
             "side 0 VC %0d entered low power owed %0d credits", v, g_side[0].source.owed[v]));
    end
    repeat (500) @(negedge clk);
    if (!both_low()) fail("low power left without demand");

    // Entry forced while packets are still held: the freed packets' credits wake the link.
    sink_delay(1, 4, 40);
    send(4, 4);
    drain();
    repeat (200) @(negedge clk);
    sink_delay(1, 200, 220);
    send(3, 0);
    wait_sources_done(3000);
    for (int unsigned n = 0; n < 3000 && g_side[1].sink.total_held() != 3; n++) @(negedge clk);
    if (g_side[1].sink.total_held() != 3)
      fail($sformatf("side 1 holds %0d packets before the forced entry, expected 3",
                     g_side[1].sink.total_held()));
    // Two cycles of request while side 1 still owes the ACK of the last words, which must hold
    // entry back. Then hold both requests low until both links are idle. A request made while
    // the last payload word is still on its way is refused by that word, and a refused side asks
    // again only after its request has been low for a cycle.
    for (int side = 0; side < NUM_SIDES; side++) begin
      override_value[side] = '{request: 1'b1, wake: 1'b0, ram_sleep: 1'b0};
      override_ctl[side] = 1'b1;
    end
    repeat (2) @(negedge clk);
    for (int side = 0; side < NUM_SIDES; side++) override_value[side].request = 1'b0;
    begin
      logic both_idle;
      both_idle = 1'b0;
      for (int unsigned n = 0; n < 150 && !both_idle; n++) begin
        @(negedge clk);
        both_idle = n > 0 && pwr[0].idle && pwr[1].idle && pwr[0].state == PWR_ON &&
            pwr[1].state == PWR_ON;
      end
      if (!both_idle) fail("links not idle with the packets held");
    end
    for (int side = 0; side < NUM_SIDES; side++) override_value[side].request = 1'b1;
    for (int unsigned n = 0; n < 400 && !both_low(); n++) @(negedge clk);
    for (int side = 0; side < NUM_SIDES; side++) override_ctl[side] = 1'b0;
    $display("[%0d] entry forced with %0d packets held: states %s %s", cycle,
             g_side[1].sink.total_held(), pwr[0].state.name(), pwr[1].state.name());
    if (!both_low() || g_side[1].sink.total_held() == 0)
      fail("the forced entry did not reach low power with a credit return outstanding");
    drain();
    power_summary();
    if (entries[0] < 2 || entries[1] < 2) fail("fewer than two low-power entries on a side");
  endtask

  // A corrupted word just before entry, then a corrupted header just after a wake. Each is
  // replayed and delivered exactly once.
  task automatic test_wake_replay();
    int unsigned last_id;
    int unsigned delivered_before;
    int unsigned crc_before;
    int unsigned replays_before;
    int unsigned replay_words_before;
    int unsigned naks_before;
    int unsigned resumes_before[NUM_SIDES];
    logic placed;
    bring_up();
    pwr_idle = 16;

    // Last payload word of the burst
    // Every packet of the burst carries payload, so the tail of its last packet is the last
    // sequenced word before idle. It is hit as it enters the PHY, whatever the timing.
    g_side[0].source.min_len = 1;
    last_id = g_side[0].source.next_id + 7;
    delivered_before = corrupt_delivered[0];
    crc_before = events(1, "crc_error");
    replays_before = events(0, "replay");
    send(8, 0);
    placed = 1'b0;
    for (int unsigned n = 0; n < 5000 && !placed; n++) begin
      packet_c last;
      @(negedge clk);
      if (wire_kind(0) != W_PAYLOAD || !by_id[0].exists(last_id)) continue;
      last = by_id[0][last_id];
      if (last.flits.size() == last.len + 1 && phy_tx[0].word.data == last.flits[last.len].data)
      begin
        phy.corrupt_word(0, 0, 77);
        placed = 1'b1;
        $display("[%0d] corrupted the tail of packet %0d, the last payload word before idle",
                 cycle, last_id);
      end
    end
    g_side[0].source.min_len = 0;
    if (!placed) fail($sformatf("the tail of packet %0d never reached the wire", last_id));
    wait_both_low("the corrupted word", 5000);
    if (corrupt_delivered[0] != delivered_before + 1)
      fail($sformatf("%0d corrupted words reached side 1 before entry, expected 1",
                     corrupt_delivered[0] - delivered_before));
    if (events(1, "crc_error") == crc_before) fail("side 1 counted no CRC error before entry");
    if (events(0, "replay") == replays_before) fail("side 0 did not replay before entry");
    if (!all_received(0)) fail("entered low power before the corrupted word was replayed");

    // Wake by traffic, first header after the wake corrupted
    crc_before = events(1, "crc_error");
    replays_before = events(0, "replay");
    replay_words_before = wire_words(0, "CTL_REPLAY");
    naks_before = wire_words(1, "CTL_NAK");
    for (int side = 0; side < NUM_SIDES; side++) resumes_before[side] = resumes[side];
    delivered_before = corrupt_delivered[0];
    send(6, 6);
    corrupt_next(0, W_HEADER, 1, 33, 3000);
    drain();

    // Replay seen in the wake
    // The return from training sends one REPLAY and the NAK of the hit header draws another.
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (resumes[side] == resumes_before[side])
        fail($sformatf("side %0d did not resume with a REPLAY after the wake", side));
    end
    if (corrupt_delivered[0] != delivered_before + 1)
      fail($sformatf("%0d corrupted headers reached side 1 after the wake, expected 1",
                     corrupt_delivered[0] - delivered_before));
    if (events(1, "crc_error") == crc_before) fail("side 1 counted no CRC error after the wake");
    if (wire_words(1, "CTL_NAK") == naks_before) fail("side 1 sent no NAK after the wake");
    if (events(0, "replay") < replays_before + 2 ||
        wire_words(0, "CTL_REPLAY") < replay_words_before + 2) begin
      fail($sformatf("side 0 started %0d replays and sent %0d REPLAY words after the wake, expected at least 2",
                     events(0, "replay") - replays_before,
                     wire_words(0, "CTL_REPLAY") - replay_words_before));
    end
    wait_both_low("the second burst", 5000);
    power_summary();
  endtask

  // Credits riding in words that are hit: a CARRIER just before entry, an LP_REQ and an LP_ACK.
  // The credits come with a later word, neither lost nor counted twice.
  task automatic test_lp_crc_credit();
    int unsigned crc_before;
    bring_up();
    pwr_idle = 16;
    sink_delay(1, 30, 40);
    crc_before = crc_total();
    send(6, 0);
    corrupt_next(1, W_CARRIER, 1, 210, 3000);
    wait_both_low("a hit carrier", 5000);
    expect_crc_since(crc_before, "the hit carrier");
    send(3, 3);
    drain();
    wait_sources_done(100);
    send(2, 0);
    wait_sources_done(3000);
    begin
      int unsigned refused_before;
      refused_before = refusals[0] + refusals[1];
      crc_before = crc_total();
      corrupt_lp(W_OTHER_CTL, 1, 220);
      wait_both_low("a hit LP word", 6000);
      expect_crc_since(crc_before, "the hit LP word");
      $display("refusals after the hit LP word: %0d", refusals[0] + refusals[1] - refused_before);
    end
    send(2, 2);
    drain();
    wait_both_low("the last burst", 6000);
    send(2, 2);
    crc_before = crc_total();
    corrupt_lp_kind(CTL_LP_ACK, 230, 6000);
    drain();
    wait_both_low("a hit LP_ACK", 6000);
    expect_crc_since(crc_before, "the hit LP_ACK");
    power_summary();
  endtask

  function automatic int unsigned crc_total();
    return events(0, "crc_error") + events(1, "crc_error");
  endfunction

  task automatic expect_crc_since(input int unsigned earlier, input string what);
    if (crc_total() == earlier) fail($sformatf("no CRC error counted for %s", what));
  endtask

  // Hits the next low-power control word either side sends.
  task automatic corrupt_lp(input wire_kind_e kind, input int unsigned count,
                            input int unsigned bit_index);
    for (int unsigned n = 0; n < 6000; n++) begin
      @(negedge clk);
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (wire_kind(side) == kind) begin
          phy.corrupt_word(side, 0, bit_index);
          $display("[%0d] corrupted a low-power word of side %0d", cycle, side);
          return;
        end
      end
    end
    fail("no low-power word to corrupt");
  endtask

  task automatic corrupt_lp_kind(input ck_ctl_e ctl, input int unsigned bit_index,
                                 input int unsigned timeout);
    for (int unsigned n = 0; n < timeout; n++) begin
      @(negedge clk);
      for (int side = 0; side < NUM_SIDES; side++) begin
        ck_ctl_word_t control;
        if (wire_kind(side) != W_OTHER_CTL) continue;
        control = phy_tx[side].word.data;
        if (control.ctl == ctl) begin
          phy.corrupt_word(side, 0, bit_index);
          $display("[%0d] corrupted %s of side %0d", cycle, ctl.name(), side);
          return;
        end
      end
    end
    fail($sformatf("no %s word to corrupt", ctl.name()));
  endtask

  // Links up with no traffic at all: both ends must enter low power.
  task automatic test_lp_no_traffic();
    bring_up();
    pwr_idle = 16;
    wait_both_low("bring-up without traffic", 3000);
    send(4, 4);
    drain();
    power_summary();
  endtask

  // Bursts of traffic with idle gaps long enough for low power, random bit errors on both wires.
  task automatic test_lp_random();
    bring_up();
    pwr_idle = 16;
    for (int side = 0; side < NUM_SIDES; side++) phy.set_error_rate(side, 400);
    g_side[0].source.gap_permille = 50;
    g_side[1].source.idle_permille = 100;
    g_side[0].sink.max_delay = 60;
    g_side[1].sink.max_delay = 60;
    for (int burst = 0; burst < 12; burst++) begin
      send($urandom_range(12, 0), $urandom_range(12, 0));
      wait_sources_done(20000);
      repeat ($urandom_range(1500, 20)) @(negedge clk);
    end
    drain();
    $display("lp_random: errors injected %0d and %0d", phy.error_count[0], phy.error_count[1]);
    power_summary();
    if (entries[0] == 0 || entries[1] == 0) fail("a side never entered low power");
  endtask

  // Side 1 has demand while side 0 asks for low power, so it refuses with LP_NAK.
  task automatic test_lp_nak();
    bring_up();
    send(5, 5);
    drain();
    force_wake[1] = 1'b1;
    pwr_idle = 16;
    repeat (2000) @(negedge clk);
    if (wire_words(1, "CTL_LP_NAK") == 0) fail("side 1 never refused with LP_NAK");
    if (refusals[0] == 0) fail("side 0 never reported a refused entry");
    if (pwr[0].state == PWR_LOW || pwr[1].state != PWR_ON)
      fail($sformatf("port states %s %s after refused entries", pwr[0].state.name(),
                     pwr[1].state.name()));
    if (!link_up[0] || !link_up[1]) fail("link not up after refused entries");
    send(5, 5);
    drain();
    force_wake[1] = 1'b0;
    wait_both_low("the demand went away", 5000);
    send(5, 5);
    drain();
    power_summary();
  endtask

  // Both sides ask in the same cycle.
  task automatic test_lp_both();
    bring_up();
    send(5, 5);
    drain();
    repeat (50) @(negedge clk);
    for (int side = 0; side < NUM_SIDES; side++) begin
      override_value[side] = '{request: 1'b1, wake: 1'b0, ram_sleep: 1'b0};
      override_ctl[side] = 1'b1;
    end
    wait_both_low("both sides asked at once", 2000);
    for (int side = 0; side < NUM_SIDES; side++) override_ctl[side] = 1'b0;
    if (wire_words(0, "CTL_LP_REQ") == 0 || wire_words(1, "CTL_LP_REQ") == 0)
      fail("one side sent no LP_REQ although both asked");
    pwr_idle = 16;
    repeat (300) @(negedge clk);
    send(10, 10);
    drain();
    wait_both_low("traffic after the joint entry", 5000);
    power_summary();
  endtask

  // Traffic arrives around the cycle in which the idle count of side 0 expires, from two cycles
  // before to two after. Demand wins in its own cycle, and nothing is lost either way.
  task automatic test_lp_count_expire();
    bring_up();
    for (int offset = -2; offset <= 2; offset++) begin
      int unsigned requests_before;
      pwr_idle = 0;
      send(2, 2);
      drain();
      pwr_idle = 40;
      requests_before = wire_words(0, "CTL_LP_REQ");
      do @(posedge clk);
      while (int'(idle_count[0]) < int'(idle_limit()) + offset && pwr[0].state == PWR_ON);
      // Past the expiry the handshake may already run, which the later offsets allow
      if (pwr[0].state == PWR_ON && int'(idle_count[0]) != int'(idle_limit()) + offset)
        fail($sformatf("offset %0d: traffic at idle count %0d, expiry at %0d", offset,
                       idle_count[0], idle_limit()));
      if (offset <= 0 && pwr[0].state != PWR_ON)
        fail($sformatf("offset %0d: side 0 left ON before its count expired", offset));
      send(1, 0);
      begin
        logic header_seen;
        header_seen = 1'b0;
        for (int unsigned n = 0; n < 2000 && !header_seen; n++) begin
          @(negedge clk);
          header_seen = wire_kind(0) == W_HEADER;
        end
        if (!header_seen) fail($sformatf("offset %0d: no header within 2,000 cycles", offset));
      end
      if (offset <= 0 && wire_words(0, "CTL_LP_REQ") != requests_before) begin
        fail($sformatf("side 0 sent LP_REQ although its traffic came %0d cycles before the count expired",
                       -offset));
      end
      drain();
      $display("[%0d] traffic at count expiry offset %0d: LP_REQ words of side 0 %0d, states %s %s",
               cycle, offset, wire_words(0, "CTL_LP_REQ") - requests_before, pwr[0].state.name(),
               pwr[1].state.name());
    end
    power_summary();
  endtask

  // LOW-POWER CORNER CASES
  localparam int unsigned CASE_LATENCY = 20;  // the PHY round trip of 40 cycles
  localparam int unsigned LATE_DEMAND_LIMIT = 80;  // demand to first flit, one wake at most
  localparam int unsigned RESPONDER_DEMAND_LIMIT = 630;  // two PHY entries, wake and training

  function automatic logic control_on_wire(input int unsigned side, input ck_ctl_e ctl);
    ck_ctl_word_t control;
    if (!phy_tx[side].valid) return 1'b0;
    if (ck_sideword(phy_tx[side].word.data, '0, WK_CTRL) != phy_tx[side].word.side) return 1'b0;
    control = phy_tx[side].word.data;
    return control.ctl == ctl;
  endfunction

  task automatic hold_power(input int unsigned side, input logic request);
    override_value[side] = '{request: request, wake: 1'b0, ram_sleep: 1'b0};
    override_ctl[side]   = 1'b1;
  endtask

  task automatic hold_both_on();
    hold_power(0, 1'b0);
    hold_power(1, 1'b0);
    pwr_idle = 16;
  endtask

  task automatic start_on_hold();
    phy.set_latency(CASE_LATENCY);
    bring_up();
    send(5, 5);
    drain();
    hold_both_on();
  endtask

  // Wakes both sides with PWR_IDLE zero, runs a little traffic and leaves both sides on hold.
  task automatic wake_and_hold();
    pwr_idle = 0;
    override_ctl[0] = 1'b0;
    override_ctl[1] = 1'b0;
    send(2, 2);
    drain();
    hold_both_on();
    repeat (50) @(negedge clk);
  endtask

  // Side 1 sends a CARRIER that is hit on the wire, and side 0 asks for low power just after,
  // so the bad word reaches side 0 after its LP_REQ has left. The NAK that side 0 sends for it
  // reaches side 1 after its LP_ACK. Both sides must enter low power without a retrain. The hit
  // word is a keepalive in even rounds and a credit carrier in odd rounds.
  task automatic test_lp_nak_cross();
    int unsigned delays[3] = '{0, 6, 12};
    start_on_hold();
    for (int round = 0; round < 6; round++) begin
      int unsigned     delay;
      int unsigned     retrains_before[NUM_SIDES];
      int unsigned     errors_before;
      longint unsigned hit_at;
      longint unsigned request_at;
      longint unsigned nak_at;
      longint unsigned ack_at;
      delay = delays[round / 2];
      for (int side = 0; side < NUM_SIDES; side++) retrains_before[side] = events(side, "retrain");
      errors_before = events(0, "crc_error");

      // Credit carrier: side 1 frees a packet of side 0 long after its ACK has gone
      if (round % 2 == 1) begin
        sink_delay(1, 120, 120);
        send(1, 0);
        for (int unsigned n = 0; n < 2000 && g_side[1].sink.total_held() == 0; n++) @(negedge clk);
        for (int unsigned n = 0; n < 2000 && g_side[1].sink.total_held() != 0; n++) @(negedge clk);
        sink_delay(1, 4, 40);
      end

      // Hit the next CARRIER of side 1, then ask on side 0
      hit_at = 0;
      for (int unsigned n = 0; n < 2000 && hit_at == 0; n++) begin
        @(negedge clk);
        if (control_on_wire(1, CTL_CARRIER)) begin
          phy.corrupt_word(1, 0, 210);
          hit_at = cycle;
        end
      end
      if (hit_at == 0) begin
        fail("side 1 sent no CARRIER to hit");
        return;
      end
      repeat (delay) @(negedge clk);
      hold_power(0, 1'b1);

      // Wire order: LP_REQ, then the NAK of side 0 and the LP_ACK of side 1
      request_at = 0;
      nak_at = 0;
      ack_at = 0;
      for (int unsigned n = 0; n < 600 && !both_low(); n++) begin
        @(negedge clk);
        if (request_at == 0 && control_on_wire(0, CTL_LP_REQ)) begin
          request_at = cycle;
          hold_power(0, 1'b0);
        end
        if (nak_at == 0 && control_on_wire(0, CTL_NAK)) nak_at = cycle;
        if (ack_at == 0 && control_on_wire(1, CTL_LP_ACK)) ack_at = cycle;
      end
      $display("[%0d] round %0d: carrier hit %0d, LP_REQ %0d, NAK %0d, LP_ACK %0d, states %s %s",
               cycle, round, hit_at, request_at, nak_at, ack_at, pwr[0].state.name(),
               pwr[1].state.name());
      if (request_at == 0 || nak_at == 0 || ack_at == 0) begin
        fail($sformatf("round %0d: the handshake did not run as set up", round));
      end else begin
        if (hit_at + CASE_LATENCY <= request_at)
          fail($sformatf("round %0d: the hit word reached side 0 before its LP_REQ left", round));
        if (ack_at >= nak_at + CASE_LATENCY)
          fail($sformatf("round %0d: the NAK reached side 1 before its LP_ACK left", round));
      end
      if (events(0, "crc_error") == errors_before)
        fail($sformatf("round %0d: side 0 counted no CRC error", round));

      wait_both_low("a NAK crossing LP_ACK", 2000);
      repeat (300) @(negedge clk);
      if (!both_low())
        fail($sformatf("round %0d: states %s %s 300 cycles after entry", round,
                       pwr[0].state.name(), pwr[1].state.name()));
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (events(side, "retrain") != retrains_before[side])
          fail($sformatf("round %0d: side %0d retrained %0d times", round, side,
                         events(side, "retrain") - retrains_before[side]));
        if (wake_errors[side] != 0) fail($sformatf("side %0d counted a wake error", side));
      end
      if (errors != 0) return;
      wake_and_hold();
    end
    override_ctl[0] = 1'b0;
    override_ctl[1] = 1'b0;
    power_summary();
  endtask

  // Side 0 asks for low power and a packet is offered just before or shortly after its LP_REQ
  // has left (offset -1 is one cycle after the request rose). The requester withdraws: it sends
  // LP_CANCEL with the number of its LP_REQ, or no LP_REQ at all, then the flit. Neither side
  // reaches LOW, no refusal or replay is counted, and both sides end the handshake in ON.
  task automatic test_lp_late_demand();
    int offsets[4] = '{-1, 1, 12, 30};
    start_on_hold();
    repeat (300) @(negedge clk);
    foreach (offsets[k]) begin
      longint unsigned request_at;
      longint unsigned demand_at;
      longint unsigned cancel_at;
      longint unsigned flit_at;
      logic [7:0]      request_number;
      logic [7:0]      cancel_number;
      int unsigned     retrains_before[NUM_SIDES];
      int unsigned     replays_before;
      int unsigned     refusals_before;
      int unsigned     low_seen[NUM_SIDES];
      int unsigned     lp_req_seen[NUM_SIDES];
      for (int side = 0; side < NUM_SIDES; side++) begin
        retrains_before[side] = events(side, "retrain");
        low_seen[side] = 0;
        lp_req_seen[side] = 0;
      end
      replays_before  = events(0, "replay");
      refusals_before = refusals[0];

      hold_power(0, 1'b1);
      request_at = 0;
      if (offsets[k] < 0) begin
        @(negedge clk);
      end else begin
        for (int unsigned n = 0; n < 1000 && request_at == 0; n++) begin
          @(negedge clk);
          if (control_on_wire(0, CTL_LP_REQ)) begin
            ck_ctl_word_t control;
            control = phy_tx[0].word.data;
            request_at = cycle;
            request_number = control.arg;
          end
        end
        if (request_at == 0) begin
          fail("side 0 sent no LP_REQ");
          return;
        end
        hold_power(0, 1'b0);
        repeat (offsets[k]) @(negedge clk);
      end

      // Demand through the power manager model, with an idle count that cannot expire
      pwr_idle = 60000;
      override_ctl[0] = 1'b0;
      send(1, 0);
      demand_at = cycle;
      cancel_at = 0;
      flit_at = 0;
      for (int unsigned n = 0; n < 1500; n++) begin
        ck_ctl_word_t control;
        @(negedge clk);
        control = phy_tx[0].word.data;
        if (request_at == 0 && control_on_wire(0, CTL_LP_REQ)) begin
          request_at = cycle;
          request_number = control.arg;
        end
        if (cancel_at == 0 && flit_at == 0 && control_on_wire(0, CTL_LP_CANCEL)) begin
          cancel_at = cycle;
          cancel_number = control.arg;
        end
        if (flit_at == 0 && wire_kind(0) == W_HEADER) flit_at = cycle;
        for (int side = 0; side < NUM_SIDES; side++) begin
          if (pwr[side].state == PWR_LOW) low_seen[side]++;
          if (phy_tx[side].lp_req) lp_req_seen[side]++;
        end
      end
      $display("[%0d] demand at offset %0d: LP_REQ %0s, LP_CANCEL %0d and first flit %0d cycles after demand",
               cycle, offsets[k], request_at != 0 ? "sent" : "not sent",
               cancel_at == 0 ? -1 : int'(cancel_at - demand_at),
               flit_at == 0 ? -1 : int'(flit_at - demand_at));
      if (flit_at == 0)
        fail($sformatf("offset %0d: no flit left within 1,500 cycles of demand", offsets[k]));
      else if (flit_at - demand_at > LATE_DEMAND_LIMIT)
        fail($sformatf("offset %0d: first flit %0d cycles after demand, limit %0d", offsets[k],
                       flit_at - demand_at, LATE_DEMAND_LIMIT));
      if (request_at != 0 && cancel_at == 0)
        fail($sformatf("offset %0d: no LP_CANCEL from side 0 ahead of its first flit", offsets[k]));
      if (request_at == 0 && cancel_at != 0)
        fail($sformatf("offset %0d: LP_CANCEL without an LP_REQ", offsets[k]));
      if (request_at != 0 && cancel_at != 0 && cancel_number != request_number)
        fail($sformatf("offset %0d: LP_CANCEL names request %0d, the LP_REQ carried %0d",
                       offsets[k], cancel_number, request_number));
      if (events(0, "replay") != replays_before)
        fail($sformatf("offset %0d: side 0 counted the withdrawal as a replay", offsets[k]));
      if (refusals[0] != refusals_before)
        fail($sformatf("offset %0d: side 0 pulsed refused for a withdrawal", offsets[k]));
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (low_seen[side] != 0)
          fail($sformatf("offset %0d: side %0d in state LOW for %0d cycles", offsets[k], side,
                         low_seen[side]));
        if (lp_req_seen[side] != 0)
          fail($sformatf("offset %0d: side %0d raised lp_req", offsets[k], side));
        if (events(side, "retrain") != retrains_before[side])
          fail($sformatf("offset %0d: side %0d retrained", offsets[k], side));
        if (pwr[side].state != PWR_ON)
          fail($sformatf("offset %0d: side %0d in state %s after the withdrawal", offsets[k],
                         side, pwr[side].state.name()));
      end
      drain();
      hold_power(0, 1'b0);
      pwr_idle = 16;
      repeat (300) @(negedge clk);
    end

    // Demand at the responder once its LP_ACK has left no longer stops the entry: both sides
    // enter, wake at once, and the flit leaves within the worst case.
    begin
      longint unsigned demand_at;
      longint unsigned flit_at;
      int unsigned     low_seen[NUM_SIDES];
      low_seen = '{0, 0};
      demand_at = 0;
      hold_power(0, 1'b1);
      for (int unsigned n = 0; n < 1000 && demand_at == 0; n++) begin
        @(negedge clk);
        if (control_on_wire(1, CTL_LP_ACK)) begin
          hold_power(0, 1'b0);
          pwr_idle = 60000;
          override_ctl[1] = 1'b0;
          send(0, 1);
          demand_at = cycle;
        end
      end
      if (demand_at == 0) begin
        fail("side 1 sent no LP_ACK");
        return;
      end
      flit_at = 0;
      for (int unsigned n = 0; n < 1500 && flit_at == 0; n++) begin
        @(negedge clk);
        if (wire_kind(1) == W_HEADER) flit_at = cycle;
        for (int side = 0; side < NUM_SIDES; side++) if (pwr[side].state == PWR_LOW) low_seen[side]++;
      end
      $display("[%0d] demand at the responder after LP_ACK: first flit %0d cycles after demand",
               cycle, flit_at == 0 ? -1 : int'(flit_at - demand_at));
      if (low_seen[0] == 0 || low_seen[1] == 0)
        fail("demand after LP_ACK stopped the entry of a side");
      if (flit_at == 0 || flit_at - demand_at > RESPONDER_DEMAND_LIMIT)
        fail($sformatf("responder demand: first flit not within %0d cycles",
                       RESPONDER_DEMAND_LIMIT));
      drain();
    end

    // Entry still works afterwards
    override_ctl[0] = 1'b0;
    override_ctl[1] = 1'b0;
    pwr_idle = 16;
    wait_both_low("the withdrawn entries", 3000);
    send(4, 4);
    drain();
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (wake_errors[side] != 0) fail($sformatf("side %0d counted a wake error", side));
    end
    power_summary();
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "bringup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lp_trace = $test$plusargs("lp_trace");
    if ($test$plusargs("verbose")) begin
      g_side[0].source.verbose = 1'b1;
      g_side[1].source.verbose = 1'b1;
    end
    errors = 0;
    cycle = 0;

    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    phy_rst_n = 1'b1;
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #0;
    phy_rst_n = 1'b0;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    enable[0] = 1'b0;
    enable[1] = 1'b0;
    $display("test %s seed %0d", test, seed);

    case (test)
      "bringup": test_bringup();
      "first_cycle": test_first_cycle();
      "crc_header": test_crc(0, W_HEADER, 5);
      "crc_payload": test_crc(0, W_PAYLOAD, 7);
      "crc_carrier": test_crc(1, W_CARRIER, 2);
      "crc_header_credit": test_crc(1, W_HEADER, 3);
      "gap_in_packet": test_gap(10, 200, 1'b0);
      "full_rate_no_stall": test_gap(20, 300, 1'b1);
      "loss_of_sync": test_loss_of_sync();
      "partner_reset_a": test_partner_reset(0);
      "partner_reset_b": test_partner_reset(1);
      "random": test_random();
      "lost_nak": test_lost_nak();
      "repeated_nak": test_repeated_nak();
      "ack_timeout": test_ack_timeout();
      "reset_twice": test_reset_twice();
      "train_tail_error": test_train_tail_error();
      "lost_carrier": test_lost_carrier();
      "wake_replay": test_wake_replay();
      "sync_loss_in_replay": test_sync_loss_in_replay();
      "lp_entry_credit": test_lp_entry_credit();
      "lp_crc_credit": test_lp_crc_credit();
      "lp_nak": test_lp_nak();
      "lp_no_traffic": test_lp_no_traffic();
      "lp_random_1": test_lp_random();
      "lp_random_2": test_lp_random();
      "lp_both": test_lp_both();
      "lp_count_expire": test_lp_count_expire();
      "lp_nak_cross": test_lp_nak_cross();
      "lp_late_demand": test_lp_late_demand();
      "single_nak": test_single_nak();
      "idle_quiet": test_idle_quiet();
      "idle_keepalive": test_idle_keepalive();
      "light_load": test_light_load();
      "quiet_no_nak": test_quiet_no_nak();
      "train_broken_run": test_train_broken_run();
      default: fail($sformatf("unknown test %s", test));
    endcase

    for (int dir = 0; dir < NUM_SIDES; dir++) begin
      $display("dir %0d: %0d delivered, %0d lost, %0d completed with filler", dir, delivered[dir],
               lost[dir], filled[dir]);
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display(
          "side %0d events: crc %0d seq %0d replay %0d retrain %0d lost_word %0d partner_reset %0d lost_packet %0d",
          side, events(side, "crc_error"), events(side, "seq_error"), events(side, "replay"),
          events(side, "retrain"), events(side, "lost_word"), events(side, "partner_reset"),
          events(side, "lost_packet"));
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      string line;
      line = "";
      foreach (wire_count[side][name]) line = {line, $sformatf(" %s %0d", name, wire_count[side][name])};
      $display("side %0d words on the wire since the last count:%s", side, line);
      $display("side %0d returns from training begun with REPLAY: %0d", side, resumes[side]);
    end
    errors += g_side[0].source.errors + g_side[1].source.errors;
    errors += g_side[0].sink.errors + g_side[1].sink.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
