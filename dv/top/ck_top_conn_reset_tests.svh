  // RECEIVE CONNECTION RESET
  // A rendezvous message from node 0 to node 1 on connection 0 meets RCONN_RESET at node 1.
  // An entry that had every block placed in the write path at the reset completes with its
  // completion and ACK once its write responses are back. Any other entry is closed: no
  // completion, no ACK, and DATA arriving after the reset is dropped without a write. After the
  // old message has ended, both nodes reset the connection with a new generation and send again.
  localparam int unsigned HELD_BYTES = 1568;  // seven bursts, within the eight outstanding writes
  localparam int unsigned ARRIVING_BYTES = 4096;
  localparam int unsigned ARRIVING_BEFORE_STALL = 4;  // DATA reads let through before the stall
  localparam int unsigned RESPONSE_HOLD = 200;
  localparam int unsigned QUIET_CYCLES = 300;  // longer than a packet's way from memory to memory

  function automatic int unsigned beats_of(input int unsigned bytes);
    return (bytes + 31) / 32;
  endfunction

  task automatic enable_rendezvous();
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, REG_MODE, 32'h1);
      apb_write(n, REG_EAGER_MAX, 32'(eager_max));
      model.set_mode(n, 1, eager_max);
    end
  endtask

  task automatic wait_beats(input longint unsigned target, input string what);
    longint unsigned start;
    start = cycle;
    while (u_node1.u_mem.write_beats < target && cycle - start < 20000) @(posedge clk);
    if (u_node1.u_mem.write_beats < target)
      fail($sformatf("%s: %0d of %0d write beats taken", what, u_node1.u_mem.write_beats,
                     target));
  endtask

  function automatic bit all_delivered(input ck_ref_msg m);
    for (int k = 0; k < int'(m.packets); k++) if (m.delivered[k] == 0) return 0;
    return 1;
  endfunction

  task automatic wait_send_done(input ck_ref_msg m, input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!m.send_done && cycle - start < limit) @(posedge clk);
    if (!m.send_done) fail($sformatf("%s has no send completion %0d cycles on", m.name(), limit));
  endtask

  // Both ends of connection 0 start again with the next generation, then one rendezvous and one
  // eager message go each way. Returns the bytes node 1 must write for them.
  task automatic restart_connection(output int unsigned new_beats);
    logic [GEN_W-1:0] next_generation;
    int unsigned      lengths[2] = '{2000, 200};
    next_generation = generation + 1'b1;
    reset_conn(0, 0, next_generation);
    reset_conn(1, 0, next_generation);
    new_beats = 0;
    foreach (lengths[k]) begin
      void'(send(0, 0, lengths[k]));
      void'(send(1, 0, lengths[k]));
      new_beats += beats_of(lengths[k]);
    end
    wait_finished(40000);
  endtask

  // when: "held" resets while the write responses are held, "after_b" in the cycle after the
  // last write response, "arriving" while DATA is still on its way and the closed entry still
  // waits for its write responses, "arriving_drained" while DATA is on its way after the entry's
  // issued writes are back.
  task automatic test_rconn_reset(input string when);
    ck_ref_msg       old;
    int unsigned     bytes;
    int unsigned     bursts;
    int unsigned     new_beats;
    longint unsigned beats_start;
    longint unsigned responses_start;
    longint unsigned reads_start;
    longint unsigned beats_at_reset;
    longint unsigned reset_cycle;
    longint unsigned response_cycle;
    bit              arriving;

    enable_rendezvous();
    arriving = when == "arriving" || when == "arriving_drained";
    bytes = arriving ? ARRIVING_BYTES : HELD_BYTES;
    bursts = (bytes + PACKET_BYTES - 1) / PACKET_BYTES;
    beats_start = u_node1.u_mem.write_beats;
    responses_start = u_node1.u_mem.write_responses;
    reads_start = u_node0.u_mem.read_bursts;
    if (when != "arriving_drained") u_node1.u_mem.hold_write_responses(1_000_000);

    // The destination is 4 KB aligned, so each DATA packet is one burst.
    old = send(0, 0, bytes, 0, 48'h0009_0000_0000);

    case (when)
      "held": begin
        wait_beats(beats_start + beats_of(bytes), "responses held");
        u_node1.u_mem.hold_write_responses(RESPONSE_HOLD);
        repeat (RESPONSE_HOLD / 2) @(posedge clk);
        if (u_node1.u_mem.write_responses != responses_start)
          fail("a write response left during the hold");
        apb_write(1, REG_RCONN_RESET, 32'(0));
        reset_cycle = cycle;
        beats_at_reset = u_node1.u_mem.write_beats;
        $display("[%0d] RCONN_RESET with %0d write responses held", cycle,
                 u_node1.u_mem.responses_waiting());
        if (u_node1.u_mem.responses_waiting() != bursts)
          fail($sformatf("%0d write responses held at the reset, expected %0d",
                         u_node1.u_mem.responses_waiting(), bursts));
      end

      "after_b": begin
        wait_beats(beats_start + beats_of(bytes), "responses held");
        repeat (20) @(posedge clk);
        u_node1.u_mem.hold_write_responses(0);

        // The register write starts while the last response is shown, so its access phase is
        // the cycle after the handshake when BREADY is high. The memory model is sampled at the
        // falling edge, after its updates of the rising edge.
        do @(negedge clk);
        while (!(u_node1.u_mem.write_responses == responses_start + bursts - 1 &&
                 u_node1.u_mem.rsp_q.b_valid && u_node1.u_mem.b_queue.size() == 0) &&
               cycle < max_cycles);
        apb_write(1, REG_RCONN_RESET, 32'(0));
        reset_cycle = cycle;
        beats_at_reset = u_node1.u_mem.write_beats;
        @(negedge clk);
        response_cycle = u_node1.u_mem.last_response_cycle;
        $display("RCONN_RESET written at memory edge %0d, last write response at edge %0d",
                 u_node1.u_mem.cycle - 1, response_cycle);
        if (u_node1.u_mem.write_responses != responses_start + bursts)
          fail("the last write response was not back before the reset");
      end

      default: begin
        // Reads at the sender stall after a few DATA packets, the receiver's writes drain, and
        // the reset lands between two DATA packets of the message.
        while (u_node0.u_mem.read_bursts < reads_start + ARRIVING_BEFORE_STALL &&
               cycle < max_cycles)
          @(posedge clk);
        u_node0.u_mem.ready_percent = 0;
        begin
          longint unsigned quiet_since;
          longint unsigned seen;
          quiet_since = cycle;
          seen = u_node1.u_mem.write_beats;
          while (cycle - quiet_since < QUIET_CYCLES || u_node1.u_mem.aw_queue.size() != 0 ||
                 u_node1.u_mem.w_queue.size() != 0 ||
                 (when == "arriving_drained" && !u_node1.u_mem.idle())) begin
            @(posedge clk);
            if (u_node1.u_mem.write_beats != seen) begin
              seen = u_node1.u_mem.write_beats;
              quiet_since = cycle;
            end
          end
        end
        beats_at_reset = u_node1.u_mem.write_beats;
        $display("[%0d] %0d of %0d DATA reads issued, %0d of %0d beats written before the reset",
                 cycle, u_node0.u_mem.read_bursts - reads_start, bursts,
                 beats_at_reset - beats_start, beats_of(bytes));
        if (beats_at_reset == beats_start || beats_at_reset - beats_start >= beats_of(bytes))
          fail("the reset does not fall while DATA is still arriving");
        apb_write(1, REG_RCONN_RESET, 32'(0));
        reset_cycle = cycle;
        old.free = 1;  // its outcome is checked below
        if (u_node1.u_mem.write_beats != beats_at_reset)
          fail("a write was issued during the reset's register access");
        u_node0.u_mem.ready_percent = 100;

        // The rest of the DATA reaches node 1 while the closed entry waits for its writes
        if (when == "arriving") begin
          while (!all_delivered(old) && cycle - reset_cycle < 20000) @(posedge clk);
          repeat (200) @(posedge clk);
          if (u_node1.u_mem.write_responses != responses_start)
            fail("a write response left during the hold");
          $display("[%0d] write responses released, %0d held", cycle,
                   u_node1.u_mem.responses_waiting());
          u_node1.u_mem.hold_write_responses(0);
        end
      end
    endcase

    // The old message ends
    wait_send_done(old, 4 * msg_timeout + 20000);
    repeat (500) @(posedge clk);
    if (arriving) begin
      if (!all_delivered(old))
        fail($sformatf("the DATA of closed %s did not all reach node 1", old.name()));
      if (old.send_done && old.send_status != ST_TIMEOUT)
        fail($sformatf("closed %s ended at the sender with %s, expected TIMEOUT", old.name(),
                       old.send_status.name()));
      if (old.recv_done) fail($sformatf("closed %s has a receive completion", old.name()));
      if (old.response_seen) fail($sformatf("closed %s was answered", old.name()));
      if (u_node1.u_mem.write_beats != beats_at_reset)
        fail($sformatf("%0d write beats after the reset for closed %s",
                       u_node1.u_mem.write_beats - beats_at_reset, old.name()));
    end else begin
      if (!old.recv_done) fail($sformatf("complete %s has no receive completion", old.name()));
      if (old.send_done && old.send_status != ST_OK)
        fail($sformatf("complete %s ended at the sender with %s", old.name(),
                       old.send_status.name()));
      if (u_node1.u_mem.write_beats != beats_at_reset)
        fail($sformatf("%0d write beats after the reset, the old message had issued all its own",
                       u_node1.u_mem.write_beats - beats_at_reset));
    end
    if (!old.rendezvous) fail($sformatf("%s was not sent by rendezvous", old.name()));
    $display("[%0d] old message: send %s, receive %s, %0d cycles after the reset", cycle,
             old.send_done ? old.send_status.name() : "none",
             old.recv_done ? old.recv_status.name() : "none", cycle - reset_cycle);

    // New generation. Nothing of the old message may appear, so node 1 writes the new
    // messages' beats and no others.
    beats_at_reset = u_node1.u_mem.write_beats;
    restart_connection(new_beats);
    if (u_node1.u_mem.write_beats - beats_at_reset != new_beats)
      fail($sformatf("node 1 wrote %0d beats after the restart, its new messages have %0d",
                     u_node1.u_mem.write_beats - beats_at_reset, new_beats));
    if (arriving && old.recv_done)
      fail($sformatf("closed %s completed after the restart", old.name()));
  endtask

  // RECEIVE CONNECTION RESET OF EAGER TRAFFIC
  // Node 0 streams eager messages on connection 0 to node 1, beside traffic on connection 1 both
  // ways and on connection 0 from node 1. In mid-run node 1 disables receive connection 0,
  // changes its generation, resets and enables it again. The old messages then end in one of two
  // ways: complete, with receive completion and ACK, or closed, with neither and TIMEOUT at the
  // sender once it resets its own end. A message whose write responses were all back before the
  // disabling write must be complete, and one with a packet still to leave node 0 after that write
  // must be closed. Then both ends carry new messages numbered from zero.
  //
  // Both kinds must be there at the reset. In free traffic a message whose writes are back has
  // its ACK at node 0 a few tens of cycles later, so node 1's completion port is held first. Its
  // releases, and with them its ACKs, stop once the completion queue is full, while node 0 goes
  // on sending. Node 0's reads are then stopped, which keeps the packets not yet read at node 0,
  // and the reset waits until node 1 has written and been answered for everything that arrived.
  localparam int unsigned EAGER_ACK_HOLD = 150;  // cycles of sending with node 1's ACKs held
  bit conn_pushing[NUM_NODES][2];

  task automatic conn_traffic(input int n, input int conn, input int unsigned count,
                              input int unsigned most_bytes);
    int unsigned sent;
    sent = 0;
    while (sent < count && conn_pushing[n][conn] && total_errors() <= 100) begin
      if (outstanding(n, conn) >= window || commands_waiting(n) > 4) begin
        @(posedge clk);
        continue;
      end
      void'(send(n, conn, $urandom_range(most_bytes, 1)));
      sent++;
      repeat ($urandom_range(6, 0)) @(posedge clk);
    end
  endtask

  task automatic test_rconn_reset_eager();
    logic [GEN_W-1:0] next_generation;
    ck_ref_msg        old[$];
    longint unsigned  disable_edge;
    longint unsigned  start;
    int unsigned      must_complete;
    int unsigned      must_close;
    logic [31:0]      status;
    next_generation = generation + 1'b1;
    u_node1.u_mem.log_responses = 1;
    apb_write(1, IRQ_ENABLE_OFFSET, '0);
    clear_irq(1);
    for (int n = 0; n < NUM_NODES; n++) for (int c = 0; c < 2; c++) conn_pushing[n][c] = 1;
    fork
      conn_traffic(0, 0, 100000, 2048);
      conn_traffic(0, 1, 100000, 600);
      conn_traffic(1, 0, 100000, 600);
      conn_traffic(1, 1, 100000, 600);
      begin
        repeat (3000 + $urandom_range(500, 0)) @(posedge clk);

        // Node 0 stops offering new messages on connection 0, so every old one can be issued
        // within its window before the sender's reset below
        conn_pushing[0][0] = 0;
        u_node1.u_cmd.hold_ready_low = 1;
        repeat (EAGER_ACK_HOLD) @(posedge clk);
        u_node0.u_mem.ready_percent = 0;

        // One more message is offered while node 0's memory is stopped, so at least one old
        // message has its packets leave after the reset, whatever sizes the traffic drew
        void'(send(0, 0, 2048));
        begin
          longint unsigned quiet_since;
          longint unsigned seen;
          quiet_since = cycle;
          seen = u_node1.u_mem.write_beats;
          while ((cycle - quiet_since < QUIET_CYCLES || !u_node1.u_mem.idle()) &&
                 cycle < max_cycles) begin
            @(posedge clk);
            if (u_node1.u_mem.write_beats != seen) begin
              seen = u_node1.u_mem.write_beats;
              quiet_since = cycle;
            end
          end
        end
        apb_write(1, REG_RCONN_SRC, 32'(peer_of(1, 0)));
        disable_edge = cycle;
        foreach (model.messages[k]) begin
          ck_ref_msg m;
          m = model.messages[k];
          if (m.src != 0 || m.sconn != 0 || m.bad || m.send_done) continue;
          m.close_ok = 1;
          old.push_back(m);
        end
        apb_write(1, REG_RCONN_CFG, {18'd0, 6'(0), 4'd0, next_generation});
        apb_write(1, REG_RCONN_RESET, 32'd0);
        apb_write(1, REG_RCONN_SRC, 32'h8000_0000 | 32'(peer_of(1, 0)));
        model.set_rconn(1, 0, peer_of(1, 0), 0, next_generation);
        $display("[%0d] receive connection 0 of node 1 disabled at edge %0d and reset, %0d messages open",
                 cycle, disable_edge, old.size());
        u_node0.u_mem.ready_percent = 100;
        u_node1.u_cmd.hold_ready_low = 0;

        // Every old message leaves node 0, and the answers to the complete ones come back
        start = cycle;
        foreach (old[k]) begin
          while (!(old[k].accepted && old[k].packet_seen[old[k].packets-1]) &&
                 cycle - start < 20000)
            @(posedge clk);
          if (!old[k].packet_seen[old[k].packets-1])
            fail($sformatf("%s never left node 0", old[k].name()));
        end
        repeat (2000) @(posedge clk);
        foreach (old[k]) begin
          if (old[k].recv_done && !old[k].send_done)
            fail($sformatf("%s completed at node 1 and is still unanswered at node 0", old[k].name()));
        end

        // The sender's end, with a new generation
        apb_write(0, REG_SCONN_DST, 32'(peer_of(0, 0)));
        apb_write(0, REG_SCONN_CFG, {12'd0, next_generation, 3'd0, 5'(window), 2'd0, 6'd0});
        apb_write(0, REG_SCONN_DST, 32'h8000_0000 | 32'(peer_of(0, 0)));
        model.set_sconn(0, 0, peer_of(0, 0), 0, next_generation);
        model.reset_sconn(0, 0);
        apb_write(0, REG_SCONN_RESET, 32'd0);
        conn_pushing[0][0] = 1;
        conn_traffic(0, 0, 20, 2048);
        repeat (2000) @(posedge clk);
        for (int n = 0; n < NUM_NODES; n++) for (int c = 0; c < 2; c++) conn_pushing[n][c] = 0;
      end
    join
    wait_finished(60000);

    must_complete = 0;
    must_close = 0;
    foreach (old[k]) begin
      longint unsigned answered;
      string           outcome;
      ck_ref_msg       m;
      m = old[k];
      answered = u_node1.u_mem.responded_by(m.desc.remote_addr, m.desc.remote_addr + m.length());
      outcome = m.recv_done ? "complete" : "closed";
      if (answered != 0 && answered < disable_edge) begin
        must_complete++;
        if (!m.recv_done) fail($sformatf("%s had its write responses before the reset and was closed",
                                         m.name()));
      end
      if (m.last_header_cycle >= disable_edge) begin
        must_close++;
        if (m.recv_done)
          fail($sformatf("%s had a packet leave node 0 after the reset and still completed", m.name()));
      end
      if (m.recv_done && !(m.send_done && m.send_status == ST_OK))
        fail($sformatf("complete %s ended at the sender with %s", m.name(), m.send_status.name()));
      if (!m.recv_done && m.response_seen) fail($sformatf("closed %s was answered", m.name()));
      $display("%s: %s, last packet left at %0d, write responses back at %0d", m.name(), outcome,
               m.last_header_cycle, answered);
    end
    $display("%0d old messages, %0d had to complete and %0d had to be closed", old.size(),
             must_complete, must_close);
    if (must_complete == 0 || must_close == 0)
      fail("the reset did not fall between complete messages and messages still arriving");
    apb_read(1, REG_IRQ_STATUS, status);
    if (!status[IRQ_DROP_PKT]) fail($sformatf("node 1 IRQ_STATUS %h without drop_pkt", status));
    check_counter(1, NI_DROP_PKT, 1, 1000, "drop_pkt");
    check_counter(0, NI_DROP_PKT, 0, 0, "drop_pkt");
    for (int n = 0; n < NUM_NODES; n++) begin
      check_counter(n, NI_SEQ_GAP, 0, 0, "seq_gap");
      check_counter(n, NI_TX_TIMEOUT, 0, 0, "tx_timeout");
    end
  endtask

  // SEND CONNECTION RESET WITH COMMANDS QUEUED
  // Connection 0 of node 0 has a window of two, and node 1 holds its write responses, so two
  // messages are issued and six wait in their queue. Both ends are reset with a new generation.
  // The two issued messages end with TIMEOUT at once, uncounted, and complete at node 1 once its
  // writes are answered, their ACKs dropped at node 0. The queued commands are issued after the
  // reset with the new generation and numbers from zero, and complete after the old ones.
  localparam int unsigned QUEUED_WINDOW = 2;
  localparam int unsigned QUEUED_COMMANDS = 6;

  task automatic test_sconn_reset_queued();
    logic [GEN_W-1:0] next_generation;
    ck_ref_msg        issued[$];
    ck_ref_msg        queued[$];
    ck_ref_msg        later[$];
    longint unsigned  start;
    longint unsigned  reset_edge;
    int               peer;
    next_generation = generation + 1'b1;
    peer = peer_of(0, 0);
    apb_write(0, REG_SCONN_CFG, {12'd0, generation, 3'd0, 5'(QUEUED_WINDOW), 2'd0, 6'd0});
    u_node1.u_mem.hold_write_responses(1_000_000);
    for (int k = 0; k < int'(QUEUED_WINDOW + QUEUED_COMMANDS); k++) begin
      ck_ref_msg m;
      m = send(0, 0, 32 * $urandom_range(24, 1));
      if (k < int'(QUEUED_WINDOW)) issued.push_back(m);
      else queued.push_back(m);
    end
    start = cycle;
    foreach (issued[k]) begin
      while (!issued[k].packet_seen[issued[k].packets-1] && cycle - start < 5000) @(posedge clk);
    end
    foreach (queued[k]) begin
      while (!queued[k].accepted && cycle - start < 5000) @(posedge clk);
    end
    repeat (300) @(posedge clk);
    foreach (issued[k]) begin
      if (!issued[k].packet_seen[issued[k].packets-1])
        fail($sformatf("%s within the window was not sent", issued[k].name()));
      issued[k].timeout_ok = 1;
    end
    foreach (queued[k]) begin
      if (!queued[k].accepted) fail($sformatf("%s not taken into its queue", queued[k].name()));
      if (queued[k].first_header_cycle != 0)
        fail($sformatf("%s sent with the window full", queued[k].name()));
    end

    // Receive end first, then the send end with its queue still holding six commands
    apb_write(1, REG_RCONN_SRC, 32'(peer_of(1, 0)));
    apb_write(1, REG_RCONN_CFG, {18'd0, 6'(0), 4'd0, next_generation});
    apb_write(1, REG_RCONN_RESET, 32'd0);
    apb_write(1, REG_RCONN_SRC, 32'h8000_0000 | 32'(peer_of(1, 0)));
    model.set_rconn(1, 0, peer_of(1, 0), 0, next_generation);
    apb_write(0, REG_SCONN_DST, 32'(peer));
    apb_write(0, REG_SCONN_CFG, {12'd0, next_generation, 3'd0, 5'(QUEUED_WINDOW), 2'd0, 6'd0});
    apb_write(0, REG_SCONN_DST, 32'h8000_0000 | 32'(peer));
    model.set_sconn(0, 0, peer, 0, next_generation);
    model.reset_sconn(0, 0);
    model.renumber_queued(queued);
    apb_write(0, REG_SCONN_RESET, 32'd0);
    reset_edge = cycle;

    foreach (issued[k]) begin
      wait_send_completion(issued[k], 200);
      if (issued[k].send_done && issued[k].send_status != ST_TIMEOUT)
        fail($sformatf("%s issued before the reset ended with %s", issued[k].name(),
                       issued[k].send_status.name()));
      else if (issued[k].send_done)
        $display("[%0d] %s ended with TIMEOUT %0d cycles after the reset", cycle, issued[k].name(),
                 issued[k].send_cycle - reset_edge);
    end
    for (int k = 0; k < 3; k++) later.push_back(send(0, 0, 32 * $urandom_range(24, 1)));
    repeat (300) @(posedge clk);
    u_node1.u_mem.hold_write_responses(0);
    wait_finished(20000);

    foreach (queued[k]) begin
      if (queued[k].seq != k || queued[k].gen != next_generation)
        fail($sformatf("%s renumbered wrongly by the test", queued[k].name()));
      foreach (issued[j]) begin
        if (queued[k].send_done && issued[j].send_done && queued[k].send_cycle < issued[j].send_cycle)
          fail($sformatf("%s completed before %s, which was issued before the reset",
                         queued[k].name(), issued[j].name()));
      end
    end
    foreach (issued[k]) begin
      if (!issued[k].recv_done || issued[k].recv_status != ST_OK)
        fail($sformatf("%s has no OK receive completion at node 1", issued[k].name()));
    end
    check_counter(0, NI_TX_TIMEOUT, 0, 0, "tx_timeout");
    check_counter(0, NI_DROP_PKT, QUEUED_WINDOW, QUEUED_WINDOW, "drop_pkt");
    check_counter(1, NI_DROP_PKT, 0, 0, "drop_pkt");
    check_counter(1, NI_SEQ_GAP, 0, 0, "seq_gap");
  endtask

  // CONNECTION RESET AND THE FIRST CYCLE AFTER IT
  // A connection reset takes effect with its register write, whose access phase ends at the edge
  // where PREADY is high (no wait state on a write). The first cycle after the reset is the cycle
  // after that edge, and what it carries is first sampled at the next edge. The watch below
  // records, on node 0, the edge that completes the SCONN_RESET write and the first edge that
  // samples a command with the watched tag, and on node 1 the edge that completes the
  // RCONN_RESET write and the first edge that takes the watched message's first header from a
  // host output of the router.
  bit               fc_watch;
  logic [TAG_W-1:0] fc_tag;
  longint unsigned  fc_write_edge;
  longint unsigned  fc_offer_edge;
  bit               fc_offer_taken;  // the command was taken at the edge that first sampled it
  bit               rc_watch;
  logic [GEN_W-1:0] rc_gen;
  longint unsigned  rc_write_edge;
  longint unsigned  rc_offer_edge;  // first edge that samples the header offered
  longint unsigned  rc_take_edge;

  always @(posedge clk) begin
    if (fc_watch) begin
      if (u_node0.apb_req.psel && u_node0.apb_req.penable && u_node0.apb_req.pwrite &&
          u_node0.apb_req.paddr == REG_SCONN_RESET && u_node0.apb_rsp.pready === 1'b1)
        fc_write_edge = cycle;
      if (fc_offer_edge == 0 && u_node0.cmd_req.valid === 1'b1 &&
          u_node0.cmd_req.desc.tag == fc_tag) begin
        fc_offer_edge  = cycle;
        fc_offer_taken = u_node0.cmd_rsp.ready === 1'b1;
      end
    end
    if (rc_watch) begin
      if (u_node1.apb_req.psel && u_node1.apb_req.penable && u_node1.apb_req.pwrite &&
          u_node1.apb_req.paddr == REG_RCONN_RESET && u_node1.apb_rsp.pready === 1'b1)
        rc_write_edge = cycle;
      for (int p = int'(PORT_H0); p <= int'(PORT_H1); p++) begin
        ck_hdr_t hdr;
        hdr = ck_hdr_t'(u_node1.u_dut.out_flit[p].data[$bits(ck_hdr_t)-1:0]);
        if (u_node1.u_dut.out_valid[p] === 1'b1 && u_node1.u_dut.out_flit[p].head &&
            hdr.route.ptype == PT_EAGER_FIRST && hdr.conn == '0 && hdr.gen == rc_gen &&
            hdr.seq == '0) begin
          if (rc_offer_edge == 0) rc_offer_edge = cycle;
          if (rc_take_edge == 0 && u_node1.u_dut.out_ready[p] === 1'b1) rc_take_edge = cycle;
        end
      end
    end
  end

  // Receive connection 0 of node 1 moves to the next generation, disabled around the change where
  // disable_first is set and reset where reset_receiver is set.
  task automatic next_generation_at_receiver(input logic [GEN_W-1:0] gen, input bit disable_first,
                                             input bit reset_receiver);
    if (disable_first) apb_write(1, REG_RCONN_SRC, 32'(peer_of(1, 0)));
    apb_write(1, REG_RCONN_CFG, {18'd0, 6'(0), 4'd0, gen});
    if (reset_receiver) apb_write(1, REG_RCONN_RESET, 32'd0);
    if (disable_first) apb_write(1, REG_RCONN_SRC, 32'h8000_0000 | 32'(peer_of(1, 0)));
    model.set_rconn(1, 0, peer_of(1, 0), 0, gen);
  endtask

  // Send connection 0 of node 0 moves to the next generation, disabled around the change. The
  // model numbers its commands from zero again, and the SCONN_RESET write is the caller's.
  task automatic next_generation_at_sender(input logic [GEN_W-1:0] gen, input int unsigned win);
    apb_write(0, REG_SCONN_DST, 32'(peer_of(0, 0)));
    apb_write(0, REG_SCONN_CFG, {12'd0, gen, 3'd0, 5'(win), 2'd0, 6'd0});
    apb_write(0, REG_SCONN_DST, 32'h8000_0000 | 32'(peer_of(0, 0)));
    model.set_sconn(0, 0, peer_of(0, 0), 0, gen);
    model.reset_sconn(0, 0);
  endtask

  // Node 1's completion port is held and its completion queue filled with the receive
  // completions of short messages on connection 1, so that later messages complete at node 1
  // but are neither released nor answered, while ejection goes on (Protocol rules). Of six, at
  // least one must stay unanswered.
  localparam int unsigned FILLERS = 6;

  task automatic fill_completion_queue();
    ck_ref_msg       fill[$];
    longint unsigned start;
    int unsigned     answered;
    u_node1.u_cmd.hold_ready_low = 1;
    for (int k = 0; k < int'(FILLERS); k++) fill.push_back(send(0, 1, $urandom_range(64, 1)));
    start = cycle;
    foreach (fill[k]) begin
      while (!fill[k].packet_seen[0] && cycle - start < 5000) @(posedge clk);
    end
    repeat (300) @(posedge clk);
    answered = 0;
    foreach (fill[k]) answered += int'(fill[k].send_done);
    $display("[%0d] node 1 completion port held: %0d of %0d messages of connection 1 answered",
             cycle, answered, FILLERS);
    if (answered == FILLERS)
      fail("node 1 released every message with its completion port held");
  endtask

  // Old messages on connection 0 of node 0, with node 1's completion queue full so that none is
  // released and answered: win of them issued, the last one long, and queued more behind them
  // in the queue with the window full. With partial, node 0's reads stop once the long one's
  // first packet has left, so it still has packets to send. Returns once the issued messages
  // have sent what they can and the queued ones are taken.
  task automatic old_traffic(input int unsigned win, input int unsigned queued_count,
                             input bit partial, output ck_ref_msg issued[$],
                             output ck_ref_msg queued[$]);
    longint unsigned start;
    ck_ref_msg       long_msg;
    issued.delete();
    queued.delete();
    fill_completion_queue();
    for (int unsigned k = 0; k < win; k++) begin
      int unsigned bytes;
      bytes = k == win - 1 ? $urandom_range(8192, 4096) : $urandom_range(1200, 1);
      issued.push_back(send(0, 0, bytes));
    end
    for (int unsigned k = 0; k < queued_count; k++) begin
      queued.push_back(send(0, 0, $urandom_range(900, 1)));
    end
    long_msg = issued[win-1];
    start = cycle;
    if (partial) begin
      while (!long_msg.packet_seen[0] && cycle - start < 5000) @(posedge clk);
      u_node0.u_mem.ready_percent = 0;
    end else begin
      foreach (issued[k]) begin
        while (!issued[k].packet_seen[issued[k].packets-1] && cycle - start < 5000)
          @(posedge clk);
      end
    end
    while ((commands_waiting(0) != 0 || !queued_all_accepted(queued)) && cycle - start < 5000)
      @(posedge clk);
    if (cycle - start >= 5000) fail("old messages not under way after 5000 cycles");
    repeat (200) @(posedge clk);
    foreach (issued[k]) begin
      if (issued[k].first_header_cycle == 0)
        fail($sformatf("%s within the window was not sent", issued[k].name()));
      issued[k].timeout_ok = 1;
    end
    if (partial) begin
      long_msg.close_ok = 1;
      if (long_msg.packet_seen[long_msg.packets-1])
        fail($sformatf("%s sent all its packets with the reads stopped", long_msg.name()));
    end else if (!long_msg.packet_seen[long_msg.packets-1]) begin
      fail($sformatf("%s did not send all its packets", long_msg.name()));
    end
    foreach (queued[k]) begin
      if (!queued[k].accepted) fail($sformatf("%s not taken into its queue", queued[k].name()));
      if (queued[k].first_header_cycle != 0)
        fail($sformatf("%s sent with the window full", queued[k].name()));
    end
  endtask

  function automatic bit queued_all_accepted(input ck_ref_msg queued[$]);
    foreach (queued[k]) if (!queued[k].accepted) return 0;
    return 1;
  endfunction

  // SEND CONNECTION RESET WITH A COMMAND IN ITS FIRST CYCLE
  // Each round puts old messages in flight on connection 0 of node 0: issued and unanswered, the
  // last one long and in half the rounds still sending, and up to three commands queued behind
  // the full window. The receive end moves to the next generation and is reset, then the send
  // end, whose SCONN_RESET write is followed in the next cycle by a command on connection 0.
  // That command is issued after the reset: new generation, numbered after the renumbered queued
  // commands, OK at both ends, and completed after every old message. The old issued messages end
  // with TIMEOUT, those fully sent right after the reset and complete at node 1 once its
  // completion port takes records again, the one still sending after its last packet and closed
  // at node 1.
  localparam int unsigned FIRST_ROUNDS = 4;
  localparam int unsigned RIGHT_AFTER = 200;  // cycles for the TIMEOUT of a message fully sent

  task automatic sconn_first_round(input int unsigned round, input bit partial,
                                   input int unsigned queued_count, input int unsigned win,
                                   inout int unsigned offers, inout int unsigned taken);
    logic [GEN_W-1:0] next_gen;
    ck_ref_msg        issued[$];
    ck_ref_msg        queued[$];
    ck_ref_msg        first;
    ck_ref_msg        long_msg;
    longint unsigned  reset_edge;
    longint unsigned  start;
    next_gen = generation + 1'b1;
    apb_write(0, REG_SCONN_CFG, {12'd0, generation, 3'd0, 5'(win), 2'd0, 6'd0});
    old_traffic(win, queued_count, partial, issued, queued);
    long_msg = issued[win-1];
    $display("[%0d] round %0d: %0d old messages issued (the last %0d bytes, %0d of %0d packets sent), %0d queued",
             cycle, round, issued.size(), long_msg.length(), count_seen(long_msg),
             long_msg.packets, queued.size());

    next_generation_at_receiver(next_gen, 1, 1);
    next_generation_at_sender(next_gen, win);
    model.renumber_queued(queued);

    // The SCONN_RESET write, and the command pushed in its access phase, so that the command
    // port driver shows it from the edge that completes the write
    fc_write_edge = 0;
    fc_offer_edge = 0;
    fc_offer_taken = 0;
    fc_tag = '1;
    fc_watch = 1;
    fork
      apb_write(0, REG_SCONN_RESET, 32'd0);
      begin
        do @(negedge clk);
        while (!(u_node0.apb_req.psel && u_node0.apb_req.penable && u_node0.apb_req.pwrite &&
                 u_node0.apb_req.paddr == REG_SCONN_RESET));
        first = send(0, 0, $urandom_range(1500, 1));
        fc_tag = first.desc.tag;
      end
    join
    u_node0.u_mem.ready_percent = 100;
    start = cycle;
    while (!first.accepted && cycle - start < 2000) @(posedge clk);
    fc_watch = 0;
    reset_edge = fc_write_edge;
    if (fc_write_edge == 0 || fc_offer_edge != fc_write_edge + 1) begin
      fail($sformatf("round %0d: SCONN_RESET written at edge %0d, first command first sampled at edge %0d",
                     round, fc_write_edge, fc_offer_edge));
    end else begin
      offers++;
      if (fc_offer_taken) taken++;
    end
    $display("[%0d] round %0d: SCONN_RESET at edge %0d, first command sampled from edge %0d, taken at edge %0d",
             cycle, round, fc_write_edge, fc_offer_edge, first.accept_cycle);

    repeat (300) @(posedge clk);
    u_node1.u_cmd.hold_ready_low = 0;
    wait_finished(40000);

    // The old issued messages
    foreach (issued[k]) begin
      ck_ref_msg m;
      m = issued[k];
      if (!m.send_done || m.send_status != ST_TIMEOUT) begin
        fail($sformatf("%s issued before the reset ended with %s", m.name(),
                       m.send_done ? m.send_status.name() : "no completion"));
        continue;
      end
      if (m.send_cycle >= first.send_cycle)
        fail($sformatf("%s issued before the reset completed after %s", m.name(), first.name()));
      if (m == long_msg && partial) begin
        if (!m.packet_seen[m.packets-1])
          fail($sformatf("%s still sending at the reset did not send its last packet", m.name()));
        if (m.recv_done)
          fail($sformatf("%s still arriving at the receiver's reset has a receive completion",
                         m.name()));
      end else begin
        if (m.send_cycle > reset_edge + RIGHT_AFTER)
          fail($sformatf("%s fully sent before the reset ended %0d cycles after it", m.name(),
                         m.send_cycle - reset_edge));
        if (!m.recv_done || m.recv_status != ST_OK)
          fail($sformatf("%s complete at the receiver's reset has no OK receive completion",
                         m.name()));
      end
      $display("%s: send %s %0d cycles after the reset, receive %s", m.name(),
               m.send_status.name(), m.send_cycle - reset_edge,
               m.recv_done ? m.recv_status.name() : "none");
    end

    // The queued commands and the first command, issued after the reset
    foreach (queued[k]) begin
      if (queued[k].seq != k || queued[k].gen != next_gen)
        fail($sformatf("%s renumbered wrongly by the test", queued[k].name()));
    end
    if (first.seq != int'(queued_count) || first.gen != next_gen)
      fail($sformatf("%s expected at seq %0d of generation %0d", first.name(), queued_count,
                     next_gen));
    if (!first.send_done || first.send_status != ST_OK || !first.recv_done ||
        first.recv_status != ST_OK)
      fail($sformatf("%s offered in the first cycle after SCONN_RESET did not complete OK at both ends",
                     first.name()));
    foreach (queued[k]) begin
      if (queued[k].send_done && queued[k].send_cycle >= first.send_cycle)
        fail($sformatf("%s queued before the reset completed after %s", queued[k].name(),
                       first.name()));
    end
    $display("%s: seq %0d generation %0d, send %s, receive %s", first.name(), first.seq,
             first.gen, first.send_done ? first.send_status.name() : "none",
             first.recv_done ? first.recv_status.name() : "none");
    generation = next_gen;
  endtask

  function automatic int unsigned count_seen(input ck_ref_msg m);
    int unsigned count;
    count = 0;
    for (int k = 0; k < int'(m.packets); k++) count += int'(m.packet_seen[k]);
    return count;
  endfunction

  task automatic test_sconn_first_cycle();
    int unsigned offers;
    int unsigned taken;
    offers = 0;
    taken = 0;
    for (int unsigned round = 0; round < FIRST_ROUNDS; round++) begin
      sconn_first_round(round, round % 2 == 0, round == 0 ? 0 : $urandom_range(3, 1),
                        $urandom_range(4, 2), offers, taken);
    end
    $display("commands offered in the first cycle after SCONN_RESET: %0d of %0d rounds, %0d taken in that cycle",
             offers, FIRST_ROUNDS, taken);
    if (offers != FIRST_ROUNDS)
      fail($sformatf("%0d of %0d SCONN_RESET writes followed by a command in their first cycle",
                     offers, FIRST_ROUNDS));
    check_counter(0, NI_TX_TIMEOUT, 0, 0, "tx_timeout");
    check_counter(1, NI_SEQ_GAP, 0, 0, "seq_gap");
  endtask

  // RECEIVE CONNECTION RESET WITH A HEADER IN ITS FIRST CYCLE
  // A packet taken from a host output after the APB write to RCONN_RESET has completed is checked
  // after the reset (Connection reset), so the first header of a message numbered from zero that
  // is taken in the first cycle after the write must be accepted, however many old messages the
  // connection had taken. Each trial puts old messages of connection 0 in flight at node 1: some
  // complete and held behind node 1's full completion queue, the last one long and cut off at
  // node 0 by stopped reads. Node 1 moves the connection to the next generation and node 0 resets its end, then
  // node 0 sends a new message and node 1 writes RCONN_RESET so that its access phase ends in the
  // cycle before the new header is taken. The header's way from the command to node 1's host
  // output does not depend on the reset, so each trial moves the write by the error of the one
  // before. A header taken at or before the write's last edge may be checked on either side of
  // the reset, so that message may then also end closed, with TIMEOUT at the sender.
  localparam int unsigned RC_TRIALS = 10;
  localparam int unsigned RC_HITS = 3;
  localparam int unsigned RC_SEND_TIMEOUT = 6000;  // longer than any hold of a trial

  task automatic rconn_first_trial(input int unsigned trial, inout int offset, output int delta);
    logic [GEN_W-1:0] next_gen;
    ck_ref_msg        issued[$];
    ck_ref_msg        queued[$];
    ck_ref_msg        m;
    ck_ref_msg        long_msg;
    longint unsigned  start;
    next_gen = generation + 1'b1;
    old_traffic($urandom_range(3, 2), 0, 1, issued, queued);
    long_msg = issued[issued.size()-1];

    // Node 1 takes no more packets of the old generation, node 0 starts again, and the rest of
    // the long message leaves node 0 and is dropped at node 1.
    next_generation_at_receiver(next_gen, 0, 0);
    next_generation_at_sender(next_gen, window);
    apb_write(0, REG_SCONN_RESET, 32'd0);
    u_node0.u_mem.ready_percent = 100;
    start = cycle;
    while (!long_msg.packet_seen[long_msg.packets-1] && cycle - start < 5000) @(posedge clk);
    if (!long_msg.packet_seen[long_msg.packets-1])
      fail($sformatf("trial %0d: %s did not send its last packet after the reset", trial,
                     long_msg.name()));
    repeat (100) @(posedge clk);

    // The new message, and the reset written offset cycles later
    rc_gen = next_gen;
    rc_write_edge = 0;
    rc_offer_edge = 0;
    rc_take_edge = 0;
    rc_watch = 1;
    m = send(0, 0, $urandom_range(800, 1));
    repeat (offset) @(posedge clk);
    apb_write(1, REG_RCONN_RESET, 32'd0);
    start = cycle;
    while (rc_take_edge == 0 && cycle - start < 2000) @(posedge clk);
    rc_watch = 0;
    if (rc_take_edge == 0 || rc_write_edge == 0) begin
      fail($sformatf("trial %0d: RCONN_RESET at edge %0d, header of %s taken at edge %0d", trial,
                     rc_write_edge, m.name(), rc_take_edge));
      delta = 0;
      m.timeout_ok = 1;
      m.close_ok = 1;
    end else begin
      delta = int'(rc_take_edge) - int'(rc_write_edge);
      if (delta <= 0) begin
        m.timeout_ok = 1;
        m.close_ok = 1;
      end
    end
    $display("[%0d] trial %0d: RCONN_RESET written from %0d cycles after the command, completed at edge %0d, new header offered from edge %0d and taken at edge %0d (%0d after)",
             cycle, trial, offset, rc_write_edge, rc_offer_edge, rc_take_edge, delta);
    offset += delta - 1;
    if (offset < 0) offset = 0;

    repeat (300) @(posedge clk);
    u_node1.u_cmd.hold_ready_low = 0;
    wait_finished(4 * RC_SEND_TIMEOUT + 20000);

    // The old messages: those with all packets at node 1 complete there, the long one is
    // closed, and all end with TIMEOUT at node 0
    foreach (issued[k]) begin
      ck_ref_msg o;
      o = issued[k];
      if (!o.send_done || o.send_status != ST_TIMEOUT)
        fail($sformatf("%s ended at the sender with %s, expected TIMEOUT", o.name(),
                       o.send_done ? o.send_status.name() : "no completion"));
      if (o == long_msg) begin
        if (o.recv_done) fail($sformatf("%s cut off at the reset has a receive completion", o.name()));
      end else if (!o.recv_done || o.recv_status != ST_OK) begin
        fail($sformatf("%s complete at the reset has no OK receive completion", o.name()));
      end else if (m.recv_done && o.recv_cycle >= m.recv_cycle) begin
        fail($sformatf("%s of the old numbering completed after %s", o.name(), m.name()));
      end
      $display("%s: send %s, receive %s", o.name(), o.send_done ? o.send_status.name() : "none",
               o.recv_done ? o.recv_status.name() : "none");
    end
    if (delta >= 1) begin
      if (!m.send_done || m.send_status != ST_OK || !m.recv_done || m.recv_status != ST_OK)
        fail($sformatf("%s taken %0d cycles after RCONN_RESET did not complete OK at both ends",
                       m.name(), delta));
    end
    $display("%s: send %s, receive %s", m.name(), m.send_done ? m.send_status.name() : "none",
             m.recv_done ? m.recv_status.name() : "none");
    generation = next_gen;
  endtask

  task automatic test_rconn_first_cycle();
    int          offset;
    int          delta;
    int unsigned hits;
    int unsigned trial;
    apb_write(0, REG_MSG_TIMEOUT, 32'(RC_SEND_TIMEOUT));
    offset = 0;
    hits = 0;
    trial = 0;
    while (hits < RC_HITS && trial < RC_TRIALS) begin
      rconn_first_trial(trial, offset, delta);
      if (delta == 1) hits++;
      trial++;
    end
    $display("headers taken in the first cycle after RCONN_RESET: %0d in %0d trials", hits, trial);
    if (hits < RC_HITS)
      fail($sformatf("%0d of %0d trials took the new header in the first cycle after RCONN_RESET",
                     hits, RC_HITS));
    apb_write(0, REG_MSG_TIMEOUT, '0);
    check_counter(1, NI_SEQ_GAP, 0, 0, "seq_gap");
  endtask

  // The two tests share one dispatch row of the test case statement.
  task automatic test_conn_first_cycle(input string which);
    if (which == "sconn_first_cycle") test_sconn_first_cycle();
    else test_rconn_first_cycle();
  endtask
