// Smoke testbench of two ck_link ends joined by the PHY model.
module ck_link_unit_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned VC_LIMIT = 2;  // packets out per VC, well inside the input's credits
  localparam int unsigned WATCHDOG = 400_000;

  logic clk;
  logic phy_rst_n;
  logic [NUM_SIDES-1:0] rst_n;
  logic [NUM_SIDES-1:0] enable;

  ck_phy_tx_t [NUM_SIDES-1:0] phy_tx;
  ck_phy_rx_t [NUM_SIDES-1:0] phy_rx;
  ck_phy_rx_t [NUM_SIDES-1:0] phy_rx_model;
  ck_phy_tx_t [NUM_SIDES-1:0] phy_tx_model;
  logic [NUM_SIDES-1:0] lp_ack_stuck;  // PHY never reports low power
  logic [NUM_SIDES-1:0] lp_ack_held;  // PHY still reports low power after lp_req fell
  int unsigned entry_delay;  // extra cycles a PHY takes to reach low power
  int unsigned asking_for[NUM_SIDES];
  logic [NUM_SIDES-1:0] tx_valid;
  ck_flit_t [NUM_SIDES-1:0] tx_flit;
  logic [NUM_SIDES-1:0] tx_ready;
  logic [NUM_SIDES-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] tx_credit;
  logic [NUM_SIDES-1:0] tx_restart;
  logic [NUM_SIDES-1:0] tx_load;
  logic [NUM_SIDES-1:0][NUM_VCS-1:0][OCC_W-1:0] tx_load_count;
  logic [NUM_SIDES-1:0] rx_valid;
  ck_flit_t [NUM_SIDES-1:0] rx_flit;
  logic [NUM_SIDES-1:0] rx_free_valid;
  ck_vc_t [NUM_SIDES-1:0] rx_free_vc;
  logic [NUM_SIDES-1:0][NUM_VCS-1:0][OCC_W-1:0] rx_occupancy;
  ck_link_status_t [NUM_SIDES-1:0] status;
  ck_link_evt_t [NUM_SIDES-1:0] evt;
  ck_link_pwr_ctl_t [NUM_SIDES-1:0] pwr_ctl;
  ck_link_pwr_t [NUM_SIDES-1:0] pwr;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_link
    ck_link u_link (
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
  end

  ck_phy_bfm #(
      .LATENCY(20)
  ) u_phy (
      .clk  (clk),
      .rst_n(phy_rst_n),
      .a_tx (phy_tx_model[0]),
      .a_rx (phy_rx_model[0]),
      .b_tx (phy_tx_model[1]),
      .b_rx (phy_rx_model[1])
  );

  // The PHY model reaches low power four cycles after lp_req rises. A slower PHY is modelled by
  // showing it lp_req entry_delay cycles late.
  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      asking_for[side] <= phy_tx[side].lp_req ? asking_for[side] + 1 : 0;
    end
  end

  // With quiet_entry a PHY stops driving the line once it starts to enter low power, so its
  // partner loses lock then rather than when the PHY reaches low power.
  bit                   quiet_entry;
  logic [NUM_SIDES-1:0] phy_entering;

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      phy_entering[side] <= phy_tx[side].lp_req && !phy_rx_model[side].lp_ack;
    end
  end

  always_comb begin
    phy_rx = phy_rx_model;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (lp_ack_stuck[side]) phy_rx[side].lp_ack = 1'b0;
      if (lp_ack_held[side]) phy_rx[side].lp_ack = 1'b1;
      if (quiet_entry && phy_entering[1-side]) begin
        phy_rx[side].lock  = 1'b0;
        phy_rx[side].valid = 1'b0;
      end
      phy_tx_model[side] = phy_tx[side];
      if (asking_for[side] < entry_delay) phy_tx_model[side].lp_req = 1'b0;
    end
  end

  // SOURCES
  // Header bits 191:184 hold the sender's epoch, 183:176 the VC, 175:144 the packet number and
  // 143:128 the payload length.
  int unsigned        outstanding [NUM_SIDES] [NUM_VCS];
  int unsigned        sent        [NUM_SIDES] [NUM_VCS];
  int unsigned        epoch       [NUM_SIDES];
  int unsigned        to_send     [NUM_SIDES];
  int unsigned        gap_one_in;
  bit                 max_packets;
  bit                 src_active  [NUM_SIDES];
  int unsigned        flit_left   [NUM_SIDES];
  int unsigned        flit_index  [NUM_SIDES];
  logic        [63:0] packet_id   [NUM_SIDES];

  function automatic logic [FLIT_W-1:0] payload(input logic [63:0] id, input int unsigned index);
    logic [FLIT_W-1:0] data;
    for (int word = 0; word < FLIT_W / 32; word++)
    data[32*word+:32] = 32'(id) * 32'h9E37_79B9 + 32'(index * 131 + word);
    return data;
  endfunction

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_src
    always @(posedge clk) begin
      if (!rst_n[side]) begin
        tx_valid[side] <= 1'b0;
        src_active[side] = 1'b0;
        for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] = 0;
      end else begin
        // A load adds the partner's occupancy before the credits of the same cycle apply.
        if (tx_load[side])
          for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] += tx_load_count[side][vc];

        // credits back
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (tx_credit[side][vc] > outstanding[side][vc]) begin
            $error("side %0d vc %0d credit %0d above outstanding %0d", side, vc,
                   tx_credit[side][vc], outstanding[side][vc]);
          end else begin
            outstanding[side][vc] -= tx_credit[side][vc];
          end
        end
        // A header offered and not taken was granted but has not started, so it stays counted.
        if (tx_restart[side]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] = 0;
          if (tx_valid[side] && tx_flit[side].head && !tx_ready[side])
            outstanding[side][tx_flit[side].vc] = 1;
        end

        if (tx_valid[side] && tx_ready[side]) begin
          if (flit_left[side] == 0) src_active[side] = 1'b0;
        end
        if (!tx_valid[side] || tx_ready[side]) begin
          tx_valid[side] <= 1'b0;
          if (!src_active[side] && to_send[side] != 0) begin
            int unsigned vc;
            vc = $urandom_range(NUM_VCS - 1, 0);
            for (int step = 0; step < NUM_VCS && outstanding[side][vc] >= VC_LIMIT; step++) begin
              vc = (vc + 1) % NUM_VCS;
            end
            if (outstanding[side][vc] < VC_LIMIT) begin
              ck_hdr_flit_t header;
              int unsigned  len;
              len = max_packets ? MAX_PAYLOAD : $urandom_range(MAX_PAYLOAD, 0);
              header = ck_hdr_flit_t'(payload(64'(sent[side][vc]), 99));
              header.hdr.route.len = LEN_W'(len);
              packet_id[side] = {8'(epoch[side]), 8'(vc), 32'(sent[side][vc]), 16'(len)};
              header[191:128] = packet_id[side];
              sent[side][vc]++;
              outstanding[side][vc]++;
              to_send[side]--;
              src_active[side] = 1'b1;
              flit_left[side]  = len;
              flit_index[side] = 0;
              tx_valid[side] <= 1'b1;
              tx_flit[side] <= '{
                  head: 1'b1,
                  tail: len == 0,
                  poison: 1'b0,
                  vc: ck_vc_t'(vc),
                  data: header
              };
            end
          end else if (src_active[side] && flit_left[side] != 0
                       && (gap_one_in == 0 || $urandom_range(
                  gap_one_in - 1, 0
              ) != 0)) begin
            tx_valid[side] <= 1'b1;
            tx_flit[side].head <= 1'b0;
            tx_flit[side].tail <= flit_left[side] == 1;
            tx_flit[side].data <= payload(packet_id[side], flit_index[side]);
            flit_left[side]--;
            flit_index[side]++;
          end
        end
      end
    end
  end

  // SINKS
  int unsigned            received   [NUM_SIDES] [NUM_VCS];
  int                     last_number[NUM_SIDES] [NUM_VCS];
  int unsigned            last_epoch [NUM_SIDES] [NUM_VCS];
  int unsigned            held       [NUM_SIDES] [NUM_VCS];
  int unsigned            poisoned   [NUM_SIDES];
  int unsigned            errors;
  bit                     allow_loss;
  logic            [63:0] rx_id      [NUM_SIDES] [NUM_VCS];
  int unsigned            rx_index   [NUM_SIDES] [NUM_VCS];
  bit                     rx_open    [NUM_SIDES] [NUM_VCS];
  int unsigned            free_queue [NUM_SIDES] [      $];
  longint unsigned        free_time  [NUM_SIDES] [      $];
  longint unsigned        cycle;

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_sink
    always @(posedge clk) begin
      if (!rst_n[side]) begin
        rx_free_valid[side] <= 1'b0;
        rx_occupancy[side]  <= '0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          held[side][vc] = 0;
          rx_open[side][vc] = 1'b0;
        end
        free_queue[side].delete();
        free_time[side].delete();
      end else begin
        if (rx_free_valid[side]) held[side][rx_free_vc[side]]--;
        rx_free_valid[side] <= 1'b0;
        if (free_queue[side].size() != 0 && free_time[side][0] <= cycle) begin
          rx_free_valid[side] <= 1'b1;
          rx_free_vc[side] <= ck_vc_t'(free_queue[side].pop_front());
          void'(free_time[side].pop_front());
        end

        if (rx_valid[side]) begin
          ck_flit_t flit;
          int unsigned vc;
          flit = rx_flit[side];
          vc   = flit.vc;
          if (flit.head) begin
            int unsigned number;
            int unsigned sender_epoch;
            if (rx_open[side][vc]) begin
              $error("side %0d vc %0d header inside a packet", side, vc);
              errors++;
            end
            rx_id[side][vc] = flit.data[191:128];
            sender_epoch = flit.data[191:184];
            number = flit.data[175:144];
            if (flit.data[183:176] != 8'(vc)) begin
              $error("side %0d header on vc %0d names vc %0d", side, vc, flit.data[183:176]);
              errors++;
            end
            if (sender_epoch == last_epoch[side][vc]) begin
              if (number != last_number[side][vc] + 1 && !(allow_loss && number > last_number[side][vc] + 1)) begin
                $error("side %0d vc %0d packet %0d after %0d", side, vc, number,
                       last_number[side][vc]);
                errors++;
              end
            end
            last_epoch[side][vc] = sender_epoch;
            last_number[side][vc] = number;
            rx_index[side][vc] = 0;
            rx_open[side][vc] = 1'b1;
            held[side][vc]++;
            received[side][vc]++;
          end else begin
            if (!rx_open[side][vc]) begin
              $error("side %0d vc %0d payload outside a packet", side, vc);
              errors++;
            end
            if (!flit.poison && flit.data != payload(rx_id[side][vc], rx_index[side][vc])) begin
              $error("side %0d vc %0d payload %0d corrupted", side, vc, rx_index[side][vc]);
              errors++;
            end
            rx_index[side][vc]++;
          end
          if (flit.poison) begin
            poisoned[side]++;
            if (!allow_loss) begin
              $error("side %0d unexpected poison", side);
              errors++;
            end
          end
          if (flit.tail) begin
            if (rx_index[side][vc] != int'(rx_id[side][vc][15:0])) begin
              $error("side %0d vc %0d tail after %0d payload flits, header said %0d", side, vc,
                     rx_index[side][vc], rx_id[side][vc][15:0]);
              errors++;
            end
            rx_open[side][vc] = 1'b0;
            free_queue[side].push_back(vc);
            free_time[side].push_back(cycle + $urandom_range(30, 1));
          end
        end
        for (int vc = 0; vc < NUM_VCS; vc++) rx_occupancy[side][vc] <= OCC_W'(held[side][vc]);
      end
    end
  end

  // The occupancy register above lags the held count by one cycle, matching the rule that a
  // TRAIN word's occupancy and counters are sampled in the same cycle.

  // POWER MANAGERS
  // Each side has its own ck_pwr with the link on port 0. The source's backlog stands for the
  // router's output demand and the sink's held packets for a non-empty input buffer. A test may
  // drive a side's link controls by hand instead.
  ck_pwr_cfg_t                                     pwr_cfg;
  bit                                              manual       [NUM_SIDES];
  ck_link_pwr_ctl_t [NUM_SIDES-1:0]                manual_ctl;
  ck_link_pwr_ctl_t [NUM_SIDES-1:0][NUM_LINKS-1:0] auto_ctl;
  ck_pwr_evt_t      [NUM_SIDES-1:0][NUM_PORTS-1:0] pwr_evt;
  ck_pwr_state_e    [NUM_SIDES-1:0][NUM_PORTS-1:0] pwr_state;
  logic             [NUM_SIDES-1:0][NUM_PORTS-1:0] port_clk_en;
  logic             [NUM_SIDES-1:0]                alloc_clk_en;
  logic             [NUM_SIDES-1:0][NUM_PORTS-1:0] out_demand;
  logic             [NUM_SIDES-1:0][NUM_PORTS-1:0] in_empty;
  ck_link_pwr_t     [NUM_SIDES-1:0][NUM_LINKS-1:0] link_pwr;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_pwr
    always_comb begin
      bit holding;
      holding = free_queue[side].size() != 0;
      for (int vc = 0; vc < NUM_VCS; vc++) holding |= held[side][vc] != 0;
      out_demand[side] = '0;
      out_demand[side][0] = tx_valid[side] || src_active[side] || to_send[side] != 0;
      in_empty[side] = '1;
      in_empty[side][0] = !holding;
      link_pwr[side] = '0;
      link_pwr[side][0] = pwr[side];
      pwr_ctl[side] = manual[side] ? manual_ctl[side] : auto_ctl[side][0];
    end

    ck_pwr u_pwr (
        .clk         (clk),
        .rst_n       (rst_n[side]),
        .cfg         (pwr_cfg),
        .out_demand  (out_demand[side]),
        .in_empty    (in_empty[side]),
        .port_clk_en (port_clk_en[side]),
        .alloc_clk_en(alloc_clk_en[side]),
        .link_pwr    (link_pwr[side]),
        .link_pwr_ctl(auto_ctl[side]),
        .inject_idle (1'b1),
        .eject_idle  (1'b1),
        .state       (pwr_state[side]),
        .evt         (pwr_evt[side])
    );
  end

  // LINK WORD MIX
  // Words on each phy_tx inside the measuring window, and cycles over the whole run in which a
  // flit waits on a full replay buffer while the link is up.
  bit              measuring;
  longint unsigned window;
  longint unsigned word_total  [NUM_SIDES];
  longint unsigned word_control[NUM_SIDES];
  longint unsigned full_stall  [NUM_SIDES];

  always @(posedge clk) begin
    if (measuring) begin
      window++;
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (phy_tx[side].valid) begin
          word_total[side]++;
          if (!evt[side].flit_tx) word_control[side]++;
        end
      end
    end
  end

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_full
    always @(posedge clk) begin
      if (rst_n[side] && status[side].state == LINK_UP && tx_valid[side]
          && g_link[side].u_link.u_tx.full) begin
        full_stall[side]++;
      end
    end
  end

  // POWER MONITORS
  // Counts of entries, wakes, wake errors and refusals per side, the low-power words each side
  // sent, and a corruption armed to hit the n-th sequenced word a side sends.
  int unsigned lp_entries [NUM_SIDES];
  int unsigned lp_wakes   [NUM_SIDES];
  int unsigned wake_errors[NUM_SIDES];
  int unsigned refusals   [NUM_SIDES];
  int unsigned lp_words   [NUM_SIDES]                         [4];  // LP_REQ, ACK, NAK, CANCEL
  int unsigned seq_words  [NUM_SIDES];
  int unsigned corrupt_at [NUM_SIDES];  // zero when not armed
  int unsigned replays    [NUM_SIDES];
  int unsigned crc_errors [NUM_SIDES];

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (pwr_evt[side][0].entry) lp_entries[side]++;
      if (pwr_evt[side][0].wake) lp_wakes[side]++;
      if (pwr_evt[side][0].wake_error) wake_errors[side]++;
      if (pwr[side].refused) refusals[side]++;
      if (evt[side].replay) replays[side]++;
      if (evt[side].partner_reset) $display("[%0d] side %0d partner reset", cycle, side);
      if (evt[side].retrain) $display("[%0d] side %0d retrain", cycle, side);
      if (pwr_evt[side][0].entry) $display("[%0d] side %0d low power", cycle, side);
      if (pwr_evt[side][0].wake) $display("[%0d] side %0d wake", cycle, side);
      if (evt[side].crc_error) crc_errors[side]++;
      if (phy_tx[side].valid && !evt[side].flit_tx) begin
        ck_ctl_word_t word;
        word = ck_ctl_word_t'(phy_tx[side].word.data);
        if (word.ctl == CTL_LP_REQ) lp_words[side][0]++;
        if (word.ctl == CTL_LP_ACK) lp_words[side][1]++;
        if (word.ctl == CTL_LP_NAK) lp_words[side][2]++;
        if (word.ctl == CTL_LP_CANCEL) lp_words[side][3]++;
      end
      if (rst_n[side] && status[side].state == LINK_LOW && pwr[side].state == PWR_ON) begin
        $error("side %0d link shows low power in port state ON", side);
        errors++;
      end
    end
  end

  // The PHY model samples phy_tx at the next rising edge, so a word seen at the falling edge is
  // the next one to enter the cable.
  always @(negedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (phy_tx[side].valid && evt[side].flit_tx) begin
        seq_words[side]++;
        if (corrupt_at[side] != 0 && seq_words[side] == corrupt_at[side]) begin
          u_phy.corrupt_word(side, 0, 3);
          corrupt_at[side] = 0;
        end
      end
    end
  end

  task automatic arm_corruption(input int unsigned side, input int unsigned nth);
    corrupt_at[side] = seq_words[side] + nth;
  endtask

  // The link must leave up and come back, well inside the bring-up time.
  task automatic wait_retrain(input int unsigned side, input int unsigned earlier,
                              input string what);
    int unsigned waited;
    waited = 0;
    while (evt_count[side][4] == earlier && waited < 3000) begin
      wait_cycles(1);
      waited++;
    end
    if (evt_count[side][4] == earlier) begin
      $error("side %0d did not retrain after %s", side, what);
      errors++;
    end
    wait_up(5000, what);
  endtask

  task automatic expect_corrupted(input int unsigned side, input string what);
    if (corrupt_at[side] != 0) begin
      $error("side %0d: the word to corrupt %s was never sent", side, what);
      errors++;
    end
  endtask

  // lp_req may rise only while phy_tx is idle, also for the wake probe of a training link.
  logic        [NUM_SIDES-1:0] lp_req_q;
  int unsigned                 probes   [NUM_SIDES];

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (rst_n[side] && phy_tx[side].lp_req && !lp_req_q[side]) begin
        if (phy_tx[side].valid) begin
          $error("side %0d raised lp_req with phy_tx valid", side);
          errors++;
        end
        if (status[side].state == LINK_TRAIN) probes[side]++;
      end
      lp_req_q[side] <= rst_n[side] && phy_tx[side].lp_req;
    end
  end

  // Waits for the next link-control word of one kind that a side presents to its PHY.
  task automatic wait_word(input int unsigned side, input ck_ctl_e ctl, input int unsigned limit,
                           input string what);
    int unsigned  waited;
    ck_ctl_word_t word;
    waited = 0;
    forever begin
      @(negedge clk);
      word = ck_ctl_word_t'(phy_tx[side].word.data);
      if (phy_tx[side].valid && !evt[side].flit_tx && word.ctl == ctl) break;
      if (++waited == limit) begin
        $error("%s: side %0d sent no %s in %0d cycles", what, side, ctl.name(), limit);
        errors++;
        break;
      end
    end
  endtask

  // Cycles from now until a side's next sequenced word.
  task automatic time_first_flit(input int unsigned side, input int unsigned limit,
                                 output int unsigned cycles);
    cycles = 0;
    while (!(phy_tx[side].valid && evt[side].flit_tx) && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles == limit) begin
      $error("side %0d sent no flit within %0d cycles", side, limit);
      errors++;
    end
  endtask

  task automatic wait_state(input ck_pwr_state_e want, input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (waited < limit && !(pwr[0].state == want && pwr[1].state == want)) begin
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      $error("%s: both sides not in power state %s after %0d cycles (%s, %s)", what, want.name(),
             limit, pwr[0].state.name(), pwr[1].state.name());
      errors++;
    end
    if (want == PWR_LOW && (status[0].state != LINK_LOW || status[1].state != LINK_LOW)) begin
      $error("%s: link status not low power", what);
      errors++;
    end
  endtask

  task automatic wait_up(input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (waited < limit && !(status[0].state == LINK_UP && status[1].state == LINK_UP)) begin
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      $error("%s: link not up after %0d cycles", what, limit);
      errors++;
    end
  endtask

  task automatic report_power();
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display("side %0d power: %0d entries, %0d wakes, %0d wake errors, %0d refusals", side,
               lp_entries[side], lp_wakes[side], wake_errors[side], refusals[side]);
      $display("side %0d power words: LP_REQ %0d, LP_ACK %0d, LP_NAK %0d, LP_CANCEL %0d", side,
               lp_words[side][0], lp_words[side][1], lp_words[side][2], lp_words[side][3]);
      if (wake_errors[side] != 0) begin
        $error("side %0d wake errors", side);
        errors++;
      end
    end
  endtask

  // SEQUENCE
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = to_send[0] != 0 || to_send[1] != 0 || src_active[0] || src_active[1];
      for (int side = 0; side < NUM_SIDES; side++) begin
        busy |= free_queue[side].size() != 0;
        for (int vc = 0; vc < NUM_VCS; vc++) busy |= outstanding[side][vc] != 0;
      end
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      $error("traffic did not drain");
      errors++;
    end
  endtask

  task automatic wait_both_idle();
    while (!(pwr[0].idle && pwr[1].idle)) wait_cycles(1);
  endtask

  // One LP_REQ from side 0 under manual control
  task automatic side0_request(input string what);
    manual_ctl[0].request = 1'b1;
    wait_word(0, CTL_LP_REQ, 200, what);
    manual_ctl[0].request = 1'b0;
  endtask

  // Traffic both ways after a low-power case, then the counts
  task automatic final_traffic(input int unsigned count);
    to_send = '{count, count};
    wait_drained(100_000);
    check_all_delivered();
    report_power();
  endtask

  task automatic check_all_delivered();
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (received[1-side][vc] != sent[side][vc]) begin
          $error("side %0d vc %0d sent %0d, partner received %0d", side, vc, sent[side][vc],
                 received[1-side][vc]);
          errors++;
        end
      end
    end
  endtask

  task automatic report_word_mix();
    for (int side = 0; side < NUM_SIDES; side++) begin
      longint unsigned data_words;
      data_words = word_total[side] - word_control[side];
      $display("side %0d: %0d cycles measured, %0d words, %0d headers and payload, %0d control",
               side, window, word_total[side], data_words, word_control[side]);
      $display("side %0d: control share %0.2f %%, data rate %0.3f words per cycle", side,
               100.0 * real'(word_control[side]) / real'(word_total[side]),
               real'(data_words) / real'(window));
      $display("side %0d: %0d cycles stalled on a full replay buffer", side, full_stall[side]);
      if (full_stall[side] != 0) begin
        $error("side %0d stalled on a full replay buffer", side);
        errors++;
      end
      if (window == 0 || word_total[side] == 0) begin
        $error("side %0d: nothing measured", side);
        errors++;
      end
    end
  endtask

  // SIDEBAND RULES
  // Used by the tests that set sideband_checks, which drive enable at the falling edge. Each value
  // is sampled at the rising edge that ends its cycle, so cycle numbers match the test's reads.
  // The link goes down at the edge after the enable clears, and a word is chosen two cycles
  // before it leaves, so words may still leave in the two cycles after the clear.
  bit sideband_checks;
  logic [NUM_SIDES-1:0] enable_before;  // enable in the cycle before
  int unsigned disabled_for[NUM_SIDES];  // cycles in a row, this one too
  logic [NUM_SIDES-1:0] lp_req_before;
  logic [NUM_SIDES-1:0] lp_ack_before;
  bit ack_in_pulse[NUM_SIDES];  // lp_ack seen since lp_req rose
  int unsigned lp_req_rises[NUM_SIDES];
  longint unsigned req_rise_at[NUM_SIDES];
  longint unsigned req_fall_at[NUM_SIDES];
  longint unsigned ack_rise_at[NUM_SIDES];
  longint unsigned ack_fall_at[NUM_SIDES];
  longint unsigned train_at[NUM_SIDES];  // last TRAIN word on phy_tx

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (rst_n[side] && sideband_checks) begin
        ck_ctl_word_t word;
        word = ck_ctl_word_t'(phy_tx[side].word.data);
        if (phy_tx[side].lp_req && !lp_req_before[side]) begin
          lp_req_rises[side]++;
          req_rise_at[side]  = cycle;
          ack_in_pulse[side] = 1'b0;
          if (!enable_before[side]) begin
            $error("[%0d] side %0d raised lp_req with its enable clear in the cycle before", cycle,
                   side);
            errors++;
          end
        end
        if (phy_tx[side].lp_req && phy_rx[side].lp_ack && !ack_in_pulse[side]) begin
          ack_in_pulse[side] = 1'b1;
          ack_rise_at[side]  = cycle;
        end
        if (!phy_tx[side].lp_req && lp_req_before[side]) begin
          req_fall_at[side] = cycle;
          if (!ack_in_pulse[side] && cycle - req_rise_at[side] < 256) begin
            $error("[%0d] side %0d dropped lp_req %0d cycles after it rose, before lp_ack rose",
                   cycle, side, cycle - req_rise_at[side]);
            errors++;
          end
        end
        if (!phy_rx[side].lp_ack && lp_ack_before[side]) ack_fall_at[side] = cycle;
        disabled_for[side] = enable[side] ? 0 : disabled_for[side] + 1;
        if (phy_tx[side].valid && disabled_for[side] > 3) begin
          $error("[%0d] side %0d sent a word (%s, sequenced %0d) with its enable clear", cycle,
                 side, word.ctl.name(), evt[side].flit_tx);
          errors++;
        end
        if (phy_tx[side].valid && !evt[side].flit_tx && word.ctl == CTL_TRAIN) begin
          train_at[side] = cycle;
        end
      end
      enable_before[side] = enable[side];
      lp_req_before[side] = rst_n[side] && phy_tx[side].lp_req;
      lp_ack_before[side] = rst_n[side] && phy_rx[side].lp_ack;
    end
  end

  function automatic bit rx_control(input int unsigned side, input ck_ctl_e ctl);
    ck_ctl_word_t word;
    word = ck_ctl_word_t'(phy_rx[side].word.data);
    return phy_rx[side].valid && word.ctl == ctl && phy_rx[side].word.side == ck_sideword(
        phy_rx[side].word.data, '0, WK_CTRL
    );
  endfunction

  // ENABLE IN LOW POWER
  // Rounds of these tests start with both links up and idle, with manual power controls at rest.
  // Both must stay idle for longer than a round trip, because a word already chosen (a REPLAY
  // after a wake) ends the partner's handshake when it arrives.
  task automatic settle(input string what);
    int unsigned waited;
    int unsigned quiet;
    @(negedge clk);
    enable = '1;
    manual_ctl = '0;
    waited = 0;
    quiet = 0;
    while (waited < 5000 && quiet < 64) begin
      @(negedge clk);
      waited++;
      if (status[0].state == LINK_UP && status[1].state == LINK_UP && pwr[0].state == PWR_ON
          && pwr[1].state == PWR_ON && pwr[0].idle && pwr[1].idle) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 64) begin
      $error("%s: links not up and idle %0d cycles after the enables were set", what, waited);
      errors++;
    end
    $display("[%0d] %s", cycle, what);
  endtask

  task automatic wait_until_cycle(input longint unsigned last);
    while (cycle < last) @(negedge clk);
  endtask

  // Lock at side 0 falls for the given cycles. Returns in the first cycle without lock.
  task automatic drop_side0_lock(input int unsigned length, output longint unsigned fall);
    int unsigned waited;
    u_phy.drop_lock(1, length);
    waited = 0;
    while (phy_rx[0].lock && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (phy_rx[0].lock) begin
      $error("lock at side 0 did not fall");
      errors++;
    end
    fall = cycle;
  endtask

  // Returns in the cycle in which lp_req of the side rises, or after the limit
  task automatic wait_lp_req(input int unsigned side, input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (!phy_tx[side].lp_req && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!phy_tx[side].lp_req) begin
      $error("%s: side %0d did not raise lp_req within %0d cycles", what, side, limit);
      errors++;
    end
  endtask

  // A link that had to wake while lp_req waited for lp_ack drops lp_req two cycles after lp_ack
  // rises. Called at least four cycles after lp_ack rose.
  task automatic check_drop_after_ack(input int unsigned side, input longint unsigned rise,
                                      input string what);
    if (req_rise_at[side] != rise || !ack_in_pulse[side]) begin
      $error("%s: side %0d saw no lp_ack for the lp_req raised in cycle %0d", what, side, rise);
      errors++;
    end else if (req_fall_at[side] <= rise) begin
      $error("%s: side %0d still holds lp_req, lp_ack rose in cycle %0d", what, side,
             ack_rise_at[side]);
      errors++;
    end else if (req_fall_at[side] != ack_rise_at[side] + 2) begin
      $error("%s: side %0d dropped lp_req in cycle %0d, lp_ack rose in cycle %0d", what, side,
             req_fall_at[side], ack_rise_at[side]);
      errors++;
    end
  endtask

  // After the wake the PHY lets lp_ack fall and the link trains on it.
  task automatic check_trains(input int unsigned side, input longint unsigned after,
                              input string what);
    int unsigned waited;
    waited = 0;
    while (waited < 400 && !(ack_fall_at[side] > after && train_at[side] > ack_fall_at[side])) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 400) begin
      $error("%s: side %0d sent no TRAIN word after lp_ack fell (cycle %0d)", what, side,
             ack_fall_at[side]);
      errors++;
    end
  endtask

  // Status DOWN and port state ON in every cycle from the first given one to the end of the
  // clear. The status may lag the drop of lp_req by one cycle.
  task automatic hold_disabled(input int unsigned side, input longint unsigned last,
                               input longint unsigned down_from, input string what);
    bit reported;
    reported = 1'b0;
    while (cycle < last) begin
      @(negedge clk);
      if (cycle >= down_from && !reported
          && (status[side].state != LINK_DOWN || pwr[side].state != PWR_ON)) begin
        $error("%s: side %0d disabled shows status %s and port state %s in cycle %0d", what, side,
               status[side].state.name(), pwr[side].state.name(), cycle);
        errors++;
        reported = 1'b1;
      end
    end
  endtask

  task automatic wait_both_low(input string what);
    int unsigned waited;
    waited = 0;
    while (waited < 2000 && !(pwr[0].state == PWR_LOW && pwr[1].state == PWR_LOW
           && phy_rx[0].lp_ack && phy_rx[1].lp_ack)) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 2000) begin
      $error("%s: both sides not in low power after 2000 cycles", what);
      errors++;
    end
  endtask

  // The PHY is slow to reach low power, and side 0's enable clears for a few cycles while lp_req
  // waits for lp_ack. With keep_clear the enable stays clear until well after lp_ack rose.
  task automatic entry_clear_round(input int unsigned position, input int unsigned length,
                                   input bit keep_clear);
    string           what;
    longint unsigned rise;
    longint unsigned restored;
    int unsigned     waited;
    bit              reached;
    what = $sformatf("clear %0d cycles after lp_req for %0d", position, keep_clear ? 0 : length);
    settle(what);
    side0_request(what);
    wait_lp_req(0, 200, what);
    rise = cycle;
    wait_until_cycle(rise + position);
    reached   = phy_tx[0].lp_req && !phy_rx[0].lp_ack;
    enable[0] = 1'b0;
    if (!keep_clear) begin
      wait_until_cycle(rise + position + length);
      enable[0] = 1'b1;
    end
    restored = cycle;

    waited   = 0;
    while (waited < 400 && !(req_rise_at[0] == rise && ack_in_pulse[0])) begin
      @(negedge clk);
      waited++;
    end
    if (!keep_clear && ack_rise_at[0] <= restored) reached = 1'b0;
    wait_until_cycle(ack_rise_at[0] + 4);
    check_drop_after_ack(0, rise, what);
    if (keep_clear) begin
      hold_disabled(0, ack_rise_at[0] + 60, ack_rise_at[0] + 3, what);
      @(negedge clk);
      enable[0] = 1'b1;
      restored  = cycle;
    end
    check_trains(0, rise, what);
    wait_up(5000, what);

    // The partner saw wake_det during its own entry, so it also drops two cycles after lp_ack.
    if (req_rise_at[1] > rise) check_drop_after_ack(1, req_rise_at[1], what);
    else begin
      $error("%s: side 1 did not enter", what);
      errors++;
    end
    if (!reached) begin
      $error("%s: the clear did not fall between lp_req and lp_ack", what);
      errors++;
    end
  endtask

  // Both sides in low power, then one side's enable clears for length cycles.
  task automatic low_clear_round(input int unsigned side, input int unsigned length);
    string           what;
    longint unsigned cleared;
    bit              reached;
    what = $sformatf("side %0d clear in low power for %0d", side, length);
    settle(what);
    side0_request(what);
    wait_both_low(what);
    wait_cycles(20);
    @(negedge clk);
    reached = phy_tx[side].lp_req && phy_rx[side].lp_ack && pwr[side].state == PWR_LOW
        && status[side].state == LINK_LOW;
    enable[side] = 1'b0;
    cleared = cycle;
    @(negedge clk);
    if (phy_tx[side].lp_req || pwr[side].state == PWR_LOW) begin
      $error("%s: side %0d has lp_req %0d and port state %s in the cycle after the clear", what,
             side, phy_tx[side].lp_req, pwr[side].state.name());
      errors++;
    end
    hold_disabled(side, cleared + length, cleared + 2, what);
    enable[side] = 1'b1;
    check_trains(side, cleared, what);
    wait_up(5000, what);
    if (!reached) begin
      $error("%s: side %0d was not in low power at the clear", what, side);
      errors++;
    end
  endtask

  // Lock at side 0 stays low, so the link trains and probes its partner once the lock has been
  // low for 1,024 cycles. A negative offset clears the enable before the probe would raise
  // lp_req, -1 in the last cycle before it.
  int probe_offset;  // probe rise after the lock fell, measured with the enable set

  task automatic probe_clear_round(input int offset, input int unsigned length, output bit reached);
    string           what;
    longint unsigned fall;
    int unsigned     rises;
    what = $sformatf("clear %0d cycles from the probe for %0d", offset, length);
    settle(what);
    drop_side0_lock(probe_offset + length + 100, fall);
    wait_until_cycle(longint'(fall) + probe_offset + offset);
    reached = !phy_rx[0].lock && status[0].state == LINK_TRAIN && (offset >= 0
        || !phy_tx[0].lp_req);
    enable[0] = 1'b0;
    rises = lp_req_rises[0];
    wait_until_cycle(cycle + length);
    if (offset < 0 && lp_req_rises[0] != rises) begin
      $error("%s: side 0 raised lp_req in cycle %0d while disabled", what, req_rise_at[0]);
      errors++;
    end
    enable[0] = 1'b1;
    if (!reached) begin
      $error("%s: side 0 was not training with lock low at the clear", what);
      errors++;
    end
  endtask

  // Entry handshake from side 0's LP_REQ. Sweep rounds clear one side's enable some cycles after
  // the handshake word that side sent, LP_REQ for side 0 and LP_ACK for side 1, and sort the
  // round by what the side had received and whether lp_req had risen.
  typedef enum int {
    CLEAR_WAITING,   // before the answer (LP_ACK at side 0, lock low at side 1)
    CLEAR_ACTING,    // answer received, lp_req not yet decided
    CLEAR_DECIDING,  // last cycle before lp_req would rise
    CLEAR_RAISED,    // lp_req already high
    CLEAR_KINDS
  } clear_kind_e;

  int unsigned clear_rounds[NUM_SIDES][CLEAR_KINDS];

  // The answer is LP_ACK for the requester and lock falling for the responder.
  function automatic bit answered_now(input int unsigned side);
    return side == 0 ? rx_control(0, CTL_LP_ACK) : !phy_rx[1].lock;
  endfunction

  // Cycles from the side's own handshake word to its answer and to its lp_req, from a round
  // with the enable set.
  task automatic handshake_times(input int unsigned side, output int unsigned answer,
                                 output int unsigned raise);
    longint unsigned sent;
    longint unsigned answered;
    int unsigned     waited;
    settle("reference handshake");
    side0_request("reference handshake");
    if (side == 1) wait_word(1, CTL_LP_ACK, 200, "reference handshake");
    sent = cycle;
    answered = 0;
    waited = 0;
    while (!phy_tx[side].lp_req && waited < 200) begin
      if (answered == 0 && answered_now(side)) begin
        answered = cycle;
      end
      @(negedge clk);
      waited++;
    end
    if (waited == 200 || answered == 0) begin
      $error("reference handshake of side %0d: no answer or no lp_req", side);
      errors++;
    end
    answer = int'(answered - sent);
    raise  = int'(cycle - sent);
    $display("side %0d: answer %0d and lp_req %0d cycles after its handshake word", side, answer,
             raise);
    wait_both_low("reference handshake");
    manual_ctl[0].wake = 1'b1;
    wait_up(5000, "reference handshake");
  endtask

  task automatic handshake_clear_round(input int unsigned side, input int unsigned position,
                                       input int unsigned answer_to_raise);
    string           what;
    longint unsigned sent;
    longint unsigned answered;
    longint unsigned cleared;
    int unsigned     rises_before  [NUM_SIDES];
    int unsigned     entries_before[NUM_SIDES];
    bit              raised;
    clear_kind_e     kind;
    what = $sformatf("side %0d clear %0d cycles after its handshake word", side, position);
    settle(what);
    for (int other = 0; other < NUM_SIDES; other++) begin
      rises_before[other]   = lp_req_rises[other];
      entries_before[other] = lp_entries[other];
    end
    side0_request(what);
    if (side == 1) wait_word(1, CTL_LP_ACK, 200, what);
    sent = cycle;
    answered = 0;
    while (cycle < sent + position) begin
      if (answered == 0 && answered_now(side)) begin
        answered = cycle;
      end
      @(negedge clk);
    end
    if (answered == 0 && answered_now(side)) begin
      answered = cycle;
    end
    raised = phy_tx[side].lp_req;
    enable[side] = 1'b0;
    cleared = cycle;

    // The answer still arrives at a disabled side, so every round can be sorted.
    while (cycle < cleared + 48) begin
      @(negedge clk);
      if (answered == 0 && answered_now(side)) begin
        answered = cycle;
      end
      if (!raised && cycle >= cleared + 2 && (status[side].state != LINK_DOWN
          || pwr[side].state != PWR_ON)) begin
        $error("%s: side %0d disabled shows status %s and port state %s in cycle %0d", what, side,
               status[side].state.name(), pwr[side].state.name(), cycle);
        errors++;
        break;
      end
    end
    if (raised) begin
      check_drop_after_ack(side, req_rise_at[side], what);
      hold_disabled(side, cycle + 20, ack_rise_at[side] + 3, what);
    end else begin
      wait_until_cycle(cleared + 48);
      if (lp_req_rises[side] != rises_before[side] || lp_entries[side] != entries_before[side])
      begin
        $error("%s: side %0d raised lp_req or entered after its enable cleared", what, side);
        errors++;
      end
    end

    @(negedge clk);
    enable[side] = 1'b1;
    // A requester left alone in low power is woken by demand, which saves the partner's probe.
    if (side == 1) manual_ctl[0].wake = 1'b1;
    wait_up(5000, what);
    if (!raised && side == 0 && lp_req_rises[1] != rises_before[1]) begin
      $error("%s: side 1 raised lp_req though side 0 never did", what);
      errors++;
    end

    if (answered == 0) begin
      $error("%s: side %0d never received its answer", what, side);
      errors++;
    end else begin
      if (raised) kind = CLEAR_RAISED;
      else if (cleared < answered) kind = CLEAR_WAITING;
      else if (cleared + 1 < answered + answer_to_raise) kind = CLEAR_ACTING;
      else if (cleared + 1 == answered + answer_to_raise) kind = CLEAR_DECIDING;
      else begin
        $error("%s: side %0d has lp_req low %0d cycles after its answer", what, side,
               cleared - answered);
        errors++;
        kind = CLEAR_KINDS;
      end
      if (kind != CLEAR_KINDS) clear_rounds[side][kind]++;
    end
  endtask

  // WAKE SWEEP
  // Side 0 asks for low power, and demand reaches side 0, side 1 or both at a chosen cycle of the
  // handshake. Round cycles count from the cycle in which side 0's request rises.
  typedef enum int {
    MARK_REQ_LEFT,  // LP_REQ on side 0's phy_tx
    MARK_REQ_IN,    // LP_REQ on side 1's phy_rx
    MARK_ACK_IN,    // LP_ACK on side 0's phy_rx
    MARK_RISE0,     // lp_req rises
    MARK_RISE1,
    MARK_LOW0,      // lp_ack rises
    MARK_LOW1,
    MARK_FALL0,     // lp_req falls
    MARK_FALL1,
    MARK_LOCK0,     // lock back after the partner's lp_req fell
    MARK_LOCK1,
    MARKS
  } sweep_mark_e;

  typedef enum int {
    POINT_NO_REQUEST,     // side 0 demand before its LP_REQ left
    POINT_REFUSED,        // side 1 demand by the cycle in which it acts on the LP_REQ
    POINT_WITHDRAWN,      // side 0 demand before it acts on the LP_ACK
    POINT_HANDSHAKE,      // entry agreed, own lp_req still low
    POINT_OWN_ENTRY,      // own PHY entering
    POINT_PARTNER_ENTRY,  // own PHY low, partner PHY entering
    POINT_BOTH_LOW,
    POINTS
  } sweep_point_e;

  // A PHY reaches low power within 256 cycles of lp_req rising. Counting the cycle of the rise,
  // the latest lp_ack rises 255 cycles after lp_req.
  localparam int unsigned ENTRY_LIMIT = 255;  // lp_req rise to lp_ack rise
  localparam int unsigned WAKE_LIMIT = 1000;  // lp_req fall to lock at the partner
  // Demand to both sides up. This is the worst case of Wake with the wake delay at its limit
  // and 80 cycles left for training.
  localparam int unsigned UP_BOUND = 26 + 4 + 256 + 4 + 256 + 2 + WAKE_LIMIT + 80;

  bit                              sweeping;
  longint unsigned                 marked           [    MARKS];
  int unsigned                     sweep_rises      [NUM_SIDES];
  int unsigned                     sweep_lows       [NUM_SIDES];
  int unsigned                     sweep_wakes      [NUM_SIDES];
  int unsigned                     sweep_wake_errors[NUM_SIDES];
  logic            [NUM_SIDES-1:0] sweep_req_q;
  logic            [NUM_SIDES-1:0] sweep_ack_q;

  function automatic void mark(input sweep_mark_e kind);
    if (marked[kind] == 0) marked[kind] = cycle;
  endfunction

  always @(posedge clk) begin
    if (sweeping) begin
      ck_ctl_word_t word;
      word = ck_ctl_word_t'(phy_tx[0].word.data);
      if (phy_tx[0].valid && !evt[0].flit_tx && word.ctl == CTL_LP_REQ) mark(MARK_REQ_LEFT);
      if (rx_control(1, CTL_LP_REQ)) mark(MARK_REQ_IN);
      if (rx_control(0, CTL_LP_ACK)) mark(MARK_ACK_IN);
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (phy_tx[side].lp_req && !sweep_req_q[side]) begin
          sweep_rises[side]++;
          mark(sweep_mark_e'(MARK_RISE0 + side));
        end
        if (!phy_tx[side].lp_req && sweep_req_q[side]) mark(sweep_mark_e'(MARK_FALL0 + side));
        if (phy_rx[side].lp_ack && !sweep_ack_q[side]) begin
          sweep_lows[side]++;
          mark(sweep_mark_e'(MARK_LOW0 + side));
        end
        if (!phy_rx[side].lp_ack && sweep_ack_q[side]) sweep_wakes[side]++;
        if (pwr[side].wake_error) sweep_wake_errors[side]++;
        if (marked[MARK_FALL0+1-side] != 0 && phy_rx[side].lock) begin
          mark(sweep_mark_e'(MARK_LOCK0 + side));
        end
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      sweep_req_q[side] <= phy_tx[side].lp_req;
      sweep_ack_q[side] <= phy_rx[side].lp_ack;
    end
  end

  int unsigned sweep_entry[NUM_SIDES];  // lp_req rise to lp_ack rise of each PHY
  int unsigned wake_shortest;
  int unsigned wake_longest;
  longint reference[MARKS];  // marks of a round with demand after both PHYs are low
  int unsigned point_rounds[3][POINTS];
  int unsigned at_own_ack[3];  // rounds with demand in the cycle the own lp_ack rose
  int unsigned up_worst;

  // A mark not seen counts as later than any demand.
  function automatic bit ahead_of(input longint demand, input longint at);
    return at < 0 || demand < at;
  endfunction

  // Which part of the handshake a demand met, from the marks of a round. Demand at a negative
  // cycle is none.
  function automatic sweep_point_e point_of(input longint at[MARKS], input longint demand0,
                                            input longint demand1);
    int     side;
    longint demand;
    if (demand0 >= 0 && ahead_of(demand0, at[MARK_REQ_LEFT])) return POINT_NO_REQUEST;
    if (demand1 >= 0 && (at[MARK_REQ_IN] < 0 || demand1 <= at[MARK_REQ_IN] + 4)) begin
      return POINT_REFUSED;
    end
    if (demand0 >= 0 && (at[MARK_ACK_IN] < 0 || demand0 < at[MARK_ACK_IN] + 4)) begin
      return POINT_WITHDRAWN;
    end
    side   = demand0 >= 0 ? 0 : 1;
    demand = side == 0 ? demand0 : demand1;
    if (ahead_of(demand, at[MARK_RISE0+side])) return POINT_HANDSHAKE;
    if (ahead_of(demand, at[MARK_LOW0+side])) return POINT_OWN_ENTRY;
    if (ahead_of(demand, at[MARK_LOW0+1-side])) return POINT_PARTNER_ENTRY;
    return POINT_BOTH_LOW;
  endfunction

  function automatic string who_name(input int unsigned who);
    return who == 2 ? "both sides" : $sformatf("side %0d", who);
  endfunction

  // Demand reaches side who (2 for both) position cycles after side 0's request rises, or eight
  // cycles after both PHYs are low when the position is negative.
  task automatic wake_round(input int unsigned who, input int position);
    string           what;
    longint unsigned start;
    longint unsigned demand_at;
    longint unsigned up_at;
    longint          at             [    MARKS];
    longint          demand         [NUM_SIDES];
    int unsigned     wake           [NUM_SIDES];
    int unsigned     retrains_before[NUM_SIDES];
    int unsigned     probes_before  [NUM_SIDES];
    int unsigned     both_low_for;
    bit              placed;
    bit              entering;
    sweep_point_e    point;
    sweep_point_e    intended;
    int              side;
    ck_ctl_word_t    word;

    what = position < 0 ? $sformatf("demand at %s after both PHYs are low", who_name(who)) :
        $sformatf("demand at %s %0d cycles after the request", who_name(who), position);
    settle(what);
    for (int other = 0; other < NUM_SIDES; other++) begin
      wake[other] = $urandom_range(wake_longest, wake_shortest);
      u_phy.stall_wake(other, wake[other] - 1);
      retrains_before[other]   = evt_count[other][4];
      probes_before[other]     = probes[other];
      sweep_rises[other]       = 0;
      sweep_lows[other]        = 0;
      sweep_wakes[other]       = 0;
      sweep_wake_errors[other] = 0;
    end
    for (int kind = 0; kind < MARKS; kind++) marked[kind] = 0;
    sweeping = 1'b1;
    start = cycle;
    manual_ctl[0].request = 1'b1;

    // Demand placement, then wait for both sides up with each PHY awake
    placed = 1'b0;
    demand_at = 0;
    both_low_for = 0;
    up_at = 0;
    while (cycle < start + 3000 + UP_BOUND) begin
      word = ck_ctl_word_t'(phy_tx[0].word.data);
      if (phy_tx[0].valid && !evt[0].flit_tx && word.ctl == CTL_LP_REQ) begin
        manual_ctl[0].request = 1'b0;
      end
      both_low_for = phy_rx[0].lp_ack && phy_rx[1].lp_ack ? both_low_for + 1 : 0;
      if (!placed && (position >= 0 ? cycle == start + position : both_low_for == 8)) begin
        if (who != 1) begin
          manual_ctl[0].wake = 1'b1;
          manual_ctl[0].request = 1'b0;
        end
        if (who != 0) manual_ctl[1].wake = 1'b1;
        demand_at = cycle;
        placed = 1'b1;
      end
      if (placed && cycle >= demand_at + 600 && status[0].state == LINK_UP
          && status[1].state == LINK_UP && sweep_lows[0] == sweep_wakes[0]
          && sweep_lows[1] == sweep_wakes[1]) begin
        up_at = cycle;
        break;
      end
      @(negedge clk);
    end
    if (!placed) begin
      $error("%s: the demand was never placed", what);
      errors++;
    end else if (up_at == 0) begin
      $error("%s: link not up with both PHYs awake %0d cycles after the demand", what,
             cycle - demand_at);
      errors++;
    end

    // Traffic after the wake
    to_send = '{4, 4};
    wait_drained(20_000);
    check_all_delivered();
    wait_cycles(40);
    sweeping = 1'b0;

    for (int kind = 0; kind < MARKS; kind++) begin
      at[kind] = marked[kind] == 0 ? -1 : marked[kind] - start;
    end
    demand[0] = who != 1 && placed ? demand_at - start : -1;
    demand[1] = who != 0 && placed ? demand_at - start : -1;
    point = point_of(at, demand[0], demand[1]);
    entering = point >= POINT_HANDSHAKE;
    side = who == 1 ? 1 : 0;

    // Counts of the round
    for (int other = 0; other < NUM_SIDES; other++) begin
      if (sweep_rises[other] != int'(entering) || sweep_lows[other] != int'(entering)
          || sweep_wakes[other] != int'(entering)) begin
        $error("%s (%s): side %0d raised lp_req %0d times, its PHY entered %0d and woke %0d times",
               what, point.name(), other, sweep_rises[other], sweep_lows[other],
               sweep_wakes[other]);
        errors++;
      end
      if (probes[other] != probes_before[other]) begin
        $error("%s (%s): side %0d sent %0d wake probes", what, point.name(), other,
               probes[other] - probes_before[other]);
        errors++;
      end
      if (sweep_wake_errors[other] != 0) begin
        $error("%s (%s): side %0d signalled %0d wake errors", what, point.name(), other,
               sweep_wake_errors[other]);
        errors++;
      end
      if (evt_count[other][4] != retrains_before[other]) begin
        $error("%s (%s): side %0d went from up to training", what, point.name(), other);
        errors++;
      end
    end

    // Entry and wake inside the limits, and the time to up
    if (entering) begin
      for (int other = 0; other < NUM_SIDES; other++) begin
        longint entry_cycles;
        longint wake_cycles;
        entry_cycles = at[MARK_LOW0+other] - at[MARK_RISE0+other];
        wake_cycles  = at[MARK_LOCK0+1-other] - at[MARK_FALL0+other];
        if (at[MARK_LOW0+other] < 0 || entry_cycles != sweep_entry[other]) begin
          $error("%s: PHY of side %0d reached low power %0d cycles after lp_req, set to %0d", what,
                 other, entry_cycles, sweep_entry[other]);
          errors++;
        end
        if (at[MARK_LOCK0+1-other] < 0 || at[MARK_FALL0+other] < 0 || wake_cycles != wake[other])
        begin
          $error("%s: PHY of side %0d woke in %0d cycles, set to %0d", what, other, wake_cycles,
                 wake[other]);
          errors++;
        end
      end
      if (up_at != 0 && up_at - demand_at > UP_BOUND) begin
        $error("%s (%s): link up %0d cycles after the demand, limit %0d", what, point.name(),
               up_at - demand_at, UP_BOUND);
        errors++;
      end
      if (up_at != 0 && up_at - demand_at > up_worst) up_worst = up_at - demand_at;
    end

    // The point met must be the one the reference round predicts.
    intended = POINT_BOTH_LOW;
    if (position >= 0) begin
      intended = point_of(reference, who != 1 ? position : -1, who != 0 ? position : -1);
    end
    if (!placed || point != intended) begin
      $error("%s: demand met %s, intended %s", what, point.name(), intended.name());
      errors++;
    end
    point_rounds[who][point]++;
    if (at[MARK_LOW0+side] >= 0 && demand[side] == at[MARK_LOW0+side]) at_own_ack[who]++;

    $display("[%0d] %s: %s, %0d after own lp_ack, wake %0d and %0d, up after %0d", cycle, what,
             point.name(), at[MARK_LOW0+side] < 0 ? 0 : demand[side] - at[MARK_LOW0+side], wake[0],
             wake[1], up_at == 0 ? 0 : up_at - demand_at);
    if (position < 0) reference = at;
  endtask

  function automatic void add_position(ref int positions[$], input longint position);
    if (position < 0) return;
    foreach (positions[k]) if (positions[k] == position) return;
    positions.push_back(int'(position));
  endfunction

  // Every step cycles from before the handshake word of the demand side until after both PHYs
  // are low, plus the cycles around each mark of the reference round.
  task automatic wake_sweep(input int unsigned who, input int unsigned step);
    int     positions[$];
    longint first;
    longint last;
    first = who == 1 ? reference[MARK_REQ_IN] - 8 : reference[MARK_REQ_LEFT] - 4;
    last  = reference[MARK_LOW1] + 24;
    first += $urandom_range(step - 1, 0);
    for (longint position = first; position <= last; position += step) begin
      add_position(positions, position);
    end
    for (int delta = -3; delta <= 1; delta++) begin
      add_position(positions, reference[MARK_REQ_LEFT] + delta);
    end
    for (int delta = -1; delta <= 1; delta++) begin
      add_position(positions, reference[MARK_REQ_IN] + 4 + delta);
      add_position(positions, reference[MARK_ACK_IN] + 4 + delta);
      add_position(positions, reference[MARK_RISE0] + delta);
      add_position(positions, reference[MARK_RISE1] + delta);
      add_position(positions, reference[MARK_LOW0] + delta);
      add_position(positions, reference[MARK_LOW1] + delta);
    end
    positions.sort();
    foreach (positions[k]) wake_round(who, positions[k]);
  endtask

  task automatic check_sweep(input int unsigned who);
    sweep_point_e needed [$];
    string        counts;
    counts = "";
    for (int kind = 0; kind < POINTS; kind++) begin
      counts = {counts, $sformatf(" %s %0d", sweep_point_e'(kind), point_rounds[who][kind])};
    end
    $display("demand at %s:%s, %0d at the own lp_ack", who_name(who), counts, at_own_ack[who]);
    needed = '{POINT_OWN_ENTRY, POINT_BOTH_LOW};
    if (who != 1) begin
      needed.push_back(POINT_NO_REQUEST);
      needed.push_back(POINT_PARTNER_ENTRY);
    end
    if (who == 0) needed.push_back(POINT_WITHDRAWN);
    if (who != 0) needed.push_back(POINT_REFUSED);
    if (who == 1 || reference[MARK_RISE0] > reference[MARK_ACK_IN] + 4) begin
      needed.push_back(POINT_HANDSHAKE);
    end
    foreach (needed[k]) begin
      if (point_rounds[who][needed[k]] == 0) begin
        $error("demand at %s never met %s", who_name(who), needed[k].name());
        errors++;
      end
    end
    if (at_own_ack[who] == 0) begin
      $error("demand at %s never met the cycle of its own lp_ack", who_name(who));
      errors++;
    end
  endtask

  string       test;
  int unsigned seed;
  int unsigned packets;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 1500;
    void'($urandom(seed));
    errors = 0;
    allow_loss = 1'b0;
    gap_one_in = 4;
    max_packets = 1'b0;
    measuring = 1'b0;
    pwr_cfg = '0;
    manual_ctl = '0;
    lp_ack_stuck = '0;
    lp_ack_held = '0;
    quiet_entry = 1'b0;
    entry_delay = 0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      manual[side] = 1'b0;
      lp_entries[side] = 0;
      lp_wakes[side] = 0;
      wake_errors[side] = 0;
      refusals[side] = 0;
      seq_words[side] = 0;
      corrupt_at[side] = 0;
      replays[side] = 0;
      crc_errors[side] = 0;
      probes[side] = 0;
      for (int k = 0; k < 4; k++) lp_words[side][k] = 0;
      enable_before[side] = 1'b0;
      disabled_for[side] = 0;
      lp_req_before[side] = 1'b0;
      lp_ack_before[side] = 1'b0;
      ack_in_pulse[side] = 1'b0;
      lp_req_rises[side] = 0;
      req_rise_at[side] = 0;
      req_fall_at[side] = 0;
      ack_rise_at[side] = 0;
      ack_fall_at[side] = 0;
      train_at[side] = 0;
      for (int kind = 0; kind < CLEAR_KINDS; kind++) clear_rounds[side][kind] = 0;
    end
    sideband_checks = 1'b0;
    probe_offset = 0;
    window = 0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      word_total[side]   = 0;
      word_control[side] = 0;
      full_stall[side]   = 0;
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      to_send[side] = 0;
      epoch[side]   = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        sent[side][vc] = 0;
        received[side][vc] = 0;
        last_number[side][vc] = -1;
        last_epoch[side][vc] = 0;
      end
    end
    enable = '0;
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    phy_rst_n = 1'b1;
    rst_n = '1;
    #0;
    phy_rst_n = 1'b0;
    rst_n = '0;
    wait_cycles(5);
    phy_rst_n = 1'b1;
    rst_n = '1;
    wait_cycles(3);
    enable = '1;

    case (test)
      "basic": begin
        to_send = '{packets, packets};
        wait_drained(200_000);
        check_all_delivered();
      end
      "full_rate": begin
        gap_one_in = 0;
        max_packets = 1'b1;
        to_send = '{packets, packets};
        while (status[0].state != LINK_UP || status[1].state != LINK_UP) wait_cycles(1);
        wait_cycles(500);
        measuring = 1'b1;
        while (to_send[0] != 0 && to_send[1] != 0) wait_cycles(1);
        measuring = 1'b0;
        wait_drained(200_000);
        check_all_delivered();
        report_word_mix();
      end
      // Side 1 sends nothing, so every ACK to side 0 rides in a CARRIER at its deadline.
      "one_way": begin
        gap_one_in = 0;
        max_packets = 1'b1;
        to_send = '{packets, 0};
        while (status[0].state != LINK_UP || status[1].state != LINK_UP) wait_cycles(1);
        wait_cycles(500);
        measuring = 1'b1;
        while (to_send[0] != 0) wait_cycles(1);
        measuring = 1'b0;
        wait_drained(200_000);
        check_all_delivered();
        report_word_mix();
      end
      // Bursts of traffic in either direction, each followed by low power on both sides.
      "lp_cycles", "lp_errors": begin
        pwr_cfg.idle = 16'd64;
        if (test == "lp_errors") begin
          u_phy.set_error_rate(0, 300);
          u_phy.set_error_rate(1, 300);
        end
        wait_up(5000, "bring-up");
        for (int k = 0; k < 10; k++) begin
          int unsigned pick;
          wait_state(PWR_LOW, 20_000, $sformatf("round %0d", k));
          wait_cycles($urandom_range(200, 1));
          pick = $urandom_range(2, 0);
          if (pick != 1) to_send[0] += $urandom_range(40, 1);
          if (pick != 0) to_send[1] += $urandom_range(40, 1);
          wait_drained(100_000);
        end
        wait_state(PWR_LOW, 20_000, "end");
        wait_cycles(2);
        check_all_delivered();
        report_power();
        for (int side = 0; side < NUM_SIDES; side++) begin
          if (lp_entries[side] < 11) begin
            $error("side %0d entered low power %0d times, expected 11", side, lp_entries[side]);
            errors++;
          end
        end
      end
      // Side 1 has demand, so it refuses every LP_REQ with LP_NAK until the demand goes.
      "lp_nak": begin
        pwr_cfg.idle = 16'd32;
        manual[1] = 1'b1;
        manual_ctl[1].wake = 1'b1;
        to_send = '{20, 20};
        wait_drained(100_000);
        wait_cycles(2000);
        report_power();
        if (lp_words[1][2] < 2 || refusals[0] < 2 || lp_entries[0] != 0 || lp_entries[1] != 0) begin
          $error("expected repeated LP_NAK and no entry");
          errors++;
        end
        manual_ctl[1].wake = 1'b0;
        wait_state(PWR_LOW, 5000, "entry after the demand went");
        if (lp_words[1][1] == 0) begin
          $error("side 1 never sent LP_ACK");
          errors++;
        end
        manual_ctl[1].wake = 1'b1;
        wait_state(PWR_ON, 5000, "wake by side 1");
        final_traffic(30);
      end
      // Both sides request in the same cycle, so the LP_REQ words cross and each side answers
      // the other's with LP_ACK.
      "lp_both": begin
        manual  = '{1'b1, 1'b1};
        to_send = '{20, 20};
        wait_drained(100_000);
        wait_both_idle();
        manual_ctl[0].request = 1'b1;
        manual_ctl[1].request = 1'b1;
        wait_state(PWR_LOW, 5000, "entry");
        manual_ctl[0].request = 1'b0;
        manual_ctl[1].request = 1'b0;
        if (lp_words[0][0] != 1 || lp_words[1][0] != 1 || lp_words[0][1] != 1
            || lp_words[1][1] != 1) begin
          $error("expected one LP_REQ and one LP_ACK from each side");
          errors++;
        end
        wait_cycles(300);
        manual_ctl[0].wake = 1'b1;
        wait_state(PWR_ON, 5000, "wake by side 0");
        manual_ctl[0].wake = 1'b0;
        final_traffic(20);
      end
      // Side 1 is reset while both sides sleep. Its PHY wakes with the reset, side 0 sees
      // wake_det, and the bring-up acts on the fresh partner.
      "lp_partner_reset": begin
        int unsigned acted_before;
        pwr_cfg.idle = 16'd64;
        to_send = '{20, 20};
        wait_drained(100_000);
        wait_state(PWR_LOW, 20_000, "entry");
        wait_cycles(100);
        // The first bring-up already counts one action on a fresh partner
        acted_before = evt_count[0][2];
        rst_n[1] = 1'b0;
        epoch[1]++;
        wait_cycles(5);
        rst_n[1] = 1'b1;
        wait_up(10_000, "after the reset");
        if (evt_count[0][2] == acted_before) begin
          $error("side 0 did not act on the reset partner");
          errors++;
        end
        to_send = '{20, 20};
        wait_drained(100_000);
        wait_state(PWR_LOW, 20_000, "entry after the reset");
        check_all_delivered();
        report_power();
      end
      // Side 0's PHY never reports low power, so side 0 counts a wake error and wakes, and its
      // PHY's wake brings side 1 back as well.
      "lp_wake_error": begin
        pwr_cfg.idle = 16'd64;
        lp_ack_stuck[0] = 1'b1;
        to_send = '{20, 20};
        wait_drained(100_000);
        while (wake_errors[0] == 0 && cycle < 20_000) wait_cycles(1);
        lp_ack_stuck[0] = 1'b0;
        if (wake_errors[0] != 1) begin
          $error("side 0 counted %0d wake errors, expected 1", wake_errors[0]);
          errors++;
        end
        wait_up(5000, "after the wake error");
        to_send = '{20, 20};
        wait_drained(100_000);
        check_all_delivered();
        if (wake_errors[1] != 0) begin
          $error("side 1 counted a wake error");
          errors++;
        end
        wake_errors[0] = 0;
        report_power();
      end
      // The first word after a wake is corrupted, then the last word before an entry.
      "lp_wake_replay": begin
        pwr_cfg.idle = 16'd64;
        max_packets  = 1'b1;
        wait_state(PWR_LOW, 20_000, "first entry");
        arm_corruption(0, 1);
        to_send[0] = 1;
        wait_drained(100_000);
        expect_corrupted(0, "after the wake");
        if (replays[0] == 0 || crc_errors[1] == 0) begin
          $error("no replay after the word corrupted after the wake");
          errors++;
        end
        wait_state(PWR_LOW, 20_000, "second entry");
        arm_corruption(0, MAX_PKT_FLITS);
        to_send[0] = 1;
        wait_drained(100_000);
        expect_corrupted(0, "before the entry");
        wait_state(PWR_LOW, 20_000, "third entry");
        if (replays[0] < 2 || crc_errors[1] < 2) begin
          $error("no replay of the word corrupted before the entry");
          errors++;
        end
        check_all_delivered();
        report_power();
      end
      // Side 0 withdraws its LP_REQ when demand arrives just after the word left. Side 1 must
      // leave its wait on LP_CANCEL, long before its 512-cycle limit, and no side enters.
      "lp_withdraw": begin
        int unsigned flit_cycles;
        int unsigned hold_cycles;
        manual  = '{1'b1, 1'b1};
        to_send = '{10, 10};
        wait_drained(100_000);
        wait_both_idle();
        side0_request("request");
        manual_ctl[0].wake = 1'b1;
        to_send[0] = 1;
        time_first_flit(0, 200, flit_cycles);
        $display("side 0 first flit %0d cycles after the demand", flit_cycles);
        wait_word(1, CTL_LP_ACK, 200, "answer");
        hold_cycles = 0;
        while (pwr[1].state != PWR_ON && hold_cycles < 200) begin
          wait_cycles(1);
          hold_cycles++;
        end
        $display("side 1 waited %0d cycles after its LP_ACK", hold_cycles);
        if (hold_cycles == 200) begin
          $error("side 1 did not leave its wait on LP_CANCEL");
          errors++;
        end
        wait_cycles(100);
        manual_ctl[0].wake = 1'b0;
        if (lp_entries[0] != 0 || lp_entries[1] != 0 || lp_words[0][3] != 1
            || lp_words[1][1] != 1 || refusals[0] != 0) begin
          $error("expected one LP_ACK, one LP_CANCEL, no refusal and no entry");
          errors++;
        end
        final_traffic(20);
      end
      // Demand reaches side 1 in the cycle its LP_ACK leaves, so it must follow side 0 into low
      // power and wake at once. The time to its first flit is the worst case of Power, here
      // with this PHY model's short entry and wake.
      "lp_late_demand": begin
        int unsigned flit_cycles;
        manual  = '{1'b1, 1'b1};
        to_send = '{10, 10};
        wait_drained(100_000);
        wait_both_idle();
        manual_ctl[0].request = 1'b1;
        wait_word(1, CTL_LP_ACK, 200, "answer");
        manual_ctl[0].request = 1'b0;
        manual_ctl[1].wake = 1'b1;
        to_send[1] = 1;
        time_first_flit(1, 1000, flit_cycles);
        $display("side 1 first flit %0d cycles after the demand", flit_cycles);
        if (flit_cycles > 630) begin
          $error("first flit later than the specified worst case of 630 cycles");
          errors++;
        end
        if (lp_entries[0] != 1 || lp_entries[1] != 1) begin
          $error("expected one entry on each side");
          errors++;
        end
        manual_ctl[1].wake = 1'b0;
        final_traffic(20);
      end
      // Both sides ask, side 1 a few cycles after side 0, and demand reaches side 0 around the
      // time it gets side 1's LP_REQ. Side 0 refuses that request and withdraws its own, or
      // enters on side 1's LP_ACK, and side 1 must then follow it. Either way no side sleeps
      // alone, which a retrain would show. The PHYs take 60 cycles more to enter, so a refusal can
      // reach side 1 before it sees side 0's entry.
      "lp_cross_demand": begin
        int unsigned retrains_before[NUM_SIDES];
        int unsigned entries_before [NUM_SIDES];
        int unsigned both_entered;
        int unsigned crossed;
        bit          request_seen;
        manual  = '{1'b1, 1'b1};
        to_send = '{10, 10};
        wait_drained(100_000);
        entry_delay  = 60;
        both_entered = 0;
        crossed      = 0;
        for (int delay = 16; delay <= 32; delay++) begin
          for (int lag = 0; lag <= 7; lag++) begin
            for (int side = 0; side < NUM_SIDES; side++) begin
              retrains_before[side] = evt_count[side][4];
              entries_before[side]  = lp_entries[side];
            end
            wait_both_idle();
            side0_request("side 0 request");
            wait_cycles(delay);
            manual_ctl[1].request = 1'b1;
            wait_cycles(1);
            manual_ctl[1].request = 1'b0;
            request_seen = 1'b0;
            for (int n = 0; n < 200 && !request_seen; n++) begin
              ck_ctl_word_t word;
              @(negedge clk);
              word = ck_ctl_word_t'(phy_rx[0].word.data);
              request_seen = phy_rx[0].valid && word.ctl == CTL_LP_REQ;
            end
            if (request_seen) crossed++;
            wait_cycles(lag);
            manual_ctl[0].wake = 1'b1;
            wait_cycles(1500);
            if (lp_entries[0] != entries_before[0] || lp_entries[1] != entries_before[1]) begin
              if (lp_entries[0] == entries_before[0] || lp_entries[1] == entries_before[1]) begin
                $error("delay %0d lag %0d: only one side entered", delay, lag);
                errors++;
              end
              both_entered++;
            end
            for (int side = 0; side < NUM_SIDES; side++) begin
              if (evt_count[side][4] != retrains_before[side]) begin
                $error("delay %0d lag %0d: side %0d retrained", delay, lag, side);
                errors++;
              end
            end
            manual_ctl[0].wake = 1'b0;
            wait_up(5000, "after the round");
          end
        end
        $display("rounds in which both sides entered: %0d of %0d", both_entered, 17 * 8);
        $display("rounds in which side 0 received side 1's LP_REQ: %0d of %0d", crossed, 17 * 8);
        if (crossed == 0) begin
          $error("side 1's LP_REQ never reached side 0, so no demand met it");
          errors++;
        end
        final_traffic(20);
      end
      // Lock at side 0 drops just after its LP_REQ left while side 1 refuses, so side 0 sleeps
      // alone. Side 1 retrains, and its wake probe must stop the TRAIN words before raising
      // lp_req, then wake side 0.
      "lp_probe": begin
        manual = '{1'b1, 1'b1};
        manual_ctl[1].wake = 1'b1;
        to_send = '{10, 10};
        wait_drained(100_000);
        wait_both_idle();
        side0_request("request");
        u_phy.drop_lock(1, 30);
        while (pwr[0].state != PWR_LOW && cycle < 10_000) wait_cycles(1);
        while (probes[1] == 0 && cycle < 10_000) wait_cycles(1);
        $display("[%0d] side 1 probe", cycle);
        wait_up(5000, "after the wake probe");
        manual_ctl[1].wake = 1'b0;
        if (probes[1] == 0 || lp_entries[0] != 1 || lp_entries[1] != 0) begin
          $error("expected side 0 alone in low power and a wake probe from side 1");
          errors++;
        end
        final_traffic(20);
      end
      // Side 0's PHY keeps lp_ack high for 5,000 cycles after lp_req falls, so the link is not up
      // within 4,096 cycles of the fall and must report one wake error.
      "lp_ack_linger": begin
        longint unsigned fell;
        manual  = '{1'b1, 1'b1};
        to_send = '{10, 10};
        wait_drained(100_000);
        settle("linger");
        side0_request("linger");
        wait_both_low("linger");
        lp_ack_held[0] = 1'b1;
        manual_ctl[0].wake = 1'b1;
        while (phy_tx[0].lp_req) @(negedge clk);
        fell = cycle;
        wait_until_cycle(fell + 4200);
        if (wake_errors[0] != 1) begin
          $error("side 0 counted %0d wake errors 4,200 cycles after lp_req fell, expected 1",
                 wake_errors[0]);
          errors++;
        end
        wait_until_cycle(fell + 5000);
        lp_ack_held[0] = 1'b0;
        wait_up(5000, "after the long lp_ack");
        manual_ctl = '0;
        wake_errors = '{0, 0};
        final_traffic(20);
      end
      // Side 0's enable clears for a few cycles while its lp_req waits for a slow PHY. The clear
      // must wake the link once lp_ack rises, and the link must then train.
      "lp_disable_entry": begin
        manual = '{1'b1, 1'b1};
        sideband_checks = 1'b1;
        to_send = '{10, 10};
        wait_drained(100_000);
        entry_delay = 40;
        for (int position = 0; position <= 30; position += position < 6 ? 1 : 6) begin
          for (int length = 1; length <= 4; length++) entry_clear_round(position, length, 1'b0);
        end
        entry_clear_round(0, 0, 1'b1);
        entry_clear_round(20, 0, 1'b1);
        entry_delay = 0;
        settle("end");
        final_traffic(20);
      end
      // Both sides in low power, then one side's enable clears for one cycle up to longer than
      // the partner's silence limit.
      "lp_disable_low": begin
        int unsigned lengths[6] = '{1, 2, 3, 8, 100, 1500};
        manual = '{1'b1, 1'b1};
        sideband_checks = 1'b1;
        to_send = '{10, 10};
        wait_drained(100_000);
        for (int side = 0; side < NUM_SIDES; side++) begin
          foreach (lengths[k]) low_clear_round(side, lengths[k]);
        end
        settle("end");
        final_traffic(20);
      end
      // The reference round finds the cycle of the wake probe, and the sweep clears the enable
      // around it. The last round keeps the enable clear through more than 1,024 cycles of low
      // lock.
      "lp_disable_probe": begin
        longint unsigned fall;
        bit              reached;
        bit              decided;
        manual = '{1'b1, 1'b1};
        sideband_checks = 1'b1;
        to_send = '{10, 10};
        wait_drained(100_000);
        settle("reference probe");
        drop_side0_lock(1400, fall);
        wait_lp_req(0, 1200, "reference probe");
        probe_offset = int'(cycle - fall);
        $display("wake probe %0d cycles after lock fell", probe_offset);
        if (probe_offset < 1024 || probe_offset > 1040) begin
          $error("wake probe %0d cycles after lock fell, expected 1,024 to 1,040", probe_offset);
          errors++;
        end
        decided = 1'b0;
        for (int offset = -6; offset <= 2; offset++) begin
          probe_clear_round(offset, 40, reached);
          if (offset == -1 && reached) decided = 1'b1;
        end
        probe_clear_round(100 - probe_offset, 1600, reached);
        if (!decided) begin
          $error("no round cleared the enable in the cycle before the probe");
          errors++;
        end
        settle("end");
        final_traffic(20);
      end
      // Each side's enable clears at every cycle from its own handshake word until just after
      // its lp_req rises. Every kind of round must have occurred on each side.
      "lp_disable_handshake": begin
        int unsigned answer;
        int unsigned raise;
        manual = '{1'b1, 1'b1};
        sideband_checks = 1'b1;
        to_send = '{10, 10};
        wait_drained(100_000);
        for (int side = 0; side < NUM_SIDES; side++) begin
          handshake_times(side, answer, raise);
          for (int position = 0; position <= raise + 1; position++) begin
            handshake_clear_round(side, position, raise - answer);
          end
          $display("side %0d rounds: waiting %0d, acting %0d, deciding %0d, raised %0d", side,
                   clear_rounds[side][CLEAR_WAITING], clear_rounds[side][CLEAR_ACTING],
                   clear_rounds[side][CLEAR_DECIDING], clear_rounds[side][CLEAR_RAISED]);
          for (int kind = 0; kind < CLEAR_KINDS; kind++) begin
            if (clear_rounds[side][kind] == 0) begin
              $error("side %0d: no round of kind %s", side, clear_kind_e'(kind));
              errors++;
            end
          end
        end
        settle("end");
        final_traffic(20);
      end
      // Side 0 asks for low power and demand reaches a side at every few cycles of the
      // handshake, with the PHYs slow to enter and to wake but inside their limits. No side may
      // probe its partner, and each PHY enters and wakes at most once a round.
      "lp_wake_sweep": begin
        int unsigned step;
        manual = '{1'b1, 1'b1};
        sideband_checks = 1'b1;
        if (!$value$plusargs("entry0=%d", sweep_entry[0])) sweep_entry[0] = 5;
        if (!$value$plusargs("entry1=%d", sweep_entry[1])) sweep_entry[1] = ENTRY_LIMIT;
        if (!$value$plusargs("wake_min=%d", wake_shortest)) wake_shortest = WAKE_LIMIT;
        if (!$value$plusargs("wake_max=%d", wake_longest)) wake_longest = WAKE_LIMIT;
        if (!$value$plusargs("step=%d", step)) step = 4;
        if (!$value$plusargs("quiet_entry=%d", quiet_entry)) quiet_entry = 1'b0;
        if (sweep_entry[0] > ENTRY_LIMIT || sweep_entry[1] > ENTRY_LIMIT || sweep_entry[0] < 2
            || sweep_entry[1] < 2 || wake_longest > WAKE_LIMIT || wake_shortest > wake_longest
            || wake_shortest < 2) begin
          $fatal(1, "PHY entry %0d and %0d or wake %0d to %0d outside the limits", sweep_entry[0],
                 sweep_entry[1], wake_shortest, wake_longest);
        end
        up_worst = 0;
        for (int who = 0; who < 3; who++) begin
          at_own_ack[who] = 0;
          for (int kind = 0; kind < POINTS; kind++) point_rounds[who][kind] = 0;
        end
        // The model's counts of its own entry and wake are one short of the cycles seen here.
        for (int side = 0; side < NUM_SIDES; side++) begin
          u_phy.set_entry_delay(side, sweep_entry[side] - 1);
        end
        u_phy.set_wake_delay(wake_longest - 1);
        to_send = '{10, 10};
        wait_drained(100_000);
        wake_round(0, -1);
        $display("reference: LP_REQ left %0d and in %0d, LP_ACK in %0d", reference[MARK_REQ_LEFT],
                 reference[MARK_REQ_IN], reference[MARK_ACK_IN]);
        $display("reference: lp_req %0d and %0d, lp_ack %0d and %0d", reference[MARK_RISE0],
                 reference[MARK_RISE1], reference[MARK_LOW0], reference[MARK_LOW1]);
        wake_sweep(0, step);
        wake_sweep(1, step);
        wake_sweep(2, 2 * step);
        for (int who = 0; who < 3; who++) check_sweep(who);
        $display("worst demand to up %0d cycles, limit %0d", up_worst, UP_BOUND);
        settle("end");
        final_traffic(20);
      end
      "errors": begin
        u_phy.set_error_rate(0, 200);
        u_phy.set_error_rate(1, 300);
        to_send = '{packets, packets};
        wait_drained(300_000);
        check_all_delivered();
      end
      "heavy_errors": begin
        gap_one_in = 0;
        u_phy.set_error_rate(0, 40);
        u_phy.set_error_rate(1, 25);
        to_send = '{packets, packets};
        wait_drained(300_000);
        check_all_delivered();
      end
      // Each fault waits for the link to be up first, or one that falls in the quiet time after
      // reset would have no effect.
      "disable": begin
        to_send = '{packets, packets};
        wait_up(5000, "bring-up");
        for (int k = 0; k < 4; k++) begin
          int unsigned retrains_before;
          retrains_before = evt_count[1-k%2][4];
          wait_cycles($urandom_range(3000, 500));
          enable[k%2] = 1'b0;
          wait_cycles($urandom_range(300, 1));
          enable[k%2] = 1'b1;
          wait_retrain(1 - k % 2, retrains_before, "its partner was disabled");
        end
        wait_drained(300_000);
        check_all_delivered();
      end
      "lock": begin
        to_send = '{packets, packets};
        wait_up(5000, "bring-up");
        for (int k = 0; k < 4; k++) begin
          int unsigned retrains_before;
          retrains_before = evt_count[1-k%2][4];
          wait_cycles($urandom_range(3000, 500));
          u_phy.drop_lock(k % 2, $urandom_range(50, 5));
          wait_retrain(1 - k % 2, retrains_before, "it lost lock");
        end
        wait_drained(300_000);
        check_all_delivered();
      end
      "partner_reset": begin
        allow_loss = 1'b1;
        if (seed % 2 == 0) begin
          u_phy.set_error_rate(0, 300);
          u_phy.set_error_rate(1, 300);
        end
        to_send = '{packets, packets};
        wait_up(5000, "bring-up");
        for (int k = 0; k < 3; k++) begin
          int unsigned side;
          wait_cycles($urandom_range(3000, 800));
          side = k % 2;
          rst_n[side] = 1'b0;
          enable[side] = 1'b0;
          epoch[side]++;
          wait_cycles($urandom_range(20, 2));
          rst_n[side] = 1'b1;
          wait_cycles(3);
          enable[side] = 1'b1;
        end
        wait_drained(300_000);
        // The first bring-up counts one on each side. A reset in the quiet time of the other
        // side's reset makes both sides fresh, which counts one on each side as well.
        for (int side = 0; side < NUM_SIDES; side++) begin
          if (evt_count[side][2] < 2) begin
            $error("side %0d acted on %0d fresh partners, expected at least 2", side,
                   evt_count[side][2]);
            errors++;
          end
        end
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    for (int side = 0; side < NUM_SIDES; side++) begin
      $display("side %0d: state %0d, poisoned %0d, errors on phy %0d", side, status[side].state,
               poisoned[side], u_phy.error_count[side]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // EVENT COUNTS
  int unsigned evt_count[NUM_SIDES][8];

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int k = 0; k < 8; k++) if (evt[side][k]) evt_count[side][k]++;
    end
  end

  final begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display(
          "side %0d events: crc %0d seq %0d replay %0d retrain %0d lost_word %0d reset %0d lost_packet %0d flit_tx %0d",
          side, evt_count[side][7], evt_count[side][6], evt_count[side][5], evt_count[side][4],
          evt_count[side][3], evt_count[side][2], evt_count[side][1], evt_count[side][0]);
    end
  end


  // WATCHDOG
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = WATCHDOG;
    repeat (limit) @(posedge clk);
    $error("watchdog expired");
    $fatal(1, "TEST FAILED");
  end

endmodule
