// Router output model driving one link: packets by the per-VC credit rule, with gaps.
module ck_link_tb_source
  import ck_pkg::*;
#(
    parameter int unsigned SIDE = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     link_up,
    output logic                                     tx_valid,
    output ck_flit_t                                 tx_flit,
    input  logic                                     tx_ready,
    input  logic     [NUM_VCS-1:0][CREDIT_CNT_W-1:0] tx_credit,
    input  logic                                     tx_restart,
    input  logic                                     tx_load,
    input  logic     [NUM_VCS-1:0][       OCC_W-1:0] tx_load_count
);

  localparam int unsigned POOL = 9;
  localparam int unsigned ID_LSB = 160;  // packet id in the message fields of the header

  // SETTINGS
  int unsigned packets_to_send = 0;
  int unsigned gap_permille = 0;  // chance of a bubble inside a packet
  int unsigned idle_permille = 0;  // chance of a bubble between packets
  int unsigned poison_permille = 0;  // chance of a poisoned payload flit
  int unsigned min_len = 0;
  int unsigned max_len = MAX_PAYLOAD;
  logic [NUM_VCS-1:0] vc_mask = '1;
  int unsigned long_gap_at_flit = 0;  // payload index of a long gap, zero for none
  int unsigned long_gap_cycles = 0;
  int unsigned long_gap_packet = 0;  // packet number of the long gap
  logic force_early = 1'b0;  // offer a packet during reset and before bring-up
  logic verbose = 1'b0;

  // STATE
  int unsigned owed[NUM_VCS];  // packets sent and not credited back
  int unsigned sent_packets;
  int unsigned next_id;  // id of the next packet, unique per side
  int unsigned errors;
  logic have_packet;
  logic started;  // header of the current packet accepted
  ck_flit_t flits[MAX_PKT_FLITS];
  int unsigned flit_count;
  int unsigned flit_index;
  int unsigned gap_left;
  logic bubble;
  longint unsigned stall_cycles;  // valid high and ready low while up
  int unsigned longest_stall;
  int unsigned stall_run;

  function automatic int unsigned reservation(input int unsigned vc);
    return ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? 2 : 1;
  endfunction

  function automatic logic may_send(input int unsigned vc);
    int unsigned pool_use;
    pool_use = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (owed[v] > reservation(v)) pool_use += owed[v] - reservation(v);
    end
    if (owed[vc] < reservation(vc)) return 1'b1;
    return ck_vc_kind(ck_vc_t'(vc)) != KIND_E && pool_use < POOL;
  endfunction

  function automatic int unsigned permille();
    return $urandom_range(999, 0);
  endfunction

  // PACKET BUILD
  task automatic build_packet(input int unsigned vc);
    ck_hdr_flit_t header;
    int unsigned  len;
    len = $urandom_range(max_len, min_len);
    for (int unsigned w = 0; w < FLIT_W / 32; w++) header[32*w+:32] = $urandom();
    header.link = '0;
    header.hdr.route.len = LEN_W'(len);
    header[ID_LSB+:32] = {8'(SIDE), 24'(next_id)};
    flits[0] = '0;
    flits[0].head = 1'b1;
    flits[0].tail = len == 0;
    flits[0].vc = ck_vc_t'(vc);
    flits[0].data = header;
    for (int unsigned i = 1; i <= len; i++) begin
      flits[i] = '0;
      flits[i].tail = i == len;
      flits[i].vc = ck_vc_t'(vc);
      flits[i].poison = permille() < poison_permille;
      for (int unsigned w = 0; w < FLIT_W / 32; w++) flits[i].data[32*w+:32] = $urandom();
    end
    flit_count = len + 1;
    flit_index = 0;
    next_id++;
  endtask

  // Picks a VC with a credit and takes the credit, so a granted packet counts as owed.
  task automatic grant();
    int unsigned candidates[$];
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (vc_mask[v] && may_send(v)) candidates.push_back(v);
    end
    if (candidates.size() == 0) return;
    begin
      int unsigned vc;
      vc = candidates[$urandom_range(candidates.size()-1, 0)];
      owed[vc]++;
      build_packet(vc);
      have_packet = 1'b1;
      started = 1'b0;
    end
  endtask

  // CREDITS AND STEP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (owed[v]) owed[v] = 0;
      if (!force_early || started) have_packet = 1'b0;
      started = 1'b0;
      flit_index = 0;
      gap_left = 0;
      bubble = 1'b0;
      stall_run = 0;
      tx_valid <= 1'b0;
      tx_flit  <= '0;
      if (force_early && !have_packet && next_id < packets_to_send) grant();
      if (force_early && have_packet) begin
        owed[flits[0].vc] = 1;
        tx_valid <= 1'b1;
        tx_flit  <= flits[0];
      end
    end else begin
      logic accepted;
      accepted = tx_valid && tx_ready;

      if (tx_valid && !tx_ready && link_up) begin
        stall_cycles++;
        stall_run++;
        if (stall_run > longest_stall) longest_stall = stall_run;
      end else begin
        stall_run = 0;
      end

      // A load adds the partner's occupancy before the credits of the same cycle apply. Only a
      // packet granted and not started is counted before it.
      if (tx_load && verbose) $display("[side %0d] tx_load %p", SIDE, tx_load_count);
      if (tx_load) foreach (owed[v]) owed[v] += 32'(tx_load_count[v]);

      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (tx_credit[v] != '0) begin
          if (32'(tx_credit[v]) > owed[v]) begin
            $display("ERROR [%0t]: side %0d VC %0d got %0d credits with %0d owed", $time, SIDE, v,
                     tx_credit[v], owed[v]);
            errors++;
            owed[v] = 0;
          end else begin
            owed[v] -= 32'(tx_credit[v]);
          end
        end
      end

      if (accepted) begin
        if (flit_index == 0) started = 1'b1;
        flit_index++;
        if (flit_index == long_gap_at_flit && sent_packets == long_gap_packet &&
            long_gap_cycles != 0) begin
          gap_left = long_gap_cycles;
        end
        if (flit_index == flit_count) begin
          have_packet = 1'b0;
          sent_packets++;
        end
      end

      // Counts are rebuilt after the grant above, so a packet granted and not started stays owed.
      if (tx_restart && verbose) $display("[side %0d] tx_restart", SIDE);
      if (tx_restart) begin
        foreach (owed[v]) owed[v] = 0;
        if (have_packet && !started) owed[flits[0].vc]++;
      end

      if (!have_packet && (link_up || force_early) && next_id < packets_to_send) begin
        if (permille() >= idle_permille) grant();
      end

      if (gap_left != 0) gap_left--;
      bubble = have_packet && flit_index != 0 && permille() < gap_permille;

      // Outputs change only through nonblocking updates, after the link has sampled them
      tx_valid <= have_packet && gap_left == 0 && !bubble;
      tx_flit  <= have_packet ? flits[flit_index] : '0;
    end
  end

  function automatic logic done();
    return next_id >= packets_to_send && !have_packet;
  endfunction

  function automatic logic mid_packet();
    return started && have_packet && flit_index > 1;
  endfunction

  // Count of packets whose header went out, for the scoreboard.
  function automatic int unsigned packets_started();
    return next_id - ((have_packet && !started) ? 1 : 0);
  endfunction

endmodule
