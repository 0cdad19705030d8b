  // ANSWERS ON A DISABLED CONNECTION
  // Node 0 sends one message on connection 0 and one on connection 1, both to node 1. While the
  // answer of connection 1 is on its way, SCONN_DST[1] at node 0 is written with its enable bit
  // clear, so the answer fails the connection check. An ACK is then dropped and counted as
  // drop_pkt, a CTS as cts_drop, and the message stays unanswered. The partner never answers it
  // again, so once the connection is enabled the message ends with the send timeout. A new
  // message on the connection is answered as usual, and connection 0 is the control.
  localparam int unsigned DISABLED_CONN = 1;
  localparam int unsigned SEND_TIMEOUT = 2000;  // MSG_TIMEOUT of node 0
  localparam int unsigned RECV_TIMEOUT = 1000;  // MSG_TIMEOUT of node 1 in the CTS test
  localparam int unsigned TIMEOUT_LATE = 66;  // send timeouts may be detected this late
  localparam int unsigned TIMEOUT_SLACK = 20;  // host port to link, and completion port
  localparam int unsigned DROP_SETTLE = 400;  // cycles from an answer's arrival to the reads
  localparam int unsigned ANSWER_LIMIT = 3000;  // cycles for an answer to reach node 0

  task automatic write_conn_enable(input int conn, input bit enable);
    apb_write(0, REG_SCONN_DST + 16'(8 * conn), {enable, 31'(peer_of(0, conn))});
  endtask

  task automatic read_ni(input int n, input int unsigned index, output logic [31:0] value);
    apb_read(n, REG_NI_CNT + 16'(4 * index), value);
  endtask

  // Cycle in which packet slot of m crossed its last link, or zero after limit cycles. The
  // monitors take a word at an edge, so the word's cycle is one less than at the next falling
  // edge.
  task automatic wait_arrival(input ck_ref_msg m, input int unsigned slot,
                              input longint unsigned limit, output longint unsigned when);
    longint unsigned start;
    start = cycle;
    when  = 0;
    while (m.delivered[slot] == 0 && cycle - start < limit) @(negedge clk);
    if (m.delivered[slot] != 0) when = cycle - 1;
  endtask

  // The dropped message must end with TIMEOUT, SEND_TIMEOUT after its last packet left, and only
  // after its connection was enabled again.
  task automatic check_send_timeout(input ck_ref_msg m, input longint unsigned enabled_at);
    longint unsigned due;
    wait_send_done(m, SEND_TIMEOUT + 2000);
    if (!m.send_done) finish_test();
    due = m.last_header_cycle + SEND_TIMEOUT;
    $display("[%0d] %s completed with %s in cycle %0d, %0d cycles after its last packet left",
             cycle, m.name(), m.send_status.name(), m.send_cycle,
             m.send_cycle - m.last_header_cycle);
    if (m.send_cycle <= enabled_at)
      fail($sformatf("%s completed before its connection was enabled again", m.name()));
    if (m.send_status != ST_TIMEOUT)
      fail($sformatf("%s completed with %s, expected TIMEOUT", m.name(), m.send_status.name()));
    else if (m.send_cycle + TIMEOUT_SLACK < due
             || m.send_cycle > due + TIMEOUT_LATE + TIMEOUT_SLACK)
      fail($sformatf("%s timed out %0d cycles after its last packet, MSG_TIMEOUT %0d", m.name(),
                     m.send_cycle - m.last_header_cycle, SEND_TIMEOUT));
  endtask

  task automatic check_node0_counts(input logic [31:0] drops, input logic [31:0] cts_drops,
                                    input logic [31:0] timeouts, input string when);
    logic [31:0] value;
    read_ni(0, NI_DROP_PKT, value);
    $display("[%0d] node 0 %s: drop_pkt %0d, expected %0d", cycle, when, value, drops);
    if (value != drops) fail($sformatf("node 0 %s: drop_pkt %0d, expected %0d", when, value, drops));
    read_ni(0, NI_CTS_DROP, value);
    if (value != cts_drops)
      fail($sformatf("node 0 %s: cts_drop %0d, expected %0d", when, value, cts_drops));
    read_ni(0, NI_TX_TIMEOUT, value);
    if (value != timeouts)
      fail($sformatf("node 0 %s: tx_timeout %0d, expected %0d", when, value, timeouts));
  endtask

  // Eager messages, whose ACKs wait for node 1's write responses
  task automatic test_disabled_ack();
    ck_ref_msg       control;
    ck_ref_msg       victim;
    ck_ref_msg       later;
    longint unsigned beats;
    longint unsigned disabled_at;
    longint unsigned arrived;
    longint unsigned enabled_at;
    apb_write(0, REG_MSG_TIMEOUT, 32'(SEND_TIMEOUT));
    check_node0_counts(0, 0, 0, "before the messages");

    // Both messages written at node 1 with their ACKs held
    u_node1.u_mem.hold_write_responses(100000);
    beats   = u_node1.u_mem.write_beats;
    control = send(0, 0, 256);
    victim  = send(0, DISABLED_CONN, 256);
    victim.timeout_ok = 1;
    wait_beats(beats + 16, "messages to node 1");
    repeat (20) @(posedge clk);
    if (control.response_seen || victim.response_seen)
      fail("an ACK left node 1 while its write responses were held");

    write_conn_enable(DISABLED_CONN, 0);
    disabled_at = cycle;
    u_node1.u_mem.hold_write_responses(0);
    wait_arrival(victim, victim.resp_slot(), ANSWER_LIMIT, arrived);
    if (arrived == 0) begin
      fail($sformatf("%s: no ACK reached node 0 within %0d cycles", victim.name(), ANSWER_LIMIT));
      finish_test();
    end
    $display("[%0d] SCONN_DST[%0d] disabled in cycle %0d, ACK of %s reached node 0 in cycle %0d",
             cycle, DISABLED_CONN, disabled_at, victim.name(), arrived);
    if (arrived <= disabled_at) fail("the ACK reached node 0 before the connection was disabled");

    // The ACK is dropped and the message stays unanswered
    repeat (DROP_SETTLE) @(posedge clk);
    check_node0_counts(1, 0, 0, "after the ACK on the disabled connection");
    if (victim.send_done)
      fail($sformatf("%s completed with %s while its connection was disabled", victim.name(),
                     victim.send_status.name()));
    if (!control.send_done || control.send_status != ST_OK)
      fail($sformatf("control %s not completed OK", control.name()));

    write_conn_enable(DISABLED_CONN, 1);
    enabled_at = cycle;
    later = send(0, DISABLED_CONN, 256);
    check_send_timeout(victim, enabled_at);
    wait_send_done(later, 3000);
    wait_finished(20000);
    check_node0_counts(1, 0, 1, "at the end");
    apb_write(0, REG_MSG_TIMEOUT, '0);
  endtask

  // Rendezvous messages. The connection is disabled after the RTS of connection 1 has left
  // node 0 and before its CTS leaves node 1, so the CTS is on its way throughout.
  task automatic test_disabled_cts();
    ck_ref_msg       control;
    ck_ref_msg       victim;
    ck_ref_msg       later;
    longint unsigned start;
    longint unsigned write_start;
    longint unsigned write_end;
    longint unsigned cts_left;
    longint unsigned arrived;
    longint unsigned enabled_at;
    logic [31:0]     value;
    enable_rendezvous();
    apb_write(0, REG_MSG_TIMEOUT, 32'(SEND_TIMEOUT));
    apb_write(1, REG_MSG_TIMEOUT, 32'(RECV_TIMEOUT));
    check_node0_counts(0, 0, 0, "before the messages");

    control = send(0, 0, 1024);
    victim  = send(0, DISABLED_CONN, 1024);
    // Checked here, because it ends with no DATA and a receive timeout
    victim.free = 1;
    start = cycle;
    write_start = 0;
    write_end = 0;
    cts_left = 0;
    fork
      begin
        while (victim.hops[victim.rts_slot()] == 0 && cycle - start < ANSWER_LIMIT)
          @(negedge clk);
        if (victim.hops[victim.rts_slot()] != 0) begin
          @(posedge clk);
          write_start = cycle;
          write_conn_enable(DISABLED_CONN, 0);
          write_end = cycle;
        end
      end
      begin
        while (victim.hops[victim.cts_slot()] == 0 && cycle - start < ANSWER_LIMIT)
          @(negedge clk);
        if (victim.hops[victim.cts_slot()] != 0) cts_left = cycle - 1;
      end
    join
    if (write_start == 0) begin
      fail($sformatf("%s: no RTS left node 0 within %0d cycles", victim.name(), ANSWER_LIMIT));
      finish_test();
    end
    if (cts_left == 0) begin
      fail($sformatf("%s: no CTS left node 1 within %0d cycles", victim.name(), ANSWER_LIMIT));
      finish_test();
    end
    wait_arrival(victim, victim.cts_slot(), ANSWER_LIMIT, arrived);
    $display("[%0d] RTS of %s left node 0 in cycle %0d, SCONN_DST[%0d] write from edge %0d to edge %0d, CTS left node 1 in cycle %0d and reached node 0 in cycle %0d",
             cycle, victim.name(), victim.first_header_cycle, DISABLED_CONN, write_start,
             write_end, cts_left, arrived);
    if (cts_left <= write_end)
      fail("the CTS left node 1 before the connection was disabled");

    // The CTS is dropped, and no DATA follows
    repeat (DROP_SETTLE) @(posedge clk);
    check_node0_counts(0, 1, 0, "after the CTS on the disabled connection");
    if (victim.send_done)
      fail($sformatf("%s completed with %s while its connection was disabled", victim.name(),
                     victim.send_status.name()));
    if (!control.send_done || control.send_status != ST_OK)
      fail($sformatf("control %s not completed OK", control.name()));

    write_conn_enable(DISABLED_CONN, 1);
    enabled_at = cycle;
    later = send(0, DISABLED_CONN, 1024);
    check_send_timeout(victim, enabled_at);
    for (int k = 0; k < int'(victim.packets); k++) begin
      if (victim.packet_seen[k])
        fail($sformatf("%s DATA packet %0d sent after a dropped CTS", victim.name(), k));
    end
    start = cycle;
    while (!victim.recv_done && cycle - start < 2 * RECV_TIMEOUT) @(posedge clk);
    if (!victim.recv_done || victim.recv_status != ST_TIMEOUT)
      fail($sformatf("%s: receive completion %0d with status %s, expected TIMEOUT", victim.name(),
                     victim.recv_done, victim.recv_done ? victim.recv_status.name() : "-"));
    if (victim.response_seen) fail($sformatf("%s answered after its receive timeout", victim.name()));
    wait_send_done(later, 3000);
    wait_finished(20000);
    check_node0_counts(0, 1, 1, "at the end");
    read_ni(1, NI_RX_TIMEOUT, value);
    if (value != 1) fail($sformatf("node 1 rx_timeout %0d, expected 1", value));
    for (int n = 0; n < NUM_NODES; n++) apb_write(n, REG_MSG_TIMEOUT, '0);
  endtask
