// Two link ends joined by the PHY model, with router models, scoreboards and directed tests.
module ck_link_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned ID_LSB = 160;
  localparam int unsigned UP_TIMEOUT = 3000;
  localparam int unsigned DRAIN_TIMEOUT = 20000;
  localparam int unsigned CREDIT_SETTLE = 200;
  localparam int unsigned KEEPALIVE_SETTLE = 700;  // keepalive interval of 256, twice, and the loop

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

  // DESIGN
  ck_link link_a (
      .clk          (clk),
      .rst_n        (rst_n[0]),
      .enable       (enable[0]),
      .status       (status[0]),
      .phy_tx       (phy_tx[0]),
      .phy_rx       (phy_rx[0]),
      .tx_valid     (tx_valid[0]),
      .tx_flit      (tx_flit[0]),
      .tx_ready     (tx_ready[0]),
      .tx_credit    (tx_credit[0]),
      .tx_restart   (tx_restart[0]),
      .tx_load      (tx_load[0]),
      .tx_load_count(tx_load_count[0]),
      .rx_valid     (rx_valid[0]),
      .rx_flit      (rx_flit[0]),
      .rx_free_valid(rx_free_valid[0]),
      .rx_free_vc   (rx_free_vc[0]),
      .rx_occupancy (rx_occupancy[0]),
      .evt          (evt[0])
  );

  ck_link link_b (
      .clk          (clk),
      .rst_n        (rst_n[1]),
      .enable       (enable[1]),
      .status       (status[1]),
      .phy_tx       (phy_tx[1]),
      .phy_rx       (phy_rx[1]),
      .tx_valid     (tx_valid[1]),
      .tx_flit      (tx_flit[1]),
      .tx_ready     (tx_ready[1]),
      .tx_credit    (tx_credit[1]),
      .tx_restart   (tx_restart[1]),
      .tx_load      (tx_load[1]),
      .tx_load_count(tx_load_count[1]),
      .rx_valid     (rx_valid[1]),
      .rx_flit      (rx_flit[1]),
      .rx_free_valid(rx_free_valid[1]),
      .rx_free_vc   (rx_free_vc[1]),
      .rx_occupancy (rx_occupancy[1]),
      .evt          (evt[1])
  );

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

  // ROUTER MODELS
  assign link_up[0] = status[0].state == LINK_UP;
  assign link_up[1] = status[1].state == LINK_UP;

  ck_link_tb_source #(
      .SIDE(0)
  ) source_a (
      .clk          (clk),
      .rst_n        (rst_n[0]),
      .link_up      (link_up[0]),
      .tx_valid     (tx_valid[0]),
      .tx_flit      (tx_flit[0]),
      .tx_ready     (tx_ready[0]),
      .tx_credit    (tx_credit[0]),
      .tx_restart   (tx_restart[0]),
      .tx_load      (tx_load[0]),
      .tx_load_count(tx_load_count[0])
  );

  ck_link_tb_source #(
      .SIDE(1)
  ) source_b (
      .clk          (clk),
      .rst_n        (rst_n[1]),
      .link_up      (link_up[1]),
      .tx_valid     (tx_valid[1]),
      .tx_flit      (tx_flit[1]),
      .tx_ready     (tx_ready[1]),
      .tx_credit    (tx_credit[1]),
      .tx_restart   (tx_restart[1]),
      .tx_load      (tx_load[1]),
      .tx_load_count(tx_load_count[1])
  );

  ck_link_tb_sink #(
      .SIDE(0)
  ) sink_a (
      .clk          (clk),
      .rst_n        (rst_n[0]),
      .rx_valid     (rx_valid[0]),
      .rx_flit      (rx_flit[0]),
      .rx_free_valid(rx_free_valid[0]),
      .rx_free_vc   (rx_free_vc[0]),
      .rx_occupancy (rx_occupancy[0])
  );

  ck_link_tb_sink #(
      .SIDE(1)
  ) sink_b (
      .clk          (clk),
      .rst_n        (rst_n[1]),
      .rx_valid     (rx_valid[1]),
      .rx_flit      (rx_flit[1]),
      .rx_free_valid(rx_free_valid[1]),
      .rx_free_vc   (rx_free_vc[1]),
      .rx_occupancy (rx_occupancy[1])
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
    started = dir == 0 ? source_a.next_id : source_b.next_id;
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

  task automatic send(input int unsigned count_a, input int unsigned count_b);
    source_a.packets_to_send = source_a.next_id + count_a;
    source_b.packets_to_send = source_b.next_id + count_b;
  endtask

  function automatic logic sources_done();
    return source_a.next_id >= source_a.packets_to_send && !source_a.have_packet &&
           source_b.next_id >= source_b.packets_to_send && !source_b.have_packet;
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
          ) && sink_a.idle() && sink_b.idle()) begin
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
      if (source_a.owed[v] != 0)
        fail($sformatf("side 0 VC %0d owes %0d credits at the end", v, source_a.owed[v]));
      if (source_b.owed[v] != 0)
        fail($sformatf("side 1 VC %0d owes %0d credits at the end", v, source_b.owed[v]));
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
      if (side == 0 ? source_a.started && source_a.have_packet && source_a.flit_index > 1
                    : source_b.started && source_b.have_packet && source_b.flit_index > 1) begin
        return;
      end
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
    source_a.force_early = 1'b1;
    source_a.packets_to_send = 3;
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
    source_a.long_gap_packet = 2;
    source_a.long_gap_at_flit = 3;
    source_a.long_gap_cycles = gap;
    source_a.min_len = 8;
    if (full) begin
      source_b.min_len = 8;
      sink_a.min_delay = 2;
      sink_a.max_delay = 12;
      sink_b.min_delay = 2;
      sink_b.max_delay = 12;
    end
    send(6, full ? 300 : 80);
    repeat (gap + 200) @(negedge clk);
    if (full) begin
      $display("side 1 full rate: %0d stall cycles, longest run %0d", source_b.stall_cycles,
               source_b.longest_stall);
      if (source_b.longest_stall > 8) begin
        fail($sformatf(
             "side 1 stalled %0d cycles in a row while side 0 held a packet open",
             source_b.longest_stall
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
    expect_no_events(0, "lost_packet");
    expect_no_events(1, "lost_packet");
  endtask

  task automatic test_partner_reset(input int unsigned side);
    bring_up();
    send(60, 60);
    wait_mid_packet(side, 2000);
    wait_mid_packet(1 - side, 2000);
    if (side == 0) source_a.force_early = 1'b1;
    else source_b.force_early = 1'b1;
    reset_side(side, 12);
    wait_up("partner reset");
    send(60, 60);
    drain();
    expect_events(1 - side, "partner_reset", 1);
    $display("partner reset of side %0d: lost %0d and %0d, filled %0d and %0d", side, lost[0],
             lost[1], filled[0], filled[1]);
  endtask

  task automatic test_random();
    int unsigned locks;
    bring_up();
    for (int side = 0; side < NUM_SIDES; side++) begin
      phy.set_error_rate(side, 3000);
    end
    source_a.gap_permille = 100;
    source_b.gap_permille = 50;
    source_a.idle_permille = 300;
    source_b.idle_permille = 100;
    source_a.poison_permille = 10;
    source_b.poison_permille = 10;
    sink_a.min_delay = 0;
    sink_a.max_delay = 80;
    sink_b.min_delay = 10;
    sink_b.max_delay = 60;
    send(300, 300);
    locks = $urandom_range(2, 1);
    for (int unsigned n = 0; n < locks; n++) begin
      repeat ($urandom_range(3000, 500)) @(negedge clk);
      phy.drop_lock($urandom_range(1, 0), $urandom_range(40, 5));
    end
    drain();
    $display("random: errors injected %0d and %0d", phy.error_count[0], phy.error_count[1]);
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
    wait_up("training words hit");
    send(20, 20);
    drain();
  endtask

  // Side 1 is reset, comes up, its first word after bring-up is corrupted, and it is reset
  // again within a round trip. Side 0 must take the second reset as a new one, so nothing it
  // holds for replay reaches the new side 1 twice.
  task automatic test_reset_twice();
    bring_up();
    send(200, 200);
    wait_mid_packet(0, 2000);
    reset_side(1, 12);
    $display("[%0d] side 1 reset released", cycle);
    for (int unsigned n = 0; n < UP_TIMEOUT && !link_up[1]; n++) @(negedge clk);
    $display("[%0d] side 1 up, corrupting its next word", cycle);
    phy.corrupt_word(1, 0, 9);
    repeat (6) @(negedge clk);
    reset_side(1, 12);
    $display("[%0d] side 1 reset again", cycle);
    wait_up("second reset");
    $display("[%0d] both up", cycle);
    drain();
    expect_events(0, "partner_reset", 2);
  endtask

  // Credit carriers lost on the wire without a loss of lock, after the last packet. Nothing
  // else is sent, so only a repeated carrier can return the credits.
  task automatic test_lost_carrier();
    bring_up();
    send(30, 0);
    for (
        int unsigned n = 0;
        n < 20000 && !(source_a.next_id >= source_a.packets_to_send && !source_a.have_packet);
        n++
    ) begin
      @(negedge clk);
    end
    phy.drop_words(1, 1000000);
    repeat (300) @(negedge clk);
    phy.drop_words(1, 0);
    credit_settle = KEEPALIVE_SETTLE;
    drain();
  endtask

  task automatic test_wake_replay();
    bring_up();
    fail("ck_link has no low-power control yet, so a replay during wake cannot be set up");
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "bringup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("verbose")) begin
      source_a.verbose = 1'b1;
      source_b.verbose = 1'b1;
    end
    errors = 0;
    cycle = 0;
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
    errors += source_a.errors + source_b.errors + sink_a.errors + sink_b.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
