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
