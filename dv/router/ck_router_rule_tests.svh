// SECOND-PACKET BIDS
// Included into ck_router_tb after the other tests.

// Output held by input J, sink of that output not ready, so J stays joined to it.
task automatic hold_output(input int holder, input int out_port, input ck_xyz_t dst,
                           input bit host, output ck_router_pkt long_pkt);
  sink_ready_pct[out_port] = 0;
  long_pkt = send(holder, 0, KIND_D0, dst, host, MAX_PAYLOAD, out_port);
  wait_cycles(30);
  if (!out_valid[out_port] || !out_flit[out_port].head)
    tb_error($sformatf("holding packet %0d not waiting at output %0d", long_pkt.id, out_port));
endtask

// One input VC holds head A for a held output P, then B for a free output Q (and C for P when
// same_output is set). B must leave while A waits, and C must never pass A.
task automatic second_bid_case(input int in_port, input int holder, input int cls,
                               input ck_vc_kind_e kind, input int p, input int q,
                               input bit same_output);
  ck_xyz_t to_p;
  ck_xyz_t to_q;
  bit host_p;
  bit host_q;
  ck_router_pkt long_pkt;
  ck_router_pkt head;
  ck_router_pkt second;
  ck_router_pkt behind;
  if (!dst_for_port(p, 1'b1, to_p, host_p) || !dst_for_port(q, 1'b1, to_q, host_q))
    tb_error("no destination for the second-bid case");
  hold_output(holder, p, to_p, host_p, long_pkt);
  head = send(in_port, cls, kind, to_p, host_p, 2, p);
  if (same_output) behind = send(in_port, cls, kind, to_p, host_p, 1, p);
  second = send(in_port, cls, kind, to_q, host_q, 2, q);
  if (!same_output) begin
    wait_delivered(second, 60, "second packet while its head waits on a held output");
    if (head.delivered)
      tb_error($sformatf("head %0d left output %0d while it was held", head.id, p));
  end else begin
    wait_cycles(60);
    if (behind.delivered || head.delivered)
      tb_error("a packet left an output held by another input");
  end
  sink_ready_pct[p] = 100;
  wait_delivered(head, 200, "head after its output was released");
  if (same_output) begin
    wait_delivered(behind, 200, "packet behind the head");
    wait_delivered(second, 200, "third packet");
  end
  drain();
endtask

task automatic test_second_bid();
  int cases;
  cases = 0;
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  for (int same = 0; same < 2; same++) begin
    // ordered request and response heads from a host input, X+ held by the other host input
    second_bid_case(PORT_H0, PORT_H1, 0, KIND_D0, PORT_XP, PORT_YP, same[0]);
    second_bid_case(PORT_H0, PORT_H1, 1, KIND_D0, PORT_XP, PORT_ZM, same[0]);
    // a packet continuing on D1 and on E from a link input
    second_bid_case(PORT_XM, PORT_H1, 0, KIND_D1, PORT_XP, PORT_YM, same[0]);
    second_bid_case(PORT_XM, PORT_H0, 1, KIND_E, PORT_XP, PORT_ZP, same[0]);
    // a head ejecting at H0 while a link input holds H0
    second_bid_case(PORT_YP, PORT_XM, 0, KIND_D0, PORT_H0, PORT_XP, same[0]);
    second_bid_case(PORT_YP, PORT_XM, 1, KIND_D0, PORT_H0, PORT_H1, same[0]);
    cases += 6;
  end
  $display("second_bid: %0d cases", cases);
endtask

