// DIRECTED AND RANDOM TESTS
// Included into ck_router_tb. Expected ports and VCs of directed packets are worked out by hand
// from the routing rules, and every packet is also checked against the reference route model.

typedef struct {
  int in_port;
  ck_vc_kind_e kind;
  int x;
  int y;
  int z;
  bit host;
  int out_port;
  ck_vc_kind_e out_kind;
} turn_case_t;

function automatic int dim_coord(input ck_xyz_t node, input int dim);
  return ck_ref_coord(node, dim);
endfunction

function automatic ck_xyz_t with_coord(input ck_xyz_t node, input int dim, input int value);
  ck_xyz_t result;
  result = node;
  case (dim)
    0: result.x = ck_coord_t'(value);
    1: result.y = ck_coord_t'(value);
    default: result.z = ck_coord_t'(value);
  endcase
  return result;
endfunction

// ZERO-LOAD LATENCY
task automatic test_latency();
  ck_route_cfg_t cfg;
  int worst;
  int worst_in;
  int worst_out;
  cfg = make_cfg(8, 8, 8, 3, 3, 3);
  apply_reset(cfg);
  wait_cycles(10);
  worst = 0;
  worst_in = 0;
  worst_out = 0;
  for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      ck_vc_kind_e kinds[$];
      if (out_port == in_port) continue;
      kinds.push_back(KIND_D0);
      if (!is_host(in_port)) kinds.push_back(KIND_D1);
      kinds.push_back(is_host(in_port) ? KIND_A0 : KIND_A1);
      kinds.push_back(KIND_E);
      foreach (kinds[index]) begin
        for (int len = 0; len <= MAX_PAYLOAD; len += MAX_PAYLOAD) begin
          ck_router_pkt pkt;
          ck_xyz_t dst;
          bit host;
          int latency;
          if (!dst_for_port(out_port, 1'b1, dst, host)) tb_error("no destination");
          pkt = send(in_port, index % 2, kinds[index], dst, host, len, out_port);
          wait_delivered(pkt, 200, "latency");
          latency = int'(pkt.out_cycle - pkt.sent_cycle);
          if (latency > worst) begin
            worst = latency;
            worst_in = in_port;
            worst_out = out_port;
          end
          if (latency > 4)
            tb_error($sformatf(
                     "header latency %0d cycles from input %0d to output %0d on %s",
                     latency,
                     in_port,
                     out_port,
                     kinds[index].name()
                     ));
          wait_cycles(20);
        end
      end
    end
  end
  $display("zero-load header latency: worst %0d cycles (input %0d to output %0d), limit 4", worst,
           worst_in, worst_out);
  drain();
endtask

// DIMENSION-ORDER TIES
// In a ring of 4 an offset of 2 is a tie, which goes + from an even coordinate and - from an odd.
task automatic test_ties();
  int heres[4][3] = '{'{0, 1, 2}, '{1, 2, 3}, '{2, 3, 0}, '{3, 0, 1}};
  for (int which = 0; which < 4; which++) begin
    ck_route_cfg_t cfg;
    cfg = make_cfg(4, 4, 4, heres[which][0], heres[which][1], heres[which][2]);
    apply_reset(cfg);
    wait_cycles(4);
    for (int dim = 0; dim < 3; dim++) begin
      for (int offset = 1; offset < 4; offset++) begin
        ck_xyz_t dst;
        int here_coord;
        int port;
        int kind_expected;
        ck_router_pkt pkt;
        here_coord = dim_coord(cfg.here, dim);
        dst = with_coord(cfg.here, dim, (here_coord + offset) % 4);
        if (offset == 1) port = 2 * dim;
        else if (offset == 3) port = 2 * dim + 1;
        else port = 2 * dim + here_coord % 2;
        // dateline at k-1 = 3: a + hop leaving 3 or a - hop leaving 0 crosses
        kind_expected = ((port % 2 == 0 && here_coord == 3) || (port % 2 == 1 && here_coord == 0)) ? 1 : 0;
        pkt =
            send(PORT_H0, 0, KIND_D0, dst, 1'b0, $urandom_range(MAX_PAYLOAD), port, kind_expected);
        pkt = send(PORT_H1, 1, KIND_D0, dst, 1'b1, $urandom_range(MAX_PAYLOAD), port,
                   5 + kind_expected);
        pkt = send(PORT_H1, 1, KIND_E, dst, 1'b0, $urandom_range(MAX_PAYLOAD), port, 5 + KIND_E);
        pkt = send(PORT_H0, 0, KIND_A0, dst, 1'b0, $urandom_range(MAX_PAYLOAD));
        if (offset != 2) pkt.expect_port = port;
        // a packet from the far side of the ring continues in its direction
        if (offset != 2) begin
          int in_port;
          in_port = port ^ 1;
          pkt = send(in_port, 0, KIND_D0, dst, 1'b1, $urandom_range(MAX_PAYLOAD), port);
          pkt = send(in_port, 1, KIND_E, dst, 1'b1, $urandom_range(MAX_PAYLOAD), port, 5 + KIND_E);
        end
        drain();
      end
    end
  end
endtask

// TWO-NODE RING
// Rings of 2 with the dateline at 0: the + hop leaves 0 and the - hop leaves 1, so with the tie
// rule every dimension-order hop crosses.
task automatic test_two_node();
  int heres[4][2] = '{'{0, 0}, '{1, 0}, '{0, 1}, '{1, 1}};
  for (int which = 0; which < 4; which++) begin
    ck_route_cfg_t cfg;
    ck_xyz_t other_x;
    ck_xyz_t other_y;
    ck_xyz_t other_xy;
    int port_x;
    int port_y;
    ck_router_pkt pkt;
    cfg = make_cfg(2, 2, 1, heres[which][0], heres[which][1], 0);
    cfg.dateline = '0;
    apply_reset(cfg);
    wait_cycles(4);
    other_x  = with_coord(cfg.here, 0, 1 - heres[which][0]);
    other_y  = with_coord(cfg.here, 1, 1 - heres[which][1]);
    other_xy = with_coord(other_x, 1, 1 - heres[which][1]);
    port_x   = heres[which][0] % 2 == 0 ? PORT_XP : PORT_XM;
    port_y   = heres[which][1] % 2 == 0 ? PORT_YP : PORT_YM;
    for (int cls = 0; cls < 2; cls++) begin
      pkt = send(PORT_H0, cls, KIND_D0, other_x, 1'b0, 8, port_x, 5 * cls + KIND_D1);
      pkt = send(PORT_H1, cls, KIND_D0, other_y, 1'b1, 3, port_y, 5 * cls + KIND_D1);
      pkt = send(PORT_H0, cls, KIND_D0, other_xy, 1'b1, 0, port_x, 5 * cls + KIND_D1);
      // arrived on X after the dateline, turning into Y, which crosses again
      pkt = send(PORT_XP, cls, KIND_D1, other_y, 1'b0, 5, port_y, 5 * cls + KIND_D1);
      pkt = send(PORT_XM, cls, KIND_D1, other_y, 1'b0, 2, port_y, 5 * cls + KIND_D1);
      // arrived after the dateline, ejecting
      pkt = send(PORT_XM, cls, KIND_D1, cfg.here, 1'b1, 8, PORT_H1, 5 * cls + KIND_D0);
      pkt = send(PORT_YP, cls, KIND_D1, cfg.here, 1'b0, 1, PORT_H0, 5 * cls + KIND_D0);
      // escape from injection, and adaptive on either X link
      pkt = send(PORT_H1, cls, KIND_E, other_x, 1'b0, 4, port_x, 5 * cls + KIND_E);
      pkt = send(PORT_H0, cls, KIND_A1, other_x, 1'b0, 6);
      pkt = send(PORT_H1, cls, KIND_A0, other_xy, 1'b0, 7);
    end
    drain();
  end
endtask

// DATELINE TURNS
task automatic test_dateline_turn();
  ck_route_cfg_t cfg;
  // here (4,4,4), datelines X 3, Y 4, Z 0
  turn_case_t cases[$] = '{
      '{PORT_XM, KIND_D1, 6, 4, 4, 0, PORT_XP, KIND_D1},  // staying in X after the dateline
      '{PORT_XM, KIND_D0, 6, 4, 4, 0, PORT_XP, KIND_D0},
      '{PORT_XM, KIND_D1, 4, 6, 4, 0, PORT_YP, KIND_D1},  // turn onto a dateline hop
      '{PORT_XM, KIND_D1, 4, 2, 4, 0, PORT_YM, KIND_D0},  // turn returns to D0
      '{PORT_XM, KIND_D1, 4, 4, 6, 0, PORT_ZP, KIND_D0},
      '{PORT_XP, KIND_D1, 2, 4, 4, 0, PORT_XM, KIND_D1},  // - hop leaving D + 1
      '{PORT_XP, KIND_D0, 2, 4, 4, 0, PORT_XM, KIND_D1},
      '{PORT_XM, KIND_D1, 4, 4, 4, 1, PORT_H1, KIND_D0},  // ejection
      '{PORT_YM, KIND_D1, 4, 4, 2, 0, PORT_ZM, KIND_D0},
      '{PORT_H0, KIND_D0, 4, 6, 4, 0, PORT_YP, KIND_D1},  // injection onto a dateline hop
      '{PORT_H1, KIND_D0, 6, 4, 4, 1, PORT_XP, KIND_D0},
      '{PORT_YP, KIND_D0, 4, 2, 4, 0, PORT_YM, KIND_D0},
      '{PORT_YM, KIND_D1, 4, 6, 4, 0, PORT_YP, KIND_D1},
      '{PORT_YP, KIND_D1, 4, 2, 4, 0, PORT_YM, KIND_D1},
      '{PORT_ZM, KIND_D1, 4, 4, 4, 0, PORT_H0, KIND_D0}
  };
  cfg = make_cfg(8, 8, 8, 4, 4, 4);
  cfg.dateline[0] = 3;
  cfg.dateline[1] = 4;
  cfg.dateline[2] = 0;
  apply_reset(cfg);
  wait_cycles(4);
  for (int round = 0; round < 3; round++) begin
    foreach (cases[index]) begin
      for (int cls = 0; cls < 2; cls++) begin
        ck_router_pkt pkt;
        pkt = send(
            cases[index].in_port,
            cls,
            cases[index].kind,
            make_xyz(
                cases[index].x, cases[index].y, cases[index].z
            ),
            cases[index].host,
            $urandom_range(
                MAX_PAYLOAD
            ),
            cases[index].out_port,
            5 * cls + int'(cases[index].out_kind)
        );
      end
    end
    if (round == 0) drain();
  end
  drain();
endtask

// EJECTION
task automatic test_eject();
  ck_route_cfg_t cfg;
  ck_router_pkt held[$];
  int delivered;
  cfg = make_cfg(8, 8, 8, 2, 3, 4);
  apply_reset(cfg);
  wait_cycles(4);

  // every input VC kind and class to both host ports
  for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
    for (int cls = 0; cls < 2; cls++) begin
      for (int kind = 0; kind < VCS_PER_CLASS; kind++) begin
        ck_router_pkt pkt;
        bit host;
        if (is_host(in_port) && kind == KIND_D1) continue;
        host = $urandom_range(1);
        pkt = send(
            in_port,
            cls,
            ck_vc_kind_e'(kind),
            cfg.here,
            host,
            $urandom_range(
                MAX_PAYLOAD
            ),
            PORT_H0 + host,
            5 * cls
        );
      end
    end
  end
  drain();

  // host credits: four per class, none beyond while the interface returns nothing
  for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[PORT_H0][vc] = 1'b1;
  for (int count = 0; count < 7; count++)
    held.push_back(send(
                   count % 2 == 0 ? PORT_XP : PORT_YM, 0, KIND_D0, cfg.here, 1'b0, 2, PORT_H0, 0));
  wait_cycles(300);
  delivered = 0;
  foreach (held[index]) delivered += held[index].delivered;
  if (delivered != EJECT_CREDITS)
    tb_error(
        $sformatf(
        "H0 took %0d class 0 packets with %0d credits and none returned", delivered, EJECT_CREDITS
        ));

  // the response class keeps its own credits
  for (int count = 0; count < 4; count++) begin
    ck_router_pkt pkt;
    pkt = send(PORT_ZP, 1, KIND_A0, cfg.here, 1'b0, 1, PORT_H0, 5);
    wait_delivered(pkt, 100, "response ejection beside a blocked request class");
  end

  // one credit back lets exactly one more through
  sink_release[PORT_H0][0] = 1;
  wait_cycles(200);
  delivered = 0;
  foreach (held[index]) delivered += held[index].delivered;
  if (delivered != EJECT_CREDITS + 1)
    tb_error($sformatf(
             "H0 took %0d class 0 packets after one credit return, expected %0d",
             delivered,
             EJECT_CREDITS + 1
             ));
  drain();
endtask

// ESCAPE ENTRY
// Output X+ gets no credit back. Adaptive packets with X+ as their only productive port fill
// A0, A1 and the pool there, and the next adaptive packet must drop to E only while E is empty.
task automatic test_escape_drop();
  ck_route_cfg_t cfg;
  ck_xyz_t dst;
  ck_router_pkt fill[$];
  ck_router_pkt drop_first;
  ck_router_pkt drop_second;
  ck_router_pkt continuing;
  ck_router_pkt blocked;
  int unsigned entries_before;
  cfg = make_cfg(8, 8, 8, 3, 3, 3);
  apply_reset(cfg);
  wait_cycles(4);
  entries_before = escape_entries[PORT_XP];
  dst = make_xyz(5, 3, 3);
  for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[PORT_XP][vc] = 1'b1;

  // adaptive VCs and the pool full
  for (int count = 0; count < 2 + SHARED_POOL; count++)
    fill.push_back(send(
                   count % 2 == 0 ? PORT_H0 : PORT_H1,
                   0,
                   count % 3 == 0 ? KIND_A1 : KIND_A0,
                   dst,
                   1'b0,
                   1,
                   PORT_XP
                   ));
  foreach (fill[index]) begin
    wait_delivered(fill[index], 200, "adaptive fill");
    if (ck_ref_vc_kind(fill[index].out_vc) == KIND_E)
      tb_error($sformatf("packet %0d took E while adaptive credits were free", fill[index].id));
  end

  // E empty downstream: the drop is allowed
  drop_first = send(PORT_H0, 0, KIND_A0, dst, 1'b0, 3, PORT_XP, KIND_E);
  wait_delivered(drop_first, 100, "adaptive packet with two free escape credits");
  if (escape_entries[PORT_XP] != entries_before + 1)
    tb_error($sformatf("%0d escape entry events at X+ after the first drop, expected 1",
                       escape_entries[PORT_XP] - entries_before));

  // one free escape credit: no entry, but a packet already on the ring continues
  drop_second = send(PORT_H1, 0, KIND_A1, dst, 1'b0, 3, PORT_XP, KIND_E);
  wait_cycles(150);
  if (drop_second.delivered) tb_error("adaptive packet entered E with one free escape credit");
  continuing = send(PORT_XM, 0, KIND_E, dst, 1'b0, 8, PORT_XP, KIND_E);
  wait_delivered(continuing, 100, "escape packet continuing with one free credit");

  // no free escape credit: an escape packet continuing must wait as well
  blocked = send(PORT_XM, 0, KIND_E, dst, 1'b1, 2, PORT_XP, KIND_E);
  wait_cycles(150);
  if (blocked.delivered) tb_error("escape packet sent with no free escape credit");

  // one credit back: the continuing packet goes, the adaptive one still may not enter
  sink_release[PORT_XP][KIND_E] = 1;
  wait_delivered(blocked, 100, "escape packet after one credit return");
  wait_cycles(100);
  if (drop_second.delivered) tb_error("adaptive packet entered E with one free escape credit");

  // both escape credits back: the drop is allowed again
  sink_release[PORT_XP][KIND_E] = 2;
  wait_delivered(drop_second, 100, "adaptive packet after the escape VC emptied");

  // the two adaptive packets entered E, the two arriving on E did not
  if (escape_entries[PORT_XP] != entries_before + 2)
    tb_error($sformatf("%0d escape entry events at X+, expected 2",
                       escape_entries[PORT_XP] - entries_before));
  drain();
endtask

// ADAPTIVE VC CHOICE
// Output X+ gets no credit back. Ordered packets take D0's reservation and the whole pool, so
// each adaptive VC has only its reserved credit. An adaptive packet whose own kind is used up
// must take the other adaptive VC.
task automatic test_adaptive_vc();
  ck_xyz_t dst;
  ck_router_pkt fill[$];
  ck_router_pkt first;
  ck_router_pkt second;
  apply_reset(make_cfg(8, 8, 8, 3, 3, 3));
  wait_cycles(4);
  dst = make_xyz(5, 3, 3);
  for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[PORT_XP][vc] = 1'b1;
  for (int count = 0; count < 1 + SHARED_POOL; count++)
    fill.push_back(send(count % 2 == 0 ? PORT_H0 : PORT_H1, 0, KIND_D0, dst, 1'b0, 1, PORT_XP));
  foreach (fill[index]) wait_delivered(fill[index], 200, "ordered fill");
  first = send(PORT_H0, 0, KIND_A1, dst, 1'b0, 2, PORT_XP, KIND_A1);
  wait_delivered(first, 100, "adaptive packet on its own kind");
  second = send(PORT_H1, 0, KIND_A1, dst, 1'b0, 2, PORT_XP, KIND_A0);
  wait_delivered(second, 100, "adaptive packet on the other kind");
  drain();
endtask

// STARVATION
// Input X- streams maximum packets to X+ and holds one packet W for Z+, and input Y+ streams
// maximum packets to Z+, started four cycles later. W must still get Z+ within the bound.
task automatic test_starvation();
  ck_route_cfg_t cfg;
  ck_xyz_t to_p;
  ck_xyz_t to_q;
  ck_router_pkt wanted;
  int bound;
  int waited;
  cfg = make_cfg(8, 8, 8, 3, 3, 3);
  apply_reset(cfg);
  // The specification's starvation bound.
  if (!$value$plusargs("starve_bound=%d", bound)) bound = 2221;
  set_traffic_controls(0, 100, 0, 4, 8);
  wait_cycles(4);
  to_p = make_xyz(5, 3, 3);
  to_q = make_xyz(3, 3, 5);
  src_hold[PORT_XM] = 1'b1;
  src_hold[PORT_YP] = 1'b1;
  for (int count = 0; count < 60; count++) begin
    ck_router_pkt pkt;
    pkt = send(PORT_XM, 0, KIND_D0, to_p, 1'b0, MAX_PAYLOAD, PORT_XP);
    pkt = send(PORT_YP, 0, KIND_D0, to_q, 1'b0, MAX_PAYLOAD, PORT_ZP);
  end
  @(posedge clk);
  src_hold[PORT_XM] = 1'b0;
  wait_cycles(4);
  src_hold[PORT_YP] = 1'b0;
  wait_cycles(40);
  wanted = send(PORT_XM, 1, KIND_D0, to_q, 1'b0, MAX_PAYLOAD, PORT_ZP);
  wait_delivered(wanted, bound + 500, "starvation");
  waited = int'(wanted.out_cycle - wanted.sent_cycle);
  $display("starvation: W header waited %0d cycles from input to output, bound %0d", waited, bound);
  if (waited > bound)
    tb_error($sformatf("W waited %0d cycles, above the bound of %0d", waited, bound));
  drain();
endtask

// BACK-PRESSURE
task automatic test_backpressure();
  apply_reset(make_cfg(8, 8, 8, 3, 5, 1));
  set_traffic_controls(20, 55, 6, 10, 60);
  wait_cycles(4);
  random_traffic(1500, 30, 10, 5, 1'b1);
  drain(40000);
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset();
  ck_route_cfg_t cfg;
  ck_router_pkt first[$];
  longint release_cycle;
  cfg = make_cfg(6, 5, 4, 2, 1, 3);
  apply_reset(cfg);
  set_traffic_controls(10, 80, 3, 8, 40);
  wait_cycles(4);
  for (int round = 0; round < 3; round++) begin
    traffic_stop = 1'b0;
    fork
      random_traffic(100000, 30, 10, 3, 1'b1);
    join_none
    wait_cycles(600 + 97 * round);
    traffic_stop = 1'b1;
    @(posedge clk);

    // reset with packets inside and junk offered on some inputs
    rst_n <= 1'b0;
    bfm_rst_n <= 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) src_junk_in_reset[port] = (port + round) % 3 == 0;
    wait_cycles(2);
    disable fork;
    clear_state();
    wait_cycles(5 + round);

    // one packet on every input, offered in the first cycle out of reset
    for (int port = 0; port < NUM_PORTS; port++) first.push_back(random_pkt(30, 10, 0, 1'b1, port));
    for (int port = 0; port < NUM_PORTS; port++) src_gap_pct[port] = 0;
    @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) src_junk_in_reset[port] = 1'b0;
    bfm_rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    @(posedge clk);
    set_traffic_controls(10, 80, 3, 8, 40);
    foreach (first[index])
    if (first[index].sent_cycle != release_cycle)
      tb_error(
          $sformatf(
          "test bench did not offer packet %0d in the first cycle out of reset", first[index].id));
    foreach (first[index])
    wait_delivered(first[index], 2000, "packet offered in the first cycle out of reset");
    drain(40000);
    first.delete();
  end
  traffic_stop = 1'b0;
  random_traffic(400, 30, 10, 3, 1'b1);
  drain(40000);
endtask

// RANDOM
task automatic test_random();
  ck_route_cfg_t cfg;
  cfg = random_cfg();
  apply_reset(cfg);
  $display("rings %0d %0d %0d, here (%0d,%0d,%0d), datelines %0d %0d %0d", cfg.ring[0],
           cfg.ring[1], cfg.ring[2], cfg.here.x, cfg.here.y, cfg.here.z, cfg.dateline[0],
           cfg.dateline[1], cfg.dateline[2]);
  set_traffic_controls($urandom_range(30), $urandom_range(100, 50), $urandom_range(5), 4,
                       $urandom_range(60, 8));
  wait_cycles(4);
  random_traffic(2500, 30, 10, 3, 1'b1);
  drain(60000);
endtask

// THROUGHPUT
// The traffic mix is fixed by the specification's throughput measurement.
function automatic void throughput_fill();
  for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      ck_vc_kind_e kind;
      kind = ck_ref_vc_kind(ck_vc_t'(vc));
      if (kind == KIND_E || (is_host(in_port) && kind == KIND_D1)) continue;
      while (src_queue[in_port][vc].size() < 2) begin
        int out_port;
        ck_xyz_t dst;
        bit host;
        ck_router_pkt pkt;
        out_port = $urandom_range(NUM_PORTS - 2);
        if (out_port >= in_port) out_port++;
        if (!dst_for_port(out_port, kind inside {KIND_A0, KIND_A1}, dst, host))
          tb_error("no destination");
        pkt = new_pkt(in_port, ck_vc_t'(vc), dst, host, MAX_PAYLOAD);
        pkt.expect_port = out_port;
      end
    end
  end
endfunction

task automatic test_throughput();
  int  warmup;
  int  window;
  real worst;
  apply_reset(make_cfg(8, 8, 8, 7, 0, 4));
  set_traffic_controls(0, 100, 0, 20, 40);
  warmup = 2000;
  window = 20000;
  wait_cycles(4);
  for (int count = 0; count < warmup; count++) begin
    throughput_fill();
    @(posedge clk);
  end
  for (int port = 0; port < NUM_PORTS; port++) measured_flits[port] = 0;
  measuring = 1'b1;
  for (int count = 0; count < window; count++) begin
    throughput_fill();
    @(posedge clk);
  end
  measuring = 1'b0;
  worst = 1.0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    real share;
    share = real'(measured_flits[port]) / real'(window);
    $display("output %0d: accepted %0.1f %% of its bandwidth", port, 100.0 * share);
    if (share < worst) worst = share;
  end
  $display("throughput: minimum over outputs %0.1f %%, target 85 %%", 100.0 * worst);
  if (worst < 0.85)
    tb_error($sformatf("minimum output throughput %0.1f %% below 85 %%", 100.0 * worst));
  drain(60000);
endtask

// ROUTE MODEL AGAINST THE PACKAGE FUNCTIONS
// The reference route rules and the ck_pkg route functions were written apart, so they must agree
// on every lookahead, neighbour and dateline for random configurations.
task automatic test_refcheck();
  int mismatches;
  mismatches = 0;
  for (int trial = 0; trial < 20000; trial++) begin
    ck_route_cfg_t cfg;
    ck_xyz_t dst;
    bit host;
    ck_la_t expected;
    ck_la_t seen;
    cfg = random_cfg();
    rc = cfg;
    dst = random_node();
    host = $urandom_range(1);
    expected = ck_ref_lookahead(cfg, cfg.here, dst, host);
    seen = ck_route_la(cfg, cfg.here, dst, host);
    if (expected != seen && mismatches++ < 10)
      tb_error($sformatf(
               "rings %0d %0d %0d here (%0d,%0d,%0d) dst (%0d,%0d,%0d): ck_route_la port %0d prod %b, model %0d %b",
               cfg.ring[0],
               cfg.ring[1],
               cfg.ring[2],
               cfg.here.x,
               cfg.here.y,
               cfg.here.z,
               dst.x,
               dst.y,
               dst.z,
               seen.port,
               seen.prod,
               expected.port,
               expected.prod
               ));
    for (int port = 0; port < NUM_LINKS; port++) begin
      if (cfg.ring[port/2] < 2) continue;
      if (ck_neighbour(
              cfg, cfg.here, ck_port_e'(port)
          ) != ck_ref_neighbour(
              cfg, cfg.here, port
          ) &&
          mismatches++
          < 10)
        tb_error($sformatf("neighbour through port %0d differs", port));
      if (ck_crosses_dateline(
              cfg, cfg.here, ck_port_e'(port)
          ) != ck_ref_crosses(
              cfg, cfg.here, port
          ) &&
          mismatches++
          < 10)
        tb_error($sformatf(
                 "dateline crossing through port %0d differs (ring %0d, here %0d, dateline %0d)",
                 port,
                 cfg.ring[port/2],
                 ck_ref_coord(
                     cfg.here, port / 2
                 ),
                 cfg.dateline[port/2]
                 ));
    end
  end
  $display("refcheck: %0d mismatches in 20000 configurations", mismatches);
endtask
