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
