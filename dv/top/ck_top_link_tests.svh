  // LINK ERRORS, LATENCY AND WAKE
  // Wire w is one direction of one cable: 0 from node 0 X+ to node 1 X-, 1 the way back, 2 from
  // node 0 X- to node 1 X+ and 3 the way back. The bench counts on each wire the bad words that
  // reach a listening receiver and the REPLAY markers sent, and the link counters must agree.
  localparam int unsigned NUM_WIRES = 4;
  localparam int unsigned LINK_COUNTERS = 8;
  localparam int unsigned LINK_CNT_CRC_ERROR = 0;
  localparam int unsigned LINK_CNT_SEQ_ERROR = 1;
  localparam int unsigned LINK_CNT_REPLAY = 2;
  localparam int unsigned LINK_CNT_LOST_WORD = 4;
  localparam int unsigned LINK_CNT_PARTNER_RESET = 5;
  localparam int unsigned LINK_CNT_FLIT_TX = 7;
  localparam int unsigned LINK_TRAINING = 1;
  localparam int unsigned IRQ_LOST_PACKET = 1;
  localparam int unsigned IRQ_LOST_WORD = 3;
  localparam int unsigned IRQ_WAKE_ERROR = 12;
  localparam int unsigned SYNC_LOSS_WORDS = 8;  // bad words in a row that drop sync
  localparam int unsigned SETTLE_CYCLES = 1500;  // longer than every replay and NAK timer
  localparam int unsigned ACCESS_SPACING = 500;  // cycles between checked accesses of a node
  localparam int unsigned QUEUE_DEPTH = 8;  // commands per command queue
  // The specification's longest PHY wake delay
  localparam int unsigned LONGEST_WAKE = 1000;

  // SETTINGS
  int unsigned phy_latency;
  int unsigned error_one_in;  // random bit errors on every wire, zero for none
  int unsigned credit_hit_one_in;  // extra hits on headers and link-control words
  int unsigned replay_hit_one_in;  // extra hits on REPLAY markers
  int unsigned phy_wake_delay;
  int unsigned pwr_idle;
  int unsigned bursts;
  int unsigned wake_rounds;
  bit rendezvous;

  // The latency may change only while nothing is in flight, so it is set during reset.
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      u_phy_plus.set_latency(phy_latency);
      u_phy_minus.set_latency(phy_latency);
      u_phy_plus.set_wake_delay(phy_wake_delay);
      u_phy_minus.set_wake_delay(phy_wake_delay);
    end
  end

  // WIRE MAP
  function automatic int wire_sender(input int w);
    return w == 0 || w == 2 ? 0 : 1;
  endfunction

  function automatic int wire_link(input int w);
    return w == 0 || w == 3 ? int'(PORT_XP) : int'(PORT_XM);
  endfunction

  // Wire on which node n sends over link l
  function automatic int wire_of(input int n, input int l);
    return l == int'(PORT_XP) ? (n == 0 ? 0 : 3) : (n == 0 ? 2 : 1);
  endfunction

  function automatic bit wire_flipped(input int w);
    case (w)
      0: return u_phy_plus.out_lane[0].flipped;
      1: return u_phy_plus.out_lane[1].flipped;
      2: return u_phy_minus.out_lane[0].flipped;
      default: return u_phy_minus.out_lane[1].flipped;
    endcase
  endfunction

  // Index 0 is the word now on phy_tx, when called between two rising edges.
  task automatic corrupt_on_wire(input int w, input int unsigned index);
    int unsigned bit_index;
    bit_index = $urandom_range(PHY_W - 1, 0);
    if (w < 2) u_phy_plus.corrupt_word(w % 2, index, bit_index);
    else u_phy_minus.corrupt_word(w % 2, index, bit_index);
  endtask

  function automatic void set_error_rates(input int unsigned one_in);
    for (int dir = 0; dir < 2; dir++) begin
      u_phy_plus.error_one_in[dir]  = one_in;
      u_phy_minus.error_one_in[dir] = one_in;
    end
  endfunction

  function automatic int unsigned hits_pending();
    return u_phy_plus.corruptions[0].size() + u_phy_plus.corruptions[1].size() +
        u_phy_minus.corruptions[0].size() + u_phy_minus.corruptions[1].size();
  endfunction

  function automatic longint unsigned injected_total();
    return u_phy_plus.error_count[0] + u_phy_plus.error_count[1] + u_phy_minus.error_count[0] +
        u_phy_minus.error_count[1];
  endfunction

  // WORD DECODE
  // The monitors' CRC, independent of the design's
  function automatic bit is_control(input ck_phy_word_t word);
    return ck_ref_crc::finish(ck_ref_crc::data(word.data), 8'd0, WK_CTRL) == word.side;
  endfunction

  function automatic int sequence_of(input ck_phy_word_t word);
    logic [31:0] data_crc;
    data_crc = ck_ref_crc::data(word.data);
    for (int s = 0; s < 256; s++) begin
      for (int k = 0; k < 2; k++) begin
        if (ck_ref_crc::finish(data_crc, 8'(s), ck_word_kind_e'(k)) == word.side) return s;
      end
    end
    return -1;
  endfunction

  function automatic bit is_bad(input ck_phy_word_t word);
    return !is_control(word) && sequence_of(word) < 0;
  endfunction

  // WIRE WATCH
  bit wire_watch;
  bit first_access_on;
  bit wake_hit_armed[NUM_WIRES];
  bit train_seen_on[NUM_WIRES];
  longint unsigned bad_delivered[NUM_WIRES];  // to a listening receiver
  longint unsigned bad_ignored[NUM_WIRES];  // to a receiver in low power
  longint unsigned flips_undone[NUM_WIRES];  // two flips of one bit
  longint unsigned replay_markers[NUM_WIRES];
  longint unsigned recoveries[NUM_WIRES];  // first word after TRAIN words
  longint unsigned credit_hits[NUM_WIRES];
  longint unsigned replay_hits[NUM_WIRES];
  longint unsigned wake_hits[NUM_WIRES];
  longint unsigned sync_bursts[NUM_WIRES];
  longint unsigned resumed_by_replay[NUM_WIRES];
  longint unsigned resumed_without_replay[NUM_WIRES];
  bit resume_pending[NUM_WIRES];  // up again, no REPLAY and no sequenced word yet
  logic [7:0] last_ack[NUM_WIRES];  // ACK counter of the last header or control word
  longint unsigned last_access[NUM_NODES];
  int unsigned access_checks;
  int unsigned command_checks;
  int unsigned accesses_running;
  event access_node0;
  event access_node1;
  int access_link[NUM_NODES];
  bit access_recovery[NUM_NODES];

  // A receiver ignores its input from the cycle lp_req rises until it trains after the wake.
  task automatic watch_receiver(input int w);
    int n;
    int l;
    n = 1 - wire_sender(w);
    l = 1 - wire_link(w);
    if (phy_rx[n][l].valid !== 1'b1 || !wire_flipped(w)) return;
    if (!is_bad(phy_rx[n][l].word)) flips_undone[w]++;
    else if (phy_tx[n][l].lp_req === 1'b1 || phy_rx[n][l].lp_ack === 1'b1) bad_ignored[w]++;
    else bad_delivered[w]++;
  endtask

  function automatic void request_access(input int n, input int l, input bit recovery);
    if (!first_access_on || apb_busy(n) || cycle - last_access[n] <= ACCESS_SPACING) return;
    last_access[n] = cycle;
    access_link[n] = l;
    access_recovery[n] = recovery;
    if (n == 0) ->access_node0;
    else ->access_node1;
  endfunction

  // Headers and link-control words carry the ACK and credit counters. The first word after
  // TRAIN words shows the link up again, after a loss of sync or a wake.
  task automatic watch_sender(input int w);
    int n;
    int l;
    ck_phy_word_t word;
    ck_ctl_word_t control;
    bit control_word;
    bit marker;
    bit recovered;
    n = wire_sender(w);
    l = wire_link(w);
    if (phy_tx[n][l].valid !== 1'b1) return;
    word = phy_tx[n][l].word;
    control = ck_ctl_word_t'(word.data);
    control_word = is_control(word);
    if (control_word || !monitors[n][l].in_packet) last_ack[w] = control.link.ack;
    if (control_word && control.ctl == CTL_TRAIN) begin
      train_seen_on[w] = 1;
      return;
    end
    marker = control_word && control.ctl == CTL_REPLAY;
    if (marker) replay_markers[w]++;

    recovered = train_seen_on[w];
    if (recovered) begin
      train_seen_on[w] = 0;
      recoveries[w]++;
      resume_pending[w] = 1;
      $display("[%0d] wire %0d up again, first word %s", cycle, w,
               control_word ? control.ctl.name() : "sequenced");
      request_access(n, l, 1);
    end else if (marker) begin
      request_access(n, l, 0);
    end

    // After training the link resumes with a replay, and every replay starts with REPLAY
    if (resume_pending[w] && marker) begin
      resume_pending[w] = 0;
      resumed_by_replay[w]++;
    end else if (resume_pending[w] && !control_word) begin
      resume_pending[w] = 0;
      resumed_without_replay[w]++;
      $display("[%0d] wire %0d resumed without a REPLAY: sequence %0d", cycle, w,
               sequence_of(word));
      $display("[%0d] wire %0d last ACK from the partner %0d, next new sequence %0d", cycle, w,
               last_ack[w^1], monitors[n][l].next_seq);
    end

    if (recovered && wake_hit_armed[w]) begin
      // This word or one of the next four
      corrupt_on_wire(w, $urandom_range(1, 0) == 0 ? 0 : $urandom_range(4, 1));
      wake_hit_armed[w] = 0;
      wake_hits[w]++;
      return;
    end

    if (marker) begin
      if (replay_hit_one_in != 0 && $urandom_range(replay_hit_one_in - 1, 0) == 0) begin
        corrupt_on_wire(w, 0);
        replay_hits[w]++;
      end
    end else if (control_word || !monitors[n][l].in_packet) begin
      if (credit_hit_one_in != 0 && $urandom_range(credit_hit_one_in - 1, 0) == 0) begin
        corrupt_on_wire(w, 0);
        credit_hits[w]++;
      end
    end
  endtask

  always @(negedge clk) begin
    if (wire_watch) begin
      for (int w = 0; w < NUM_WIRES; w++) begin
        watch_receiver(w);
        watch_sender(w);
      end
    end
  end

  // ACCESS AFTER A REPLAY OR RECOVERY
  // The accesses run in processes of the test, so that the host models keep one driver.
  task automatic serve_accesses(input int n);
    forever begin
      if (n == 0) @(access_node0);
      else @(access_node1);
      access_after_replay(n, access_link[n], access_recovery[n]);
    end
  endtask

  function automatic bit apb_busy(input int n);
    return n == 0 ? u_node0.u_apb.busy : u_node1.u_apb.busy;
  endfunction

  function automatic bit host_ports_free(input int n);
    if (n == 0) return u_node0.u_cmd.valid_percent >= 100 && u_node0.u_cmd.ready_percent >= 100;
    return u_node1.u_cmd.valid_percent >= 100 && u_node1.u_cmd.ready_percent >= 100;
  endfunction

  // Started between two edges while link l of node n shows a REPLAY marker or its first word
  // after training on phy_tx, so the access phase and the command's valid fall in the next
  // cycle. The APB slave must answer the read after its one wait state, and the command must be
  // taken at once where the command port is empty, queue 0 has room and the host ports are never
  // held.
  task automatic access_after_replay(input int n, input int l, input bit recovery);
    logic [31:0]     status;
    logic [1:0]      state;
    longint unsigned start;
    time             start_time;
    ck_ref_msg       m;
    bit              timed;
    accesses_running++;
    start = cycle;
    start_time = $time;
    timed = commands_waiting(n) == 0 && host_ports_free(n) && outstanding(n, 0) < QUEUE_DEPTH;
    m = send(n, 0, $urandom_range(600, 1));
    apb_read(n, REG_LINK_STATUS, status);
    access_checks++;
    if ($time - start_time > 25) begin
      fail($sformatf("node %0d LINK_STATUS read after a replay took %0t", n,
                     $time - start_time));
    end
    // The setup phase falls in the cycle of the first word after training, so the link reads up.
    state = status[3*l+:2];
    if (state != 2'(LINK_UP)) begin
      fail($sformatf("node %0d link %0d shows state %0d in the cycle after its %s", n, l, state,
                     recovery ? "recovery" : "replay"));
    end
    if (timed) begin
      while (!m.accepted && cycle - start < 200) @(posedge clk);
      command_checks++;
      if (!m.accepted) fail($sformatf("node %0d command after a replay never taken", n));
      else if (m.accept_cycle - start > 1)
        fail($sformatf("node %0d command after a replay taken %0d cycles later", n,
                       m.accept_cycle - start));
    end
    accesses_running--;
  endtask

  // COUNTERS
  logic [31:0] link_base[NUM_NODES][2][LINK_COUNTERS];
  logic [31:0] link_now[NUM_NODES][2][LINK_COUNTERS];
  longint unsigned words_base[NUM_NODES][2];

  task automatic read_link_counters(output logic [31:0] values[NUM_NODES][2][LINK_COUNTERS]);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        for (int c = 0; c < LINK_COUNTERS; c++) begin
          apb_read(n, REG_LINK_CNT + 16'(32 * l + 4 * c), values[n][l][c]);
        end
      end
    end
  endtask

  function automatic longint unsigned link_delta(input int n, input int l, input int c);
    return longint'(link_now[n][l][c] - link_base[n][l][c]);
  endfunction

  task automatic start_link_test();
    if (rendezvous) enable_rendezvous();
    // A retrain or a wake keeps the sequence numbers, so only a partner reset would start a
    // monitor's stream again.
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        monitors[n][l].train_restarts = 0;
        words_base[n][l] = monitors[n][l].sequenced_words;
      end
    end
    read_link_counters(link_base);
    fork
      serve_accesses(0);
      serve_accesses(1);
    join_none
    wire_watch = 1;
    first_access_on = 1;
    set_error_rates(error_one_in);
    $display("[%0d] PHY latency %0d, wake delay %0d, one error in %0d words", cycle, phy_latency,
             phy_wake_delay, error_one_in);
  endtask

  // Stops the errors, lets every replay and timer run out and checks the counters. In low power
  // a REPLAY that is still unsent when the link enters is dropped, so each entry may hide one.
  task automatic end_link_test(input bit low_power);
    logic [31:0] irq_status;
    logic [31:0] entries[NUM_NODES][2];
    logic [31:0] wake_errors[NUM_NODES][2];
    longint unsigned retrains[NUM_NODES];
    set_error_rates(0);
    credit_hit_one_in = 0;
    replay_hit_one_in = 0;
    wake_hit_armed = '{default: 0};
    first_access_on = 0;
    while (accesses_running != 0) @(posedge clk);
    wait_finished(60000);
    repeat (SETTLE_CYCLES) @(posedge clk);
    read_link_counters(link_now);

    for (int w = 0; w < NUM_WIRES; w++) begin
      $display("wire %0d: %0d bad words to a listening receiver, %0d ignored, %0d undone", w,
               bad_delivered[w], bad_ignored[w], flips_undone[w]);
      $display("wire %0d: %0d REPLAY markers, %0d recoveries, %0d bursts", w, replay_markers[w],
               recoveries[w], sync_bursts[w]);
      $display("wire %0d: hits %0d credit, %0d replay, %0d wake", w, credit_hits[w],
               replay_hits[w], wake_hits[w]);
      $display("wire %0d: %0d returns from training resumed by replay, %0d without", w,
               resumed_by_replay[w], resumed_without_replay[w]);
    end
    $display("PHY models injected %0d errors, %0d accesses and %0d commands checked after a replay",
             injected_total(), access_checks, command_checks);

    for (int n = 0; n < NUM_NODES; n++) begin
      retrains[n] = 0;
      for (int l = 0; l < 2; l++) begin
        int sent;
        int received;
        string where;
        sent = wire_of(n, l);
        received = wire_of(1 - n, 1 - l);
        where = $sformatf("node %0d link %0d", n, l);
        apb_read(n, REG_PWR_CNT + 16'(16 * l + 4 * PWR_CNT_ENTRY), entries[n][l]);
        apb_read(n, REG_PWR_CNT + 16'(16 * l + 4 * PWR_CNT_WAKE_ERROR), wake_errors[n][l]);
        $display("%s: crc_error %0d, seq_error %0d, replay %0d, retrain %0d", where,
                 link_delta(n, l, LINK_CNT_CRC_ERROR), link_delta(n, l, LINK_CNT_SEQ_ERROR),
                 link_delta(n, l, LINK_CNT_REPLAY), link_delta(n, l, LINK_CNT_RETRAIN));
        $display("%s: lost_word %0d, partner_reset %0d, lost_packet %0d, flit_tx %0d", where,
                 link_delta(n, l, LINK_CNT_LOST_WORD), link_delta(n, l, LINK_CNT_PARTNER_RESET),
                 link_delta(n, l, LINK_CNT_LOST_PACKET), link_delta(n, l, LINK_CNT_FLIT_TX));
        $display("%s: lp_entry %0d", where, entries[n][l]);
        retrains[n] += link_now[n][l][LINK_CNT_RETRAIN];

        if (link_delta(n, l, LINK_CNT_CRC_ERROR) != bad_delivered[received])
          fail($sformatf("%s counted %0d CRC errors, the PHY delivered %0d bad words", where,
                         link_delta(n, l, LINK_CNT_CRC_ERROR), bad_delivered[received]));
        if (link_delta(n, l, LINK_CNT_FLIT_TX) != monitors[n][l].sequenced_words - words_base[n][l])
          fail($sformatf("%s counted %0d flits sent, %0d sequenced words left on phy_tx", where,
                         link_delta(n, l, LINK_CNT_FLIT_TX),
                         monitors[n][l].sequenced_words - words_base[n][l]));
        if (link_delta(n, l, LINK_CNT_REPLAY) < replay_markers[sent] ||
            link_delta(n, l, LINK_CNT_REPLAY) >
            replay_markers[sent] + (low_power ? longint'(entries[n][l]) : 0))
          fail($sformatf("%s counted %0d replays, %0d REPLAY markers left on phy_tx", where,
                         link_delta(n, l, LINK_CNT_REPLAY), replay_markers[sent]));
        if (link_delta(n, l, LINK_CNT_REPLAY) < link_delta(n, l, LINK_CNT_RETRAIN))
          fail($sformatf("%s retrained %0d times and replayed %0d times", where,
                         link_delta(n, l, LINK_CNT_RETRAIN), link_delta(n, l, LINK_CNT_REPLAY)));
        if (bad_delivered[sent] != 0 && link_delta(n, l, LINK_CNT_REPLAY) == 0)
          fail($sformatf("%s never replayed, its partner received %0d bad words", where,
                         bad_delivered[sent]));
        if (link_delta(n, l, LINK_CNT_LOST_WORD) != 0 ||
            link_delta(n, l, LINK_CNT_LOST_PACKET) != 0 ||
            link_delta(n, l, LINK_CNT_PARTNER_RESET) != 0)
          fail($sformatf("%s lost words or packets or saw a partner reset", where));
        if (wake_errors[n][l] != 0) fail($sformatf("%s counted %0d wake errors", where,
                                                   wake_errors[n][l]));
      end

      apb_read(n, REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_LOST_PACKET] || irq_status[IRQ_LOST_WORD] ||
          irq_status[IRQ_WAKE_ERROR])
        fail($sformatf("node %0d IRQ_STATUS %h shows a loss or a wake error", n, irq_status));
      if (irq_status[IRQ_RETRAIN] != (retrains[n] != 0))
        fail($sformatf("node %0d IRQ_STATUS %h with %0d retrains", n, irq_status, retrains[n]));
      check_zero_counters(n);
    end

    // Every check must have had something to check
    if (error_one_in != 0 && bad_delivered.sum() == 0) fail("no bad word reached a receiver");
    if (injected_total() != 0 && access_checks == 0) fail("no register access followed a replay");
    if (resumed_without_replay.sum() != 0)
      fail($sformatf("%0d of %0d returns from training resumed without a REPLAY marker",
                     resumed_without_replay.sum(), recoveries.sum()));
  endtask

  // BIT ERRORS
  // Random errors on every wire, and further hits on words that carry credits and on REPLAY
  // markers, under traffic both ways. Without errors nothing may be replayed.
  task automatic test_link_errors();
    start_link_test();
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);
    if (credit_hit_one_in != 0 && credit_hits.sum() == 0) fail("no word with credits was hit");
    if (replay_hit_one_in != 0 && replay_hits.sum() == 0) fail("no REPLAY marker was hit");
    end_link_test(0);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        if (link_delta(n, l, LINK_CNT_RETRAIN) != 0)
          fail($sformatf("node %0d link %0d retrained under single bit errors", n, l));
        if (error_one_in == 0 && credit_hit_one_in == 0 && link_delta(n, l, LINK_CNT_REPLAY) != 0)
          fail($sformatf("node %0d link %0d replayed without errors", n, l));
      end
    end
    if (injected_total() != 0 && !backpressure && command_checks == 0)
      fail("no command was checked after a replay");
  endtask

  // LOSS OF SYNC
  // Bursts of bad words on the X+ cable, which carries the ordered traffic both ways, each long
  // enough to drop the receiver's sync. Both ends retrain once per burst and resume by replay.
  task automatic sync_loss_burst(input int w);
    int unsigned     length;
    longint unsigned recovered_before[NUM_WIRES];
    longint unsigned start;

    // New commands wait, so that the command port is empty when the links recover
    sending_to[0][1] = 0;
    sending_to[1][0] = 0;
    while (commands_waiting(0) != 0 || commands_waiting(1) != 0) @(posedge clk);
    @(negedge clk);
    recovered_before = recoveries;
    length = SYNC_LOSS_WORDS + $urandom_range(8, 0);
    for (int k = 0; k < int'(length); k++) corrupt_on_wire(w, k);
    sync_bursts[w]++;
    $display("[%0d] burst of %0d bad words on wire %0d", cycle, length, w);

    start = cycle;
    while ((recoveries[w] == recovered_before[w] || recoveries[w^1] == recovered_before[w^1]) &&
           cycle - start < 5000)
      @(posedge clk);
    if (recoveries[w] == recovered_before[w] || recoveries[w^1] == recovered_before[w^1])
      fail($sformatf("wire %0d and its partner not back %0d cycles after a burst", w,
                     cycle - start));
    else $display("[%0d] both ends back %0d cycles after the burst", cycle, cycle - start);
    repeat (50) @(posedge clk);
    sending_to[0][1] = 1;
    sending_to[1][0] = 1;
  endtask

  task automatic test_link_sync_loss();
    start_link_test();
    fork
      traffic(0, 100000, 0);
      traffic(1, 100000, 0);
      begin
        for (int b = 0; b < int'(bursts); b++) begin
          repeat ($urandom_range(2000, 1000)) @(posedge clk);
          sync_loss_burst($urandom_range(1, 0));
        end
        repeat (1000) @(posedge clk);
        pushing[0] = 0;
        pushing[1] = 0;
      end
    join
    wait_finished(150000);
    end_link_test(0);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        longint unsigned expected;
        expected = wire_of(n, l) < 2 ? sync_bursts[0] + sync_bursts[1] : 0;
        if (link_delta(n, l, LINK_CNT_RETRAIN) != expected)
          fail($sformatf("node %0d link %0d retrained %0d times, expected %0d", n, l,
                         link_delta(n, l, LINK_CNT_RETRAIN), expected));
      end
    end
    if (!backpressure && command_checks == 0) fail("no command was checked after a recovery");
  endtask

  // WAKE
  // Traffic stops until every port of both nodes is in low power. One message then wakes the
  // path, more commands arrive on both nodes while the PHYs wake, and the marker or a word of
  // the replay that follows the wake is hit.
  task automatic wake_round(input int n);
    int              l;
    longint unsigned start;
    longint unsigned hits_before;
    longint unsigned recoveries_before;
    l = n == 0 ? int'(PORT_XP) : int'(PORT_XM);
    hits_before = wake_hits.sum();
    recoveries_before = recoveries.sum();
    wake_hit_armed = '{default: 1};
    void'(send(n, 0, 256));
    start = cycle;
    while (phy_tx[n][l].lp_req === 1'b1 && cycle - start < 2000) @(posedge clk);
    if (phy_tx[n][l].lp_req === 1'b1) begin
      fail($sformatf("node %0d link %0d did not wake on demand", n, l));
      return;
    end
    start = cycle;
    repeat ($urandom_range(phy_wake_delay - 1, 0)) @(posedge clk);
    $display("[%0d] commands while the PHYs wake, %0d cycles after lp_req fell", cycle,
             cycle - start);
    for (int k = 0; k < 4; k++) begin
      for (int m = 0; m < NUM_NODES; m++) begin
        void'(send(m, $urandom_range(num_conns - 1, 0), random_length()));
      end
    end
    wait_finished(60000);

    if (recoveries.sum() == recoveries_before)
      fail($sformatf("wake of node %0d: no link recovered", n));
    if (wake_hits.sum() == hits_before)
      fail($sformatf("wake of node %0d: no word after the wake was chosen for a hit", n));
  endtask

  task automatic test_link_wake();
    if (phy_wake_delay > LONGEST_WAKE)
      fail($sformatf("wake delay %0d above the longest plain wake, %0d", phy_wake_delay,
                     LONGEST_WAKE));
    start_link_test();
    write_pwr_idle(pwr_idle);
    for (int round = 0; round < int'(wake_rounds); round++) begin
      bit reached;
      fork
        traffic(0, num_messages, 0);
        traffic(1, num_messages, 0);
      join
      wait_finished(150000);
      wait_all_low(40000, reached);
      if (!reached) break;
      check_sleeping_links();
      repeat ($urandom_range(400, 100)) @(posedge clk);
      wake_round(round % 2);
    end
    end_link_test(1);
    // Every rise of lp_req is an entry, so no wake was taken for a partner left asleep and probed
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        logic [31:0] entries;
        apb_read(n, REG_PWR_CNT + 16'(16 * l + 4 * PWR_CNT_ENTRY), entries);
        if (lp_rises[n][l] != entries)
          fail($sformatf("node %0d link %0d raised lp_req %0d times for %0d entries", n, l,
                         lp_rises[n][l], entries));
      end
    end
    if (wake_hits.sum() == 0) fail("no word after a wake was hit");
    if (recoveries.sum() == 0) fail("no link recovered from a wake");
    // A hit chosen a few words ahead waits for them, and the settling time sends keepalives.
    if (hits_pending() != 0) fail($sformatf("%0d chosen hits never reached the wire", hits_pending()));
    if (!backpressure && command_checks == 0) fail("no command was checked after a wake");
  endtask

  // LINK AND POWER FAULTS
  localparam int unsigned IRQ_PARTNER_RESET = 0;
  localparam int unsigned LINK_STATUS_FRESH = 2;  // bit of each link's field
  localparam int unsigned WAKE_ENTRY_LIMIT = 256;  // lp_req high without lp_ack
  localparam int unsigned WAKE_UP_LIMIT = 4096;  // lp_req low without the link up
  localparam int unsigned WAKE_ERROR_SLACK = 4;  // cycles from a limit to lp_req or the event

  int unsigned slow_wake_cycles;
  int unsigned offset_step;
  int unsigned credit_rounds;
  int unsigned quiet_cycles;
  int unsigned entry_delay;

  initial begin
    if (!$value$plusargs("slow_wake=%d", slow_wake_cycles)) slow_wake_cycles = 5000;
    if (!$value$plusargs("offset_step=%d", offset_step)) offset_step = 6;
    if (!$value$plusargs("credit_rounds=%d", credit_rounds)) credit_rounds = 9;
    if (!$value$plusargs("quiet_cycles=%d", quiet_cycles)) quiet_cycles = 6000;
    if (!$value$plusargs("entry_delay=%d", entry_delay)) entry_delay = 120;
  end

  // Cycles in which lp_req of each link last rose and fell
  longint unsigned lp_rise_cycle[NUM_NODES][2];
  longint unsigned lp_fall_cycle[NUM_NODES][2];
  logic [NUM_NODES-1:0][1:0] lp_req_seen;

  always @(posedge clk) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        logic now;
        now = node_rst_n[n] && phy_tx[n][l].lp_req === 1'b1;
        if (now && !lp_req_seen[n][l]) lp_rise_cycle[n][l] = cycle;
        if (!now && lp_req_seen[n][l]) lp_fall_cycle[n][l] = cycle;
        lp_req_seen[n][l] <= now;
      end
    end
  end

  task automatic read_pwr_counter(input int n, input int p, input int c, output logic [31:0] value);
    apb_read(n, REG_PWR_CNT + 16'(16 * p + 4 * c), value);
  endtask

  task automatic read_irq_status(input int n, output logic [31:0] value);
    apb_read(n, REG_IRQ_STATUS, value);
  endtask

  // Clears every interrupt status bit and enables the given ones on both nodes.
  task automatic irq_start(input logic [31:0] enable);
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, REG_IRQ_STATUS, IRQ_ALL);
      apb_write(n, IRQ_ENABLE_OFFSET, enable);
    end
  endtask

  // The given bits of node n's IRQ_STATUS must read as expected, and irq must follow them.
  task automatic check_irq_bits(input int n, input logic [31:0] mask, input logic [31:0] expected,
                                input string when);
    logic [31:0] status;
    logic [31:0] enable;
    repeat (IRQ_SETTLE) @(posedge clk);
    read_irq_status(n, status);
    apb_read(n, IRQ_ENABLE_OFFSET, enable);
    if ((status & mask) != (expected & mask))
      fail($sformatf("node %0d %s: IRQ_STATUS %h, expected %h in bits %h", n, when, status,
                     expected, mask));
    if (irq[n] !== |(status & enable))
      fail($sformatf("node %0d %s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", n, when, irq[n],
                     status, enable));
  endtask

  // Wake errors counted on the links of both nodes, against those expected. Entry -1 takes zero
  // or one, where the specification leaves the count open.
  task automatic check_wake_errors(input int expected[NUM_NODES][2]);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        logic [31:0] value;
        read_pwr_counter(n, l, PWR_CNT_WAKE_ERROR, value);
        $display("node %0d link %0d: wake_error %0d", n, l, value);
        if (expected[n][l] >= 0 ? value != 32'(expected[n][l]) : value > 1)
          fail($sformatf("node %0d link %0d counted %0d wake errors, expected %0d", n, l, value,
                         expected[n][l]));
      end
      for (int p = PORT_H0; p <= PORT_H1; p++) begin
        logic [31:0] value;
        read_pwr_counter(n, p, PWR_CNT_WAKE_ERROR, value);
        if (value != 0) fail($sformatf("node %0d host port %0d counted a wake error", n, p));
      end
    end
  endtask

  // No word lost and no partner reset on any link since the counters were read into link_base.
  task automatic check_nothing_lost();
    read_link_counters(link_now);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        if (link_delta(n, l, LINK_CNT_LOST_WORD) != 0 ||
            link_delta(n, l, LINK_CNT_LOST_PACKET) != 0 ||
            link_delta(n, l, LINK_CNT_PARTNER_RESET) != 0)
          fail($sformatf("node %0d link %0d lost words or packets or saw a partner reset", n, l));
      end
    end
  endtask

  task automatic wait_lp_req(input int n, input int l, input bit level,
                             input longint unsigned limit, output bit seen);
    longint unsigned start;
    start = cycle;
    while ((phy_tx[n][l].lp_req === 1'b1) != level && cycle - start < limit) @(posedge clk);
    seen = (phy_tx[n][l].lp_req === 1'b1) == level;
  endtask

  // WAKE ERROR: NO LOW POWER
  // The PHY of node 0 X+ ignores its first request for low power. The link must drop lp_req 256
  // cycles after raising it, count one wake error, set its interrupt bit and train again, and the
  // next entry, which the PHY serves, must reach low power everywhere.
  task automatic test_wake_error_entry();
    bit reached;
    bit seen;
    int expected[NUM_NODES][2];
    irq_start(32'(1) << IRQ_WAKE_ERROR);
    read_link_counters(link_base);
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);

    u_phy_plus.refuse_low_power(0, 1);
    write_pwr_idle(pwr_idle);
    wait_lp_req(0, PORT_XP, 1, 40000, seen);
    repeat (2) @(posedge clk);
    if (!seen || u_phy_plus.refused_count[0] != 1) begin
      fail("node 0 link 0 never asked its PHY for low power");
      return;
    end
    $display("[%0d] node 0 link 0 raised lp_req, its PHY stays on", cycle);
    wait_lp_req(0, PORT_XP, 0, WAKE_ENTRY_LIMIT + 100, seen);
    if (!seen) begin
      fail("node 0 link 0 holds lp_req without lp_ack");
      return;
    end
    @(posedge clk);  // the edge watcher may run after this process
    $display("node 0 link 0 dropped lp_req %0d cycles after raising it (limit %0d)",
             lp_fall_cycle[0][0] - lp_rise_cycle[0][0], WAKE_ENTRY_LIMIT);
    if (lp_fall_cycle[0][0] - lp_rise_cycle[0][0] < WAKE_ENTRY_LIMIT ||
        lp_fall_cycle[0][0] - lp_rise_cycle[0][0] > WAKE_ENTRY_LIMIT + WAKE_ERROR_SLACK)
      fail($sformatf("node 0 link 0 dropped lp_req %0d cycles after raising it",
                     lp_fall_cycle[0][0] - lp_rise_cycle[0][0]));
    check_irq_bits(0, 32'(1) << IRQ_WAKE_ERROR, 32'(1) << IRQ_WAKE_ERROR, "wake error");
    check_irq_bits(1, 32'(1) << IRQ_WAKE_ERROR, 0, "partner of a wake error");

    // Recovery: the link trains, and the next entry reaches low power
    wait_all_low(40000, reached);
    if (reached) check_sleeping_links();
    expected = '{'{1, 0}, '{0, 0}};
    check_wake_errors(expected);
    check_nothing_lost();
    apb_write(0, REG_IRQ_STATUS, 32'(1) << IRQ_WAKE_ERROR);
    check_irq_bits(0, IRQ_ALL, 0, "wake error cleared");

    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, 256));
    wait_finished(20000);
    check_wake_errors(expected);
  endtask

  // WAKE ERROR: SLOW WAKE
  // Every port sleeps, then the PHY of node 0 X+ takes slow_wake cycles for one wake. The link
  // must count one wake error 4,096 cycles after lp_req fell, keep training and carry the message
  // that woke it once the PHY is back.
  task automatic test_wake_error_slow();
    bit reached;
    bit seen;
    longint unsigned fell;
    logic [31:0] status;
    int expected[NUM_NODES][2];
    ck_ref_msg m;
    irq_start(32'(1) << IRQ_WAKE_ERROR);
    read_link_counters(link_base);
    write_pwr_idle(pwr_idle);
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);
    wait_all_low(40000, reached);
    if (!reached) return;
    check_sleeping_links();

    u_phy_plus.stall_wake(0, slow_wake_cycles);
    m = send(0, 0, 256);
    wait_lp_req(0, PORT_XP, 0, 2000, seen);
    if (!seen) begin
      fail("node 0 link 0 did not wake on demand");
      return;
    end
    @(posedge clk);
    fell = lp_fall_cycle[0][0];
    $display("[%0d] node 0 link 0 wakes, its PHY takes %0d cycles", cycle, slow_wake_cycles);
    while (cycle < fell + WAKE_UP_LIMIT - 100) @(posedge clk);
    read_irq_status(0, status);
    if (status[IRQ_WAKE_ERROR]) fail("wake error reported before the wake limit");
    while (cycle < fell + WAKE_UP_LIMIT + WAKE_ERROR_SLACK + 2) @(posedge clk);
    check_irq_bits(0, 32'(1) << IRQ_WAKE_ERROR, 32'(1) << IRQ_WAKE_ERROR, "slow wake");
    if (u_phy_plus.slow_wakes[0] != 1) fail("the PHY of node 0 link 0 never took the slow wake");

    wait_finished(slow_wake_cycles + 20000);
    if (m.first_header_cycle != 0)
      $display("command to first flit through the slow wake %0d cycles",
               m.first_header_cycle - m.accept_cycle);
    // Node 1 link 1 was woken by the partner and sees wake_det until the slow PHY is back, so it
    // does not probe and is not up within 4,096 cycles of its own wake either.
    expected = '{'{1, 0}, '{0, 1}};
    check_wake_errors(expected);
    check_nothing_lost();
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_read(n, REG_LINK_STATUS, status);
      if (status[1:0] != 2'(LINK_UP) && status[1:0] != 2'(LINK_LOW_POWER))
        fail($sformatf("node %0d link 0 in state %0d after the slow wake", n, status[1:0]));
    end
    wait_all_low(40000, reached);
  endtask

  // LINK DISABLE IN LOW POWER AND DURING ENTRY
  // The sideband of every link is kept per cycle, sampled between two edges, together with the
  // cycle of the last LP_ACK word on phy_rx and the access phase of the last LINK_ENABLE write.
  localparam int unsigned SIDEBAND_DEPTH = 1024;  // cycles of sideband history
  localparam int unsigned DISABLE_ROUNDS = 4;
  localparam int unsigned DISABLE_HELD = 1000;  // cycles a link stays disabled after low power
  localparam int unsigned DISABLE_FIRST_OFFSET = 4;  // cycles from the LP_ACK on phy_rx
  localparam int unsigned DISABLE_LAST_OFFSET = 40;
  localparam int unsigned ACK_TO_FALL = 2;  // lp_ack rising to lp_req falling, waking in entry

  bit disable_watch;
  bit [1:0] sideband[NUM_NODES][2][SIDEBAND_DEPTH];  // {lp_ack, lp_req}
  longint unsigned lp_ack_word_cycle[NUM_NODES][2];
  longint unsigned enable_write_cycle[NUM_NODES];

  function automatic bit enable_written(input int n);
    ck_apb_req_t request;
    ck_apb_rsp_t response;
    request  = n == 0 ? u_node0.apb_req : u_node1.apb_req;
    response = n == 0 ? u_node0.apb_rsp : u_node1.apb_rsp;
    return request.psel === 1'b1 && request.penable === 1'b1 && request.pwrite === 1'b1 &&
        request.paddr == REG_LINK_ENABLE && response.pready === 1'b1;
  endfunction

  always @(negedge clk) begin
    if (disable_watch) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int l = 0; l < 2; l++) begin
          ck_phy_rx_t rx;
          ck_ctl_word_t control;
          rx = phy_rx[n][l];
          control = ck_ctl_word_t'(rx.word.data);
          sideband[n][l][cycle%SIDEBAND_DEPTH] = {rx.lp_ack === 1'b1, phy_tx[n][l].lp_req === 1'b1};
          if (rx.valid === 1'b1 && control.ctl == CTL_LP_ACK && is_control(rx.word))
            lp_ack_word_cycle[n][l] = cycle;
        end
        if (enable_written(n)) enable_write_cycle[n] = cycle;
      end
    end
  end

  function automatic bit [1:0] sideband_at(input int n, input int l, input longint unsigned when);
    if (when >= cycle || cycle - when >= SIDEBAND_DEPTH)
      $fatal(1, "sideband of cycle %0d asked for in cycle %0d", when, cycle);
    return sideband[n][l][when%SIDEBAND_DEPTH];
  endfunction

  function automatic logic [31:0] enable_without(input int l);
    return 32'h3 & ~(32'(1) << l);
  endfunction

  // After LINK_ENABLE is set again, messages both ways must cross link l of node n.
  task automatic traffic_after_enable(input int n, input int l);
    longint unsigned words;
    words = monitors[n][l].sequenced_words;
    for (int k = 0; k < 4; k++) begin
      for (int m = 0; m < NUM_NODES; m++) void'(send(m, 0, random_length()));
    end
    wait_finished(30000);
    if (monitors[n][l].sequenced_words == words)
      fail($sformatf("node %0d link %0d sent no flit after it was enabled again", n, l));
  endtask

  // Both ends of the X+ cable sleep, then one end's LINK_ENABLE bit is cleared. The bit is clear
  // from cycle c, the cycle after the write's access phase, and lp_req must be low from c + 1.
  // The link goes down, and once the bit is set again it trains and carries the next messages.
  task automatic test_link_disable_low();
    int expected[NUM_NODES][2];
    read_link_counters(link_base);
    disable_watch = 1;
    write_pwr_idle(pwr_idle);
    for (int round = 0; round < int'(DISABLE_ROUNDS); round++) begin
      int n;
      int l;
      bit reached;
      longint unsigned clear;
      longint unsigned fall;
      logic [31:0] status;
      n = round % 2;
      l = n == 0 ? int'(PORT_XP) : int'(PORT_XM);
      traffic_both(num_messages, 0);
      wait_finished(150000);
      wait_all_low(40000, reached);
      if (!reached) return;
      check_sleeping_links();
      repeat ($urandom_range(200, 20)) @(posedge clk);

      apb_write(n, REG_LINK_ENABLE, enable_without(l));
      clear = enable_write_cycle[n] + 1;
      while (cycle < clear + 4) @(negedge clk);
      if (sideband_at(n, l, clear) != 2'b11 || sideband_at(1 - n, 1 - l, clear) != 2'b11) begin
        fail($sformatf("node %0d link %0d and its partner not both in low power in cycle %0d, sideband %b and %b",
                       n, l, clear, sideband_at(n, l, clear), sideband_at(1 - n, 1 - l, clear)));
        return;
      end
      fall = 0;
      for (longint unsigned t = clear; t < cycle && fall == 0; t++) begin
        bit [1:0] now;
        now = sideband_at(n, l, t);
        if (!now[0]) fall = t;
      end
      if (fall == 0) begin
        fail($sformatf("node %0d link %0d holds lp_req %0d cycles after its enable bit cleared",
                       n, l, cycle - clear));
      end else begin
        $display("[%0d] node %0d link %0d: enable bit clear from cycle %0d, lp_req low from c + %0d",
                 cycle, n, l, clear, fall - clear);
        if (fall != clear + 1)
          fail($sformatf("node %0d link %0d dropped lp_req in c + %0d after its enable bit cleared",
                         n, l, fall - clear));
      end

      // Down while disabled, then trained and carrying traffic
      repeat (200) @(posedge clk);
      apb_read(n, REG_LINK_STATUS, status);
      if (status[3*l+:2] != 2'(0))
        fail($sformatf("node %0d link %0d in state %0d while disabled", n, l, status[3*l+:2]));
      if (phy_tx[n][l].lp_req === 1'b1)
        fail($sformatf("node %0d link %0d raised lp_req while disabled", n, l));
      while (cycle < clear + DISABLE_HELD) @(posedge clk);
      apb_write(n, REG_LINK_ENABLE, 32'h3);
      traffic_after_enable(n, l);
    end
    expected = '{'{0, 0}, '{0, 0}};
    check_wake_errors(expected);
    check_nothing_lost();
  endtask

  // Node 0 asks for low power on its X+ link, whose PHY takes entry_delay cycles to get there,
  // and node 1 answers. The bit of that link in LINK_ENABLE is cleared offset cycles after the
  // LP_ACK word is on phy_rx, and PWR_IDLE is then written to zero. Once raised, lp_req must stay
  // high until lp_ack rises and fall exactly ACK_TO_FALL cycles after it. A trial in which
  // lp_req never rose is only reported, and one hit is counted where the bit was clear while
  // lp_req was high and lp_ack low.
  task automatic disable_entry_trial(input int unsigned offset, inout int unsigned hits,
                                     inout int unsigned unraised);
    int l;
    longint unsigned start;
    longint unsigned answer;
    longint unsigned clear;
    longint unsigned rise;
    longint unsigned ack;
    longint unsigned fall;
    longint unsigned again;
    l = int'(PORT_XP);
    start = cycle;
    // Node 1 never asks first, so node 0 is the requester
    apb_write(1, REG_PWR_IDLE, 32'hFFFF);
    apb_write(0, REG_PWR_IDLE, 32'(pwr_idle));
    while (lp_ack_word_cycle[0][l] <= start && cycle - start < 20000) @(negedge clk);
    if (lp_ack_word_cycle[0][l] <= start) begin
      fail("no LP_ACK reached node 0 link 0");
      return;
    end
    answer = lp_ack_word_cycle[0][l];

    // The setup phase two cycles ahead of the first cycle with the bit clear
    while (cycle < answer + offset - 2) @(negedge clk);
    apb_write(0, REG_LINK_ENABLE, enable_without(l));
    clear = enable_write_cycle[0] + 1;
    apb_write(0, REG_PWR_IDLE, 32'h0);
    apb_write(1, REG_PWR_IDLE, 32'h0);
    while (cycle < clear + entry_delay + 100) @(negedge clk);
    if (clear != answer + offset)
      fail($sformatf("offset %0d: enable bit clear from LP_ACK + %0d", offset, clear - answer));

    rise  = 0;
    ack   = 0;
    fall  = 0;
    again = 0;
    if (sideband_at(0, l, answer) & 2'b01) fail("node 0 link 0 raised lp_req before its LP_ACK");
    for (longint unsigned t = answer; t < cycle; t++) begin
      bit [1:0] now;
      now = sideband_at(0, l, t);
      if (rise == 0 && now[0]) rise = t;
      if (rise != 0 && ack == 0 && now[1]) ack = t;
      if (rise != 0 && fall == 0 && !now[0]) fall = t;
      if (fall != 0 && again == 0 && now[0]) again = t;
    end

    if (rise == 0) begin
      unraised++;
      $display("[%0d] offset %0d: enable bit clear from LP_ACK + %0d, lp_req never rose", cycle,
               offset, clear - answer);
    end else begin
      if (sideband_at(0, l, clear) == 2'b01) hits++;
      $display("[%0d] offset %0d: from LP_ACK on phy_rx, enable bit clear + %0d, lp_req up + %0d, lp_ack up + %s, lp_req down + %s",
               cycle, offset, clear - answer, rise - answer,
               ack == 0 ? "never" : $sformatf("%0d", ack - answer),
               fall == 0 ? "never" : $sformatf("%0d", fall - answer));
      if (fall != 0 && (ack == 0 || fall < ack))
        fail($sformatf("offset %0d: lp_req fell %0d cycles after rising, with lp_ack low", offset,
                       fall - rise));
      else if (ack == 0) fail($sformatf("offset %0d: lp_ack never rose", offset));
      else if (fall == 0)
        fail($sformatf("offset %0d: lp_req still high %0d cycles after lp_ack rose", offset,
                       cycle - ack));
      else if (fall != ack + ACK_TO_FALL)
        fail($sformatf("offset %0d: lp_req fell %0d cycles after lp_ack rose", offset,
                       fall - ack));
      if (ack != 0 && ack - rise < entry_delay)
        fail($sformatf("offset %0d: the PHY reached low power %0d cycles after lp_req", offset,
                       ack - rise));
    end
    if (again != 0)
      fail($sformatf("offset %0d: lp_req rose again while the link was disabled", offset));

    apb_write(0, REG_LINK_ENABLE, 32'h3);
    wait_all_links_up();
    traffic_after_enable(0, l);
  endtask

  task automatic test_link_disable_entry();
    int unsigned hits;
    int unsigned unraised;
    int unsigned trials;
    hits = 0;
    unraised = 0;
    trials = 0;
    read_link_counters(link_base);
    disable_watch = 1;
    u_phy_plus.set_entry_delay(0, entry_delay);
    for (int unsigned offset = DISABLE_FIRST_OFFSET; offset <= DISABLE_LAST_OFFSET;
         offset += offset_step) begin
      disable_entry_trial(offset, hits, unraised);
      trials++;
    end
    $display("%0d trials: %0d with the bit cleared while lp_req was high and lp_ack low, %0d without lp_req",
             trials, hits, unraised);
    if (hits == 0) fail("no trial cleared the enable bit while lp_req was high and lp_ack low");
    check_nothing_lost();
  endtask

  // PARTNER RESET
  // Node 1 is reset in the cycle in which it puts a header with payload on the X+ cable, while
  // words node 0 sent on that cable in the last cycles are still unacknowledged. The counts of
  // node 0 X+ follow from the words on the cable: every word node 0 sent that node 1 did not
  // acknowledge before its reset, and the rest of a packet node 0 was sending, are lost words;
  // the packet node 0 was sending and the one it was receiving are lost packets.
  localparam int unsigned UNACKED_WINDOW = 8;  // cycles, far below the ACK loop

  bit reset_watch;
  bit snapshot_armed;
  bit snapshot_taken;
  longint unsigned last_new_word[NUM_WIRES];
  int unsigned expected_lost_words;
  int unsigned expected_lost_packets;
  int unsigned unacked_words;
  int unsigned cut_words;

  // A sequenced word that is not a resent one
  function automatic bit is_next_word(input int n, input int l, input ck_phy_word_t word);
    logic [31:0] data_crc;
    if (!monitors[n][l].synced) return 1;
    data_crc = ck_ref_crc::data(word.data);
    for (int k = 0; k < 2; k++) begin
      if (ck_ref_crc::finish(data_crc, monitors[n][l].next_seq, ck_word_kind_e'(k)) == word.side)
        return 1;
    end
    return 0;
  endfunction

  // Sampled between two edges, for the word that the next edge takes from phy_tx
  always @(negedge clk) begin
    if (reset_watch && model != null) begin
      for (int w = 0; w < NUM_WIRES; w++) begin
        int n;
        int l;
        n = wire_sender(w);
        l = wire_link(w);
        if (phy_tx[n][l].valid !== 1'b1 || !node_rst_n[n]) continue;
        if (!is_control(phy_tx[n][l].word)) begin
          if (is_next_word(n, l, phy_tx[n][l].word)) last_new_word[w] = cycle;
        end else if (w == 0 && snapshot_armed && !snapshot_taken) begin
          ck_ctl_word_t control;
          control = ck_ctl_word_t'(phy_tx[n][l].word.data);
          // Node 0 trains, so it sends nothing more of its old stream
          if (control.ctl == CTL_TRAIN) begin
            snapshot_taken = 1;
            unacked_words = int'(8'(monitors[0][PORT_XP].next_seq - last_ack[1]));
            cut_words = monitors[0][PORT_XP].in_packet ? monitors[0][PORT_XP].remaining : 0;
            expected_lost_words = unacked_words + cut_words;
            expected_lost_packets += monitors[0][PORT_XP].in_packet ? 1 : 0;
            $display("[%0d] node 0 trains: %0d words unacknowledged, %0d words of an open packet",
                     cycle, unacked_words, cut_words);
          end
        end
      end
    end
  end

  task automatic test_partner_reset();
    logic [GEN_W-1:0] next_generation;
    logic [31:0] status;
    logic [31:0] link_irqs;
    longint unsigned start;
    bit triggered;
    next_generation = generation + 1'b1;
    link_irqs = (32'(1) << IRQ_PARTNER_RESET) | (32'(1) << IRQ_LOST_PACKET) |
        (32'(1) << IRQ_LOST_WORD);
    irq_start(link_irqs);
    read_link_counters(link_base);
    wire_watch = 1;
    reset_watch = 1;
    expected_lost_packets = 0;
    fork
      traffic(0, 100000, 0);
      traffic(1, 100000, 0);
      begin
        repeat (3000) @(posedge clk);
        sending_to[0][1] = 0;
        while (commands_waiting(0) != 0) @(posedge clk);

        // A header with payload leaves node 1 X- while node 0 X+ has just sent
        start = cycle;
        triggered = 0;
        while (!triggered && cycle - start < 20000) begin
          @(negedge clk);
          if (phy_tx[1][PORT_XM].valid === 1'b1 && !is_control(phy_tx[1][PORT_XM].word) &&
              !monitors[1][PORT_XM].in_packet && cycle - last_new_word[0] <= UNACKED_WINDOW) begin
            ck_hdr_flit_t header;
            header = ck_hdr_flit_t'(phy_tx[1][PORT_XM].word.data);
            triggered = header.hdr.route.len != 0;
          end
        end
        if (!triggered) begin
          fail("no header with payload from node 1 while node 0 was sending");
          pushing[0] = 0;
          pushing[1] = 0;
        end else begin
          @(posedge clk);
          model.reset_window = 1;
          node_rst_n[1] <= 1'b0;
          pushing[1] = 0;
          model.node_reset(1);
          u_node1.u_cmd.flush();
          expected_lost_packets = 1;
          snapshot_armed = 1;
          $display("[%0d] node 1 reset with a packet open towards node 0", cycle);
          repeat (30) @(posedge clk);
          node_rst_n[1] <= 1'b1;
          repeat (1500) @(posedge clk);
          if (!snapshot_taken) fail("node 0 link 0 never trained after its partner was reset");

          program_node(1, next_generation);
          fork
            wait_links_up(0);
            wait_links_up(1);
          join
          repeat (200) @(posedge clk);
          read_link_counters(link_now);
          for (int l = 0; l < 2; l++) begin
            int unsigned words;
            int unsigned packets;
            words = l == int'(PORT_XP) ? expected_lost_words : 0;
            packets = l == int'(PORT_XP) ? expected_lost_packets : 0;
            $display("node 0 link %0d: partner_reset %0d, lost_word %0d (expected %0d), lost_packet %0d (expected %0d)",
                     l, link_delta(0, l, LINK_CNT_PARTNER_RESET), link_delta(0, l, LINK_CNT_LOST_WORD),
                     words, link_delta(0, l, LINK_CNT_LOST_PACKET), packets);
            if (link_delta(0, l, LINK_CNT_PARTNER_RESET) != 1)
              fail($sformatf("node 0 link %0d counted %0d partner resets", l,
                             link_delta(0, l, LINK_CNT_PARTNER_RESET)));
            if (link_delta(0, l, LINK_CNT_LOST_WORD) != words)
              fail($sformatf("node 0 link %0d counted %0d lost words, expected %0d", l,
                             link_delta(0, l, LINK_CNT_LOST_WORD), words));
            if (link_delta(0, l, LINK_CNT_LOST_PACKET) != packets)
              fail($sformatf("node 0 link %0d counted %0d lost packets, expected %0d", l,
                             link_delta(0, l, LINK_CNT_LOST_PACKET), packets));
            // The reset node acts on no partner, and its counters start again at zero
            if (link_now[1][l][LINK_CNT_PARTNER_RESET] != 0 || link_now[1][l][LINK_CNT_LOST_WORD] != 0 ||
                link_now[1][l][LINK_CNT_LOST_PACKET] != 0)
              fail($sformatf("node 1 link %0d counted a partner reset or losses after its own reset", l));
          end
          if (unacked_words == 0) fail("no word of node 0 was unacknowledged at the partner reset");
          check_irq_bits(0, link_irqs, link_irqs, "partner reset");
          apb_write(1, IRQ_ENABLE_OFFSET, link_irqs);
          check_irq_bits(1, link_irqs, 0, "after its own reset");
          apb_write(0, REG_IRQ_STATUS, link_irqs);
          check_irq_bits(0, link_irqs, 0, "link bits cleared");

          // Connections to node 1 start again with a new generation
          wait_sent_to(0, 1, 60000);
          for (int conn = 0; conn < int'(num_conns); conn++) reset_conn(0, conn, next_generation);
          fork
            wait_links_up(0);
            wait_links_up(1);
          join
          repeat (1500) @(posedge clk);
          model.reset_window = 0;
          sending_to[0][1] = 1;
          pushing[1] = 1;
          fork
            traffic(1, num_messages, 0);
          join_none
          repeat (4000) @(posedge clk);
          pushing[0] = 0;
          pushing[1] = 0;
        end
      end
    join
    wait_finished(150000);
    reset_watch = 0;
  endtask

  // PARTNER FRESH
  // The bring-up of the bench starts both nodes fresh, which leaves the bit clear from the first
  // read that shows the links up. Node 1 is then reset and every word towards it is lost, so it
  // keeps sending TRAIN words with fresh set and node 0 keeps seeing a fresh partner. Once the
  // words pass again both links come up and the partner is no longer fresh.
  function automatic bit fresh_train(input ck_phy_rx_t rx);
    ck_ctl_word_t control;
    control = ck_ctl_word_t'(rx.word.data);
    return rx.valid === 1'b1 && is_control(rx.word) && control.ctl == CTL_TRAIN && control.fresh;
  endfunction

  task automatic check_fresh(input int n, input bit expected, input string when);
    logic [31:0] status;
    apb_read(n, REG_LINK_STATUS, status);
    for (int l = 0; l < 2; l++) begin
      if (status[3*l+LINK_STATUS_FRESH] != expected)
        fail($sformatf("node %0d link %0d %s: LINK_STATUS %h, partner_fresh %0d expected", n, l,
                       when, status, expected));
    end
  endtask

  task automatic test_partner_fresh();
    logic [GEN_W-1:0] next_generation;
    logic [31:0] status;
    longint unsigned start;
    next_generation = generation + 1'b1;
    for (int n = 0; n < NUM_NODES; n++) check_fresh(n, 0, "up after bring-up");

    model.reset_window = 1;
    node_rst_n[1] <= 1'b0;
    model.node_reset(1);
    u_node1.u_cmd.flush();
    repeat (20) @(posedge clk);
    node_rst_n[1] <= 1'b1;
    u_phy_plus.drop_words(0, '1);
    u_phy_minus.drop_words(0, '1);
    repeat (100) @(posedge clk);
    check_fresh(0, 0, "while the partner is silent in reset");
    check_fresh(1, 0, "after its own reset");
    program_node(1, next_generation);

    start = cycle;
    while (!fresh_train(phy_rx[0][PORT_XP]) && cycle - start < 5000) @(posedge clk);
    if (!fresh_train(phy_rx[0][PORT_XP])) begin
      fail("node 0 received no fresh TRAIN word");
      return;
    end
    $display("[%0d] first fresh TRAIN word reaches node 0", cycle);
    repeat (20) @(posedge clk);
    for (int k = 0; k < 10; k++) begin
      check_fresh(0, 1, "while the partner sends fresh TRAIN words");
      check_fresh(1, 0, "while it hears nothing");
      apb_read(0, REG_LINK_STATUS, status);
      if (status[1:0] != 2'(LINK_TRAINING) || status[4:3] != 2'(LINK_TRAINING))
        fail($sformatf("node 0 LINK_STATUS %h while the partner cannot hear it", status));
      repeat (200) @(posedge clk);
    end

    u_phy_plus.drop_words(0, 0);
    u_phy_minus.drop_words(0, 0);
    fork
      wait_links_up(0);
      wait_links_up(1);
    join
    repeat (50) @(posedge clk);
    for (int n = 0; n < NUM_NODES; n++) check_fresh(n, 0, "up again");

    for (int conn = 0; conn < int'(num_conns); conn++) reset_conn(0, conn, next_generation);
    repeat (500) @(posedge clk);
    model.reset_window = 0;
    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, 300));
    wait_finished(20000);
    for (int n = 0; n < NUM_NODES; n++) check_fresh(n, 0, "after traffic");
  endtask

  // IDLE ENTRY WITH A CREDIT RETURN OUTSTANDING
  // Node 1 holds its AXI writes, so packets of node 0 stop in node 1's X- input and their credits
  // stay outstanding while node 0 X+ has nothing more to send. Node 0 X+ then counts its idle
  // cycles and asks for low power with the credits still owed, and node 1 refuses while it holds
  // them. The writes are released a chosen number of cycles after one of these requests, and the
  // offset steps round by round until the last credit comes back inside a handshake: in an LP word
  // of node 1 or within the trip of node 0's LP_REQ. At every entry no credit may still be owed.
  localparam int unsigned FILL_MESSAGES = 8;  // loopback messages that fill node 1's host outputs
  localparam int unsigned MAX_HELD = 30;  // messages node 0 may send to make one packet stop

  bit credit_watch;
  longint unsigned sent_headers[NUM_VCS];  // new headers node 0 sent on wire 0, per VC
  logic [CREDIT_CNT_W-1:0] returned[NUM_VCS];  // credits in node 1's last region on wire 1
  longint unsigned last_request;  // cycle of node 0's last LP_REQ
  bit last_request_owed;
  int unsigned requests_owed;  // LP_REQs node 0 sent with a credit return outstanding
  int unsigned handshake_settles;  // credit returns completed inside a handshake
  int unsigned lp_word_settles;  // of these, by an LP word of node 1
  int unsigned stranded_entries;
  bit [1:0] credit_lp_req_d;

  function automatic bit credits_owed();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (CREDIT_CNT_W'(sent_headers[v]) != returned[v]) return 1;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    if (credit_watch && model != null) begin
      ck_phy_word_t word;
      ck_ctl_word_t control;
      ck_hdr_flit_t header;
      bit           control_word;
      bit           owed_before;

      // Node 0 X+: headers and LP_REQ
      word = phy_tx[0][PORT_XP].word;
      if (phy_tx[0][PORT_XP].valid === 1'b1) begin
        control = ck_ctl_word_t'(word.data);
        header  = ck_hdr_flit_t'(word.data);
        if (is_control(word)) begin
          if (control.ctl == CTL_LP_REQ) begin
            last_request = cycle;
            last_request_owed = credits_owed();
            if (last_request_owed) requests_owed++;
          end
        end else if (!monitors[0][PORT_XP].in_packet && is_next_word(0, PORT_XP, word)) begin
          sent_headers[header.link.vc]++;
        end
      end

      // Node 1 X-: credit counters in control words and headers
      word = phy_tx[1][PORT_XM].word;
      if (phy_tx[1][PORT_XM].valid === 1'b1) begin
        control = ck_ctl_word_t'(word.data);
        control_word = is_control(word);
        if (control_word || !monitors[1][PORT_XM].in_packet) begin
          owed_before = credits_owed();
          for (int v = 0; v < NUM_VCS; v++) returned[v] = control.link.credit[v];
          if (owed_before && !credits_owed()) begin
            bit lp_word;
            lp_word = control_word && control.ctl inside {CTL_LP_REQ, CTL_LP_ACK, CTL_LP_NAK};
            $display("[%0d] last credit returned by %s, %0d cycles after node 0's LP_REQ", cycle,
                     control_word ? control.ctl.name() : "a header", cycle - last_request);
            if (last_request_owed && (lp_word || cycle - last_request <= phy_latency + 8)) begin
              handshake_settles++;
              if (lp_word) lp_word_settles++;
            end
          end
        end
      end

      // Entry
      for (int k = 0; k < 2; k++) begin
        bit now;
        now = k == 0 ? phy_tx[0][PORT_XP].lp_req === 1'b1 : phy_tx[1][PORT_XM].lp_req === 1'b1;
        if (now && !credit_lp_req_d[k] && credits_owed()) begin
          stranded_entries++;
          fail($sformatf("node %0d raised lp_req with credits of node 0 still owed", k));
        end
        credit_lp_req_d[k] = now;
      end
    end
  end

  function automatic longint unsigned headers_sent_total();
    longint unsigned total;
    total = 0;
    foreach (sent_headers[v]) total += sent_headers[v];
    return total;
  endfunction

  task automatic idle_credit_round(input int unsigned round, input int unsigned offset,
                                   output bit hit);
    longint unsigned start;
    longint unsigned request;
    int unsigned settles_before;
    int unsigned requests_before;
    int unsigned held;
    bit reached;
    hit = 0;

    // Host outputs of node 1 full, then packets of node 0 until one stops in the X- input
    u_node1.u_mem.hold_writes = 1;
    for (int k = 0; k < int'(FILL_MESSAGES); k++) void'(send(1, self_conn, 2048));
    repeat (500) @(posedge clk);
    held = 0;
    while (!credits_owed() && held < MAX_HELD) begin
      longint unsigned sent_before;
      sent_before = headers_sent_total();
      void'(send(0, int'(held % num_conns), 256));
      held++;
      start = cycle;
      while (headers_sent_total() == sent_before && cycle - start < 2000) @(posedge clk);
      repeat (300) @(posedge clk);
    end
    if (!credits_owed()) begin
      fail($sformatf("node 1 freed all %0d packets of node 0 while its writes were held", held));
      u_node1.u_mem.hold_writes = 0;
      wait_finished(60000);
      return;
    end

    // Node 0 X+ asks for low power with its credits outstanding and is refused
    requests_before = requests_owed;
    start = cycle;
    while (requests_owed == requests_before && cycle - start < 5000) @(posedge clk);
    if (requests_owed == requests_before) begin
      fail("node 0 X+ never asked for low power with credits outstanding");
      u_node1.u_mem.hold_writes = 0;
      wait_finished(60000);
      return;
    end
    request = last_request;
    start = cycle;
    while (last_request == request && cycle - start < 2000) @(posedge clk);
    repeat (offset) @(posedge clk);
    settles_before = handshake_settles;
    $display("[%0d] round %0d: writes released %0d cycles after an LP_REQ, %0d packets of node 0 sent",
             cycle, round, offset, held);
    u_node1.u_mem.hold_writes = 0;
    wait_finished(60000);
    hit = handshake_settles != settles_before;
    if (credits_owed()) fail("credits of node 0 still owed after every message finished");
    wait_all_low(40000, reached);
  endtask

  task automatic test_idle_credit();
    int unsigned round;
    bit hit;
    credit_watch = 1;
    write_pwr_idle(pwr_idle);
    hit = 0;
    round = 0;
    while (!hit && round < credit_rounds && total_errors() == 0) begin
      idle_credit_round(round, round * offset_step, hit);
      round++;
    end
    $display("LP_REQs with credits outstanding %0d, credit returns inside a handshake %0d (%0d by an LP word), %0d rounds",
             requests_owed, handshake_settles, lp_word_settles, round);
    if (!hit) fail("no credit return completed inside a handshake");
    credit_watch = 0;
  endtask

  // QUIET LINKS
  // PWR_IDLE stays zero and nothing is sent. The keepalive must keep every link up without a
  // retrain, and a word must leave on every wire at least once per keepalive period and wait.
  localparam int unsigned KEEPALIVE_GAP = 256 + 14 + 2;  // cycles between two words on a wire

  bit gap_watch;
  longint unsigned last_word_cycle[NUM_WIRES];
  longint unsigned longest_gap[NUM_WIRES];

  always @(posedge clk) begin
    if (gap_watch) begin
      for (int w = 0; w < NUM_WIRES; w++) begin
        if (phy_tx[wire_sender(w)][wire_link(w)].valid === 1'b1) begin
          if (cycle - last_word_cycle[w] > longest_gap[w])
            longest_gap[w] = cycle - last_word_cycle[w];
          last_word_cycle[w] = cycle;
        end
      end
    end
  end

  function automatic longint unsigned control_words_on(input int w);
    return monitors[wire_sender(w)][wire_link(w)].control_words;
  endfunction

  task automatic test_quiet_links();
    longint unsigned controls[NUM_WIRES];
    logic [31:0] status;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) monitors[n][l].train_restarts = 0;
    end
    irq_start(0);
    read_link_counters(link_base);
    foreach (controls[w]) controls[w] = control_words_on(w);
    last_word_cycle = '{default: cycle};
    longest_gap = '{default: 0};
    gap_watch = 1;
    repeat (quiet_cycles) @(posedge clk);
    gap_watch = 0;
    read_link_counters(link_now);
    for (int w = 0; w < NUM_WIRES; w++) begin
      $display("wire %0d: %0d control words in %0d idle cycles, longest gap %0d cycles", w,
               control_words_on(w) - controls[w], quiet_cycles, longest_gap[w]);
      if (longest_gap[w] > KEEPALIVE_GAP)
        fail($sformatf("wire %0d silent for %0d cycles while up", w, longest_gap[w]));
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_read(n, REG_LINK_STATUS, status);
      if (status[1:0] != 2'(LINK_UP) || status[4:3] != 2'(LINK_UP))
        fail($sformatf("node %0d LINK_STATUS %h after %0d idle cycles", n, status, quiet_cycles));
      for (int l = 0; l < 2; l++) begin
        for (int c = 0; c < LINK_COUNTERS; c++) begin
          if (c != LINK_CNT_FLIT_TX && link_delta(n, l, c) != 0)
            fail($sformatf("node %0d link %0d counter %0d moved by %0d while idle", n, l, c,
                           link_delta(n, l, c)));
        end
      end
      check_irq_bits(n, 32'(1) << IRQ_RETRAIN, 0, "idle");
    end
  endtask

  // LIGHT LOAD
  // One single-packet message from node 0 every 200 cycles, less than the keepalive period, so
  // every control word on the X+ cable is due to the traffic. The figure is control words per
  // data packet in each direction. Fewer than one per payload word must go back.
  localparam int unsigned LIGHT_SPACING = 200;
  localparam int unsigned LIGHT_BYTES = 256;

  task automatic test_light_load();
    longint unsigned controls[2];
    longint unsigned headers[2];
    real per_packet[2];
    for (int w = 0; w < 2; w++) begin
      controls[w] = control_words_on(w);
      headers[w] = monitors[wire_sender(w)][wire_link(w)].headers;
    end
    for (int k = 0; k < int'(num_messages); k++) begin
      void'(send(0, k % int'(num_conns), LIGHT_BYTES));
      repeat (LIGHT_SPACING) @(posedge clk);
    end
    wait_finished(20000);
    for (int w = 0; w < 2; w++) begin
      controls[w] = control_words_on(w) - controls[w];
      headers[w] = monitors[wire_sender(w)][wire_link(w)].headers - headers[w];
      per_packet[w] = real'(controls[w]) / real'(num_messages);
      $display("light load wire %0d: %0d control words, %0d headers, %.2f control words per data packet",
               w, controls[w], headers[w], per_packet[w]);
    end
    if (headers[0] != num_messages) fail($sformatf("%0d headers from node 0 for %0d messages",
                                                   headers[0], num_messages));
    if (controls[1] >= num_messages * (LIGHT_BYTES / PACKET_BYTES * 8))
      fail("the receiver sends a control word for every payload word");
  endtask

  // WAKE DURING THE ENTRY HANDSHAKE
  // One node asks for low power on both links and the other answers. Every PHY takes close to
  // the entry limit to reach low power and close to the longest wake to leave it, the
  // responder's the longer. Demand reaches the requester a few cycles after its PHY reports low
  // power on the X+ cable, while the responder's PHY is still entering. The responder then holds
  // lp_req for up to 256 cycles more and wakes after the requester. Every receiver is off while
  // its own PHY sleeps or wakes, so the requester sees no lock from its training start until the
  // responder's PHY is back, up to 1,262 cycles. No end may probe, every end enters and wakes
  // exactly once, no wake error is counted and the links come up within the bound below.
  //
  // The BFM raises lp_ack entry_delay + 1 cycles after lp_req rises, and its partner sees lock
  // wake_delay + 1 cycles after lp_req falls, so the settings stay at 254 and 999 at most.
  localparam int unsigned ENTRY_SETTING_LIMIT = WAKE_ENTRY_LIMIT - 2;
  localparam int unsigned WAKE_SETTING_LIMIT = LONGEST_WAKE - 1;
  localparam int unsigned PLACEMENT_WINDOW = 6;  // requester's lp_ack rising to its lp_req falling
  localparam int unsigned RESPONDER_RAISE = 4;  // lock falling at the responder to its lp_req
  localparam int unsigned WAKE_TRAINING = 160;  // one training after the wake, about 80, doubled
  localparam int unsigned ENTRY_UP_LIMIT = RESPONDER_RAISE + WAKE_ENTRY_LIMIT + ACK_TO_FALL +
      LONGEST_WAKE + WAKE_TRAINING;  // requester's lp_ack to the first word after training
  localparam int unsigned ENTRY_HOLD = 3000;  // cycles watched after every end is up
  localparam logic [31:0] ENTRY_IRQS = (32'(1) << IRQ_WAKE_ERROR) | (32'(1) << IRQ_PARTNER_RESET) |
      (32'(1) << IRQ_LOST_PACKET) | (32'(1) << IRQ_LOST_WORD);

  // SETTINGS
  string demand_kind;  // command or pwr_idle
  int demand_offset;  // aimed cycle of the requester's lp_req falling, from its lp_ack rising
  int unsigned requester;
  int unsigned requester_entry;  // zero draws each setting from the seed
  int unsigned responder_entry;
  int unsigned requester_wake;
  int unsigned responder_wake;

  initial begin
    if (!$value$plusargs("demand=%s", demand_kind)) demand_kind = "command";
    if (!$value$plusargs("demand_offset=%d", demand_offset)) demand_offset = 1;
    if (!$value$plusargs("requester=%d", requester)) requester = 0;
    if (!$value$plusargs("requester_entry=%d", requester_entry)) requester_entry = 0;
    if (!$value$plusargs("responder_entry=%d", responder_entry)) responder_entry = 0;
    if (!$value$plusargs("requester_wake=%d", requester_wake)) requester_wake = 0;
    if (!$value$plusargs("responder_wake=%d", responder_wake)) responder_wake = 0;
  end

  // SIDEBAND WATCH
  // An end is node n, link l. Its cable is X+ where n equals l, and its side of the BFM is n.
  bit entry_watch;
  bit entry_req_d[NUM_NODES][2];
  bit entry_ack_d[NUM_NODES][2];
  bit entry_training[NUM_NODES][2];  // TRAIN words sent since the wake began
  int unsigned entry_req_rises[NUM_NODES][2];
  int unsigned entry_ack_rises[NUM_NODES][2];
  int unsigned entry_probes[NUM_NODES][2];  // lp_req rising between the wake and the link up
  int unsigned entry_irq_cycles[NUM_NODES];
  longint unsigned entry_req_rise[NUM_NODES][2];  // first of each, zero for none
  longint unsigned entry_ack_rise[NUM_NODES][2];
  longint unsigned entry_req_fall[NUM_NODES][2];
  longint unsigned entry_up[NUM_NODES][2];  // first word after the TRAIN words of the wake

  always @(negedge clk) begin
    if (entry_watch) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int l = 0; l < 2; l++) begin
          bit request;
          bit ack;
          ck_ctl_word_t control;
          request = phy_tx[n][l].lp_req === 1'b1;
          ack = phy_rx[n][l].lp_ack === 1'b1;
          if (request && !entry_req_d[n][l]) begin
            entry_req_rises[n][l]++;
            if (entry_req_rise[n][l] == 0) entry_req_rise[n][l] = cycle;
            if (entry_req_fall[n][l] != 0 && entry_up[n][l] == 0) begin
              entry_probes[n][l]++;
              $display("[%0d] node %0d link %0d raises lp_req while it trains after the wake",
                       cycle, n, l);
            end
          end
          if (!request && entry_req_d[n][l] && entry_req_fall[n][l] == 0)
            entry_req_fall[n][l] = cycle;
          if (ack && !entry_ack_d[n][l]) begin
            entry_ack_rises[n][l]++;
            if (entry_ack_rise[n][l] == 0) entry_ack_rise[n][l] = cycle;
          end
          if (entry_req_fall[n][l] != 0 && entry_up[n][l] == 0 &&
              phy_tx[n][l].valid === 1'b1) begin
            control = ck_ctl_word_t'(phy_tx[n][l].word.data);
            if (is_control(phy_tx[n][l].word) && control.ctl == CTL_TRAIN)
              entry_training[n][l] = 1;
            else if (entry_training[n][l]) entry_up[n][l] = cycle;
          end
          entry_req_d[n][l] = request;
          entry_ack_d[n][l] = ack;
        end
        if (irq[n] !== 1'b0) entry_irq_cycles[n]++;
      end
    end
  end

  function automatic bit plus_cable(input int n, input int l);
    return n == l;
  endfunction

  function automatic longint unsigned phy_entries(input int n, input int l);
    return plus_cable(n, l) ? u_phy_plus.lp_entries[n] : u_phy_minus.lp_entries[n];
  endfunction

  function automatic longint unsigned phy_wakes(input int n, input int l);
    return plus_cable(n, l) ? u_phy_plus.lp_wakes[n] : u_phy_minus.lp_wakes[n];
  endfunction

  task automatic set_phy_end(input int n, input int l, input int unsigned entry,
                             input int unsigned wake);
    if (entry > ENTRY_SETTING_LIMIT || wake > WAKE_SETTING_LIMIT)
      fail($sformatf("node %0d link %0d PHY setting outside the limits: entry %0d, wake %0d", n,
                     l, entry, wake));
    if (plus_cable(n, l)) begin
      u_phy_plus.set_entry_delay(n, entry);
      u_phy_plus.set_side_wake_delay(n, wake);
    end else begin
      u_phy_minus.set_entry_delay(n, entry);
      u_phy_minus.set_side_wake_delay(n, wake);
    end
    $display("node %0d link %0d PHY: entry %0d cycles, wake %0d cycles", n, l, entry, wake);
  endtask

  task automatic wait_until(input longint unsigned when);
    while (cycle < when) @(posedge clk);
  endtask

  task automatic test_wake_in_entry();
    int responder;
    int aimed;  // link of the requester on the X+ cable
    int unsigned aimed_entry;
    longint unsigned pushed;
    longint unsigned lead;
    longint unsigned expected_ack;
    longint unsigned target;
    longint unsigned start;
    longint unsigned ack;
    longint unsigned fall;
    longint unsigned answer;
    logic [31:0] entries_base[NUM_NODES][2];
    logic [31:0] wakes_base[NUM_NODES][2];
    longint unsigned phy_entries_base[NUM_NODES][2];
    longint unsigned phy_wakes_base[NUM_NODES][2];
    int expected[NUM_NODES][2];
    bit all_up;
    ck_ref_msg m;
    responder = 1 - int'(requester);
    aimed = requester == 0 ? int'(PORT_XP) : int'(PORT_XM);
    if (demand_kind != "command" && demand_kind != "pwr_idle")
      fail($sformatf("unknown demand %s", demand_kind));

    // PHY ends
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        int unsigned entry;
        int unsigned wake;
        if (n == int'(requester)) begin
          entry = requester_entry != 0 ? requester_entry : $urandom_range(250, 240);
          wake  = requester_wake != 0 ? requester_wake : $urandom_range(990, 950);
        end else begin
          entry = responder_entry != 0 ? responder_entry : $urandom_range(254, 248);
          wake  = responder_wake != 0 ? responder_wake : $urandom_range(999, 990);
        end
        if (n == int'(requester) && l == aimed) aimed_entry = entry;
        set_phy_end(n, l, entry, wake);
        if (plus_cable(n, l)) u_phy_plus.set_sleeping_receiver(n, 1);
        else u_phy_minus.set_sleeping_receiver(n, 1);
      end
    end
    irq_start(ENTRY_IRQS);
    read_link_counters(link_base);

    // A message each way while up. The requester's gives the time from a command to its header
    // on phy_tx, which places the demand.
    pushed = cycle;
    m = send(int'(requester), 0, 256);
    wait_finished(20000);
    if (m.first_header_cycle == 0) begin
      fail("no header seen for the first message");
      return;
    end
    lead = m.first_header_cycle - pushed;
    void'(send(responder, 0, 256));
    wait_finished(20000);
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        read_pwr_counter(n, l, PWR_CNT_ENTRY, entries_base[n][l]);
        read_pwr_counter(n, l, PWR_CNT_WAKE, wakes_base[n][l]);
        phy_entries_base[n][l] = phy_entries(n, l);
        phy_wakes_base[n][l] = phy_wakes(n, l);
      end
    end

    // Entry, with the responder never asking first
    entry_watch = 1;
    apb_write(responder, REG_PWR_IDLE, 32'hFFFF);
    apb_write(int'(requester), REG_PWR_IDLE, 32'(pwr_idle));
    start = cycle;
    while (entry_req_rise[requester][aimed] == 0 && cycle - start < 20000) @(posedge clk);
    if (entry_req_rise[requester][aimed] == 0) begin
      fail($sformatf("node %0d link %0d never raised lp_req", requester, aimed));
      return;
    end
    expected_ack = entry_req_rise[requester][aimed] + aimed_entry + 1;
    target = longint'(expected_ack) + longint'(demand_offset);

    // Demand. The header of a command leaves two cycles after the router offers it, and the
    // link drops lp_req in the cycle after the demand, so both come lead - 2 cycles after the
    // push. The PWR_IDLE write is in its access phase two cycles after it starts, and the link
    // acts on the new value in the cycle after.
    if (demand_kind == "command") begin
      wait_until(target - (lead - 2));
      m = send(int'(requester), 0, 256);
    end else begin
      wait_until(target - 3);
      apb_write(int'(requester), REG_PWR_IDLE, 32'h0);
    end
    start = cycle;
    while (entry_req_fall[requester][aimed] == 0 && cycle - start < WAKE_ENTRY_LIMIT + 100)
      @(posedge clk);
    if (demand_kind == "command") apb_write(int'(requester), REG_PWR_IDLE, 32'h0);
    ack = entry_ack_rise[requester][aimed];
    fall = entry_req_fall[requester][aimed];
    answer = entry_ack_rise[responder][1-aimed];
    $display("[%0d] node %0d link %0d: lp_req up in %0d, lp_ack up in %0d (expected %0d), lp_req down in %0d, demand aimed at %0d",
             cycle, requester, aimed, entry_req_rise[requester][aimed], ack, expected_ack, fall,
             target);

    // The placement must have hit, or the round proves nothing
    if (ack == 0 || fall == 0 || fall <= ack || fall > ack + PLACEMENT_WINDOW)
      fail($sformatf("placement missed: node %0d link %0d lp_ack up in %0d, lp_req down in %0d",
                     requester, aimed, ack, fall));
    else if (answer != 0 && answer <= fall)
      fail($sformatf("placement missed: the responder's PHY reached low power in %0d, before the wake in %0d",
                     answer, fall));
    else if (entry_req_rise[responder][1-aimed] != 0 && entry_req_rise[responder][1-aimed] <= fall)
      $display("wake %0d cycles after lp_ack, the responder's PHY entering since %0d", fall - ack,
               entry_req_rise[responder][1-aimed]);
    else
      $display("wake %0d cycles after lp_ack, before the responder raised lp_req", fall - ack);

    // Every end up, or a probe's delay seen in full
    start = cycle;
    all_up = 0;
    while (!all_up && cycle - start < 4 * ENTRY_UP_LIMIT) begin
      @(posedge clk);
      all_up = 1;
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int l = 0; l < 2; l++) if (entry_up[n][l] == 0) all_up = 0;
      end
    end
    repeat (ENTRY_HOLD) @(posedge clk);
    entry_watch = 0;

    // Checks of every end
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        logic [31:0] entries;
        logic [31:0] wakes;
        longint unsigned cable_ack;
        string where;
        where = $sformatf("node %0d link %0d", n, l);
        read_pwr_counter(n, l, PWR_CNT_ENTRY, entries);
        read_pwr_counter(n, l, PWR_CNT_WAKE, wakes);
        entries = entries - entries_base[n][l];
        wakes = wakes - wakes_base[n][l];
        // Both cables enter on the requester's request
        cable_ack = n == int'(requester) ? entry_ack_rise[n][l] : entry_ack_rise[1-n][1-l];
        $display("%s: lp_req up %0d, lp_ack up %0d, lp_req down %0d, link up %0d, %0d lp_req rises, %0d probes, lp_entry %0d, wake %0d, PHY entries %0d, PHY wakes %0d",
                 where, entry_req_rise[n][l], entry_ack_rise[n][l], entry_req_fall[n][l],
                 entry_up[n][l], entry_req_rises[n][l], entry_probes[n][l], entries, wakes,
                 phy_entries(n, l) - phy_entries_base[n][l], phy_wakes(n, l) - phy_wakes_base[n][l]);
        if (entry_probes[n][l] != 0)
          fail($sformatf("%s probed %0d times while it trained after the wake", where,
                         entry_probes[n][l]));
        if (entry_req_rises[n][l] != 1 || entry_ack_rises[n][l] != 1)
          fail($sformatf("%s raised lp_req %0d times and saw lp_ack rise %0d times, once each expected",
                         where, entry_req_rises[n][l], entry_ack_rises[n][l]));
        if (phy_entries(n, l) - phy_entries_base[n][l] != 1 ||
            phy_wakes(n, l) - phy_wakes_base[n][l] != 1)
          fail($sformatf("%s PHY entered low power %0d times and woke %0d times, once each expected",
                         where, phy_entries(n, l) - phy_entries_base[n][l],
                         phy_wakes(n, l) - phy_wakes_base[n][l]));
        if (entries != 1 || wakes != 1)
          fail($sformatf("%s counted lp_entry %0d and wake %0d, one each expected", where,
                         entries, wakes));
        if (entry_up[n][l] == 0)
          fail($sformatf("%s not up again %0d cycles after the wake", where, cycle - fall));
        else if (cable_ack == 0 || entry_up[n][l] > cable_ack + ENTRY_UP_LIMIT)
          fail($sformatf("%s up in %0d, %0d cycles after the requester's lp_ack (limit %0d)",
                         where, entry_up[n][l], entry_up[n][l] - cable_ack, ENTRY_UP_LIMIT));
        else
          $display("%s up %0d cycles after the requester's lp_ack (limit %0d)", where,
                   entry_up[n][l] - cable_ack, ENTRY_UP_LIMIT);
      end
    end
    expected = '{'{0, 0}, '{0, 0}};
    check_wake_errors(expected);
    for (int n = 0; n < NUM_NODES; n++) begin
      if (entry_irq_cycles[n] != 0)
        fail($sformatf("node %0d irq high in %0d cycles of the round", n, entry_irq_cycles[n]));
      check_irq_bits(n, ENTRY_IRQS, 0, "after the wake");
    end
    check_nothing_lost();

    // Every message delivered, and traffic both ways after the wake
    wait_all_links_up();
    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, 300));
    wait_finished(20000);
  endtask
