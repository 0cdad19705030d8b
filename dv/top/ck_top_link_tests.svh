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
  // Both PHYs wake together, and a link in training whose lock has been low for 1,024 cycles
  // probes its partner, so a wake delay above this is no longer a plain wake.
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
  // cycle. The APB slave must answer without a wait state, and the command must be taken at once
  // where the command port is empty, queue 0 has room and the host ports are never held.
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
    if ($time - start_time > 15) begin
      fail($sformatf("node %0d LINK_STATUS read after a replay took %0t", n,
                     $time - start_time));
    end
    state = status[3*l+:2];
    if (state != 2'(LINK_UP) && !(recovery && state == 2'(LINK_TRAINING))) begin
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
    l = n == 0 ? int'(PORT_XP) : int'(PORT_XM);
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
    if (wake_hits.sum() == 0) fail("no word after a wake was hit");
    if (recoveries.sum() == 0) fail("no link recovered from a wake");
    if (!backpressure && command_checks == 0) fail("no command was checked after a wake");
  endtask