// DEMAND OF A WAITING HEAD
// Output p gets no credit back and is filled, so the next packet for p waits at its input as a
// head. out_demand[p] must stay high while it waits, and no other output may show demand.
task automatic demand_case(input int in_port, input int cls, input int out_port, input int fill);
  ck_xyz_t dst;
  bit host;
  ck_router_pkt pkt;
  ck_router_pkt waiting;
  if (!dst_for_port(out_port, 1'b1, dst, host)) tb_error("no destination for the demand case");
  for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[out_port][vc] = 1'b1;
  for (int count = 0; count < fill; count++) begin
    pkt = send(count % 2 == 0 ? PORT_H0 : PORT_H1, cls, KIND_D0, dst, host, 1, out_port);
    wait_delivered(pkt, 200, "demand fill");
  end
  wait_cycles(20);
  waiting = send(in_port, cls, KIND_D0, dst, host, 2, out_port);
  wait_cycles(10);
  for (int count = 0; count < 100; count++) begin
    if (waiting.delivered) begin
      tb_error($sformatf("packet %0d left output %0d without a credit", waiting.id, out_port));
      break;
    end
    if (out_demand != NUM_PORTS'(1 << out_port)) begin
      tb_error($sformatf("out_demand %b while a head for output %0d waits", out_demand, out_port));
      break;
    end
    @(posedge clk);
  end
  drain();
  if (out_demand != '0) tb_error($sformatf("out_demand %b with the router empty", out_demand));
endtask

task automatic test_demand();
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  demand_case(PORT_XM, 0, PORT_XP, 1 + SHARED_POOL);
  demand_case(PORT_H1, 1, PORT_YM, 1 + SHARED_POOL);
  demand_case(PORT_ZP, 0, PORT_H0, EJECT_CREDITS);
  demand_case(PORT_XP, 1, PORT_H1, EJECT_CREDITS);
endtask

// RESERVATION WINDOW OF A BUSY INPUT
// Input A streams X to output P while its head Y waits for a credit of output Q. Y's credit
// returns while X has most of its flits left, so A may not hold Q. An idle input B then sends W
// to Q, which meets no other packet at its input or output and must leave at the zero-load
// latency, ahead of Y.
task automatic far_hold_case(input int in_port, input int idle_port, input int p, input int q);
  ck_xyz_t to_p;
  ck_xyz_t to_q;
  bit host_p;
  bit host_q;
  ck_router_pkt fill;
  ck_router_pkt head;
  ck_router_pkt stream;
  ck_router_pkt late;
  int latency;
  if (!dst_for_port(p, 1'b1, to_p, host_p) || !dst_for_port(q, 1'b1, to_q, host_q))
    tb_error("no destination for the reservation case");

  // Output Q has no credit left for class 1, one reserved credit for class 0 D0
  for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[q][vc] = 1'b1;
  for (int count = 0; count < 1 + SHARED_POOL; count++) begin
    fill = send(idle_port, 1, KIND_D0, to_q, host_q, 0, q);
    wait_delivered(fill, 200, "reservation fill");
  end
  wait_cycles(20);

  head = send(in_port, 1, KIND_D0, to_q, host_q, 2, q);
  wait_cycles(10);
  stream = send(in_port, 0, KIND_D0, to_p, host_p, MAX_PAYLOAD, p);
  sink_release[q][fill.out_vc] = 1;
  wait_cycles(4);
  late = send(idle_port, 0, KIND_D0, to_q, host_q, MAX_PAYLOAD, q);
  wait_delivered(late, 200, "packet of an idle input to a free output");
  wait_delivered(head, 200, "head behind the reservation window");

  latency = int'(late.out_cycle - late.sent_cycle);
  if (latency > 4)
    tb_error($sformatf("input %0d to free output %0d took %0d cycles", idle_port, q, latency));
  if (head.out_cycle < late.out_cycle)
    tb_error($sformatf("output %0d was held by input %0d far from its tail", q, in_port));
  drain();
endtask

task automatic test_far_hold();
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  far_hold_case(PORT_H0, PORT_H1, PORT_XP, PORT_YP);
  far_hold_case(PORT_XM, PORT_H0, PORT_YM, PORT_ZP);
  far_hold_case(PORT_H1, PORT_ZM, PORT_H0, PORT_XP);
endtask

// ADAPTIVE CHOICE BESIDE A JOINED OUTPUT
// An adaptive packet with productive ports X+ and Y+ arrives while one of them is joined to
// another input for a held packet. It must take the free port at the zero-load latency. Both
// adaptive kinds are sent, so the search order of the choice runs both ways.
task automatic adapt_free_case(input int busy_port, input int free_port, input ck_vc_kind_e kind);
  ck_xyz_t to_busy;
  ck_router_pkt long_pkt;
  ck_router_pkt pkt;
  int latency;
  to_busy = busy_port == int'(PORT_XP) ? make_xyz(5, 3, 3) : make_xyz(3, 5, 3);
  hold_output(PORT_H0, busy_port, to_busy, 1'b0, long_pkt);

  pkt = send(PORT_H1, 0, kind, make_xyz(5, 5, 3), 1'b0, 2, free_port);
  wait_delivered(pkt, 50, "adaptive packet beside a joined output");
  latency = int'(pkt.out_cycle - pkt.sent_cycle);
  if (latency > 4)
    tb_error($sformatf("adaptive packet to free output %0d took %0d cycles", free_port, latency));

  sink_ready_pct[busy_port] = 100;
  wait_delivered(long_pkt, 400, "holding packet");
  drain();
endtask

task automatic test_adapt_free();
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  adapt_free_case(PORT_XP, PORT_YP, KIND_A0);
  adapt_free_case(PORT_XP, PORT_YP, KIND_A1);
  adapt_free_case(PORT_YP, PORT_XP, KIND_A0);
  adapt_free_case(PORT_YP, PORT_XP, KIND_A1);
endtask

// ADAPTIVE CHOICE BY DOWNSTREAM ROOM
// Adaptive packets with productive ports X+ and Y+ are sent one at a time into an idle router,
// so both outputs are free and both keep adaptive credits. Neither output returns a credit
// until told. One port beats the other when the packets it has outstanding downstream, over all
// VCs, are at least two fewer. The expected port comes from the bench's own count of packets
// sent and not credited back; where neither port beats the other, either is accepted.
function automatic int outstanding(input int port);
  int total;
  total = 0;
  for (int vc = 0; vc < NUM_VCS; vc++) total += downstream[port][vc];
  return total;
endfunction

// Sends count adaptive packets to dst, each after the one before has left and the rank has
// settled, from both host inputs and on both adaptive kinds so that the port search runs both
// ways. Returns the number of packets that had a port to beat.
task automatic adapt_room_run(input ck_xyz_t dst, input int count, output int ranked);
  ranked = 0;
  for (int index = 0; index < count; index++) begin
    int x_owed;
    int y_owed;
    int expected;
    ck_router_pkt pkt;
    x_owed = outstanding(PORT_XP);
    y_owed = outstanding(PORT_YP);
    if (x_owed >= y_owed + 2) expected = PORT_YP;
    else if (y_owed >= x_owed + 2) expected = PORT_XP;
    else expected = -1;
    if (expected >= 0) ranked++;
    pkt = send(index % 2 == 0 ? PORT_H0 : PORT_H1, 0, (index / 2) % 2 == 0 ? KIND_A0 : KIND_A1,
               dst, 1'b0, 1);
    wait_delivered(pkt, 100, "adaptive packet ranked by downstream room");
    if (expected >= 0 && pkt.delivered && pkt.out_port != expected)
      tb_error($sformatf("adaptive packet %0d took output %0d with X+ owing %0d and Y+ %0d",
                         pkt.id, pkt.out_port, x_owed, y_owed));
    wait_cycles(6);
  end
endtask

task automatic test_adapt_room();
  ck_xyz_t both;
  ck_xyz_t to_x;
  ck_router_pkt fill;
  int ranked;
  int total_ranked;
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  both = make_xyz(5, 5, 3);
  to_x = make_xyz(5, 3, 3);
  total_ranked = 0;
  for (int vc = 0; vc < NUM_VCS; vc++) begin
    sink_hold[PORT_XP][vc] = 1'b1;
    sink_hold[PORT_YP][vc] = 1'b1;
  end

  // X+ owes D0's reservation and the whole pool, and keeps one credit on each adaptive VC.
  for (int count = 0; count < 1 + SHARED_POOL; count++) begin
    fill = send(count % 2 == 0 ? PORT_H0 : PORT_H1, 0, KIND_D0, to_x, 1'b0, 1, PORT_XP);
    wait_delivered(fill, 200, "ordered fill of X+");
  end
  wait_cycles(6);
  if (outstanding(PORT_XP) != 1 + SHARED_POOL)
    tb_error($sformatf("X+ owes %0d packets after the fill, expected %0d", outstanding(PORT_XP),
                       1 + SHARED_POOL));

  // While Y+ owes up to eight packets every packet must take Y+, the last at a margin of two.
  adapt_room_run(both, SHARED_POOL, ranked);
  total_ranked += ranked;
  if (ranked != SHARED_POOL)
    tb_error($sformatf("%0d of %0d packets met a rank while Y+ filled", ranked, SHARED_POOL));

  // X+ gets every credit back, so it owes nothing against Y+'s nine and must win until it owes
  // seven.
  sink_release[PORT_XP][vc_of(0, KIND_D0)] = 1 + SHARED_POOL;
  for (int count = 0; count < 200 && outstanding(PORT_XP) != 0; count++) @(posedge clk);
  if (outstanding(PORT_XP) != 0)
    tb_error($sformatf("X+ still owes %0d packets after its D0 credits were released",
                       outstanding(PORT_XP)));
  wait_cycles(6);
  adapt_room_run(both, SHARED_POOL - 1, ranked);
  total_ranked += ranked;
  if (ranked != SHARED_POOL - 1)
    tb_error($sformatf("%0d of %0d packets met a rank while X+ refilled", ranked,
                       SHARED_POOL - 1));
  $display("adapt_room: %0d packets sent where one port beat the other", total_ranked);
  drain();
endtask
