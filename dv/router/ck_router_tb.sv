module ck_router_tb;
  import ck_pkg::*;
  import ck_router_tb_pkg::*;

  localparam int CLOCK_HALF = 5;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic bfm_rst_n;  // BFM view, leads rst_n by a half cycle
  ck_route_cfg_t route_cfg;
  logic [NUM_PORTS-1:0] in_valid;
  ck_flit_t [NUM_PORTS-1:0] in_flit;
  logic [NUM_PORTS-1:0] in_free_valid;
  ck_vc_t [NUM_PORTS-1:0] in_free_vc;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] in_occupancy;
  logic [NUM_PORTS-1:0] out_valid;
  ck_flit_t [NUM_PORTS-1:0] out_flit;
  logic [NUM_PORTS-1:0] out_ready;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit;
  ck_router_evt_t [NUM_PORTS-1:0] evt;
  logic [NUM_PORTS-1:0] out_demand;
  logic [NUM_PORTS-1:0] in_empty;

  string test_name;
  bit traffic_stop;
  int seed;
  longint watchdog;
  int stall_cycles;
  localparam int STALL_LIMIT = 5000;  // far above the starvation bound of 2,221 cycles

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  ck_router u_router (
      .clk           (clk),
      .rst_n         (rst_n),
      .route_cfg     (route_cfg),
      .in_valid      (in_valid),
      .in_flit       (in_flit),
      .in_free_valid (in_free_valid),
      .in_free_vc    (in_free_vc),
      .in_occupancy  (in_occupancy),
      .out_valid     (out_valid),
      .out_flit      (out_flit),
      .out_ready     (out_ready),
      .out_credit    (out_credit),
      .out_restart   ('0),
      .out_load      ('0),
      .out_load_count('0),
      .port_clk_en   ('1),
      .alloc_clk_en  (1'b1),
      .out_demand    (out_demand),
      .in_empty      (in_empty),
      .evt           (evt)
  );

  // BFMS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    ck_router_src #(
        .PORT(port)
    ) u_src (
        .clk          (clk),
        .rst_n        (bfm_rst_n),
        .in_valid     (in_valid[port]),
        .in_flit      (in_flit[port]),
        .in_free_valid(in_free_valid[port]),
        .in_free_vc   (in_free_vc[port])
    );

    ck_router_sink #(
        .PORT(port)
    ) u_sink (
        .clk       (clk),
        .rst_n     (bfm_rst_n),
        .out_valid (out_valid[port]),
        .out_flit  (out_flit[port]),
        .out_ready (out_ready[port]),
        .out_credit(out_credit[port])
    );
  end

  // MONITORS
  int unsigned escape_entries[NUM_PORTS];

  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rst_n && evt[port].escape_entry) escape_entries[port]++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_valid != '0) tb_error($sformatf("out_valid %b during reset", out_valid));
      if (in_free_valid != '0) tb_error($sformatf("in_free_valid %b during reset", in_free_valid));
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_valid[port] && !out_demand[port])
          tb_error($sformatf("output %0d holds a flit without out_demand", port));
        if (in_empty[port] && in_occupancy[port] != '0)
          tb_error($sformatf("input %0d reports empty with packets held", port));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        int held;
        held = 0;
        for (int vc = 0; vc < NUM_VCS; vc++) held += int'(in_occupancy[port][vc]);
        if (held > LINK_CREDITS)
          tb_error($sformatf("input %0d occupancy %0d above %0d", port, held, LINK_CREDITS));
      end
    end
    if (cycle > watchdog) begin
      $display("ERROR cycle %0d: watchdog expired, %0d packets in flight, %0d queued", cycle,
               in_flight.size(), queued_packets());
      $fatal(1, "TEST FAILED %s", test_name);
    end

    // No-progress watchdog
    if (!rst_n || out_valid != '0 || in_flight.size() == 0) stall_cycles = 0;
    else stall_cycles++;
    if (stall_cycles > STALL_LIMIT) begin
      $display("ERROR cycle %0d: no flit left any output for %0d cycles, %0d packets in flight",
               cycle, STALL_LIMIT, in_flight.size());
      $fatal(1, "TEST FAILED %s", test_name);
    end
  end

  // BASIC TASKS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset the router and every model, with the route configuration applied during reset.
  task automatic apply_reset(input ck_route_cfg_t cfg, input int length = 4);
    @(posedge clk);
    rst_n <= 1'b0;
    bfm_rst_n <= 1'b0;
    wait_cycles(2);
    clear_state();
    rc = cfg;
    route_cfg <= cfg;
    wait_cycles(length);
    @(negedge clk);
    bfm_rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic ck_vc_t vc_of(input int cls, input ck_vc_kind_e kind);
    return ck_ref_vc(cls, kind);
  endfunction

  function automatic ck_router_pkt send(input int in_port, input int cls, input ck_vc_kind_e kind,
                                        input ck_xyz_t dst, input bit host, input int len,
                                        input int expect_port = -1, input int expect_vc = -1);
    ck_router_pkt pkt;
    pkt = new_pkt(in_port, vc_of(cls, kind), dst, host, len);
    pkt.expect_port = expect_port;
    pkt.expect_vc = expect_vc;
    return pkt;
  endfunction

  task automatic wait_delivered(input ck_router_pkt pkt, input int limit, input string what);
    for (int count = 0; count < limit && !pkt.delivered; count++) @(posedge clk);
    if (!pkt.delivered)
      tb_error($sformatf("%s: packet %0d not delivered within %0d cycles", what, pkt.id, limit));
  endtask

  // Wait for every queued packet to leave, then for the credits to settle, and check that the
  // router holds nothing.
  task automatic drain(input int limit = 20000);
    int count;
    int shown;
    for (int port = 0; port < NUM_PORTS; port++)
      for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[port][vc] = 1'b0;
    for (count = 0; count < limit && (in_flight.size() != 0 || queued_packets() != 0); count++)
      @(posedge clk);
    if (in_flight.size() != 0) begin
      tb_error($sformatf(
               "drain: %0d packets not delivered after %0d cycles", in_flight.size(), limit));
      shown = 0;
      foreach (in_flight[id]) begin
        if (shown++ < 10)
          $display(
              "  packet %0d input %0d vc %0d dst (%0d,%0d,%0d) h%0d len %0d sent %0d out %0d",
              id,
              in_flight[id].in_port,
              in_flight[id].in_vc,
              in_flight[id].hdr.route.dst.x,
              in_flight[id].hdr.route.dst.y,
              in_flight[id].hdr.route.dst.z,
              in_flight[id].hdr.route.dst_host,
              in_flight[id].len,
              in_flight[id].sent_cycle,
              in_flight[id].out_port
          );
      end
      return;
    end
    wait_cycles(100);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (src_count[port][vc] != 0)
          tb_error($sformatf(
                   "input %0d VC %0d: %0d slots never freed", port, vc, src_count[port][vc]));
        if (downstream[port][vc] != 0)
          tb_error($sformatf(
                   "output %0d VC %0d: %0d credits not returned", port, vc, downstream[port][vc]));
        if (in_occupancy[port][vc] != '0)
          tb_error($sformatf(
                   "input %0d VC %0d: occupancy %0d when empty", port, vc, in_occupancy[port][vc]));
      end
    end
    if (out_valid != '0) tb_error($sformatf("out_valid %b when empty", out_valid));
    if (in_empty != '1) tb_error($sformatf("in_empty %b when empty", in_empty));
    if (out_demand != '0) tb_error($sformatf("out_demand %b when empty", out_demand));
  endtask

  task automatic finish_test();
    $display("%s: %0d packets delivered, %0d escape entries, max header latency %0d", test_name,
             delivered_count, escape_count, max_latency);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED %s", test_name);
    end
  endtask

  // RANDOM TRAFFIC
  // A random packet that a correct upstream could send, or with realistic clear any packet that
  // does not turn back on its own link.
  function automatic ck_router_pkt random_pkt(input int adaptive_pct, input int escape_pct,
                                              input int poison_pct, input bit realistic,
                                              input int force_port = -1);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int in_port;
      int cls;
      ck_vc_kind_e kind;
      ck_xyz_t dst;
      bit host;
      int draw;
      int dor;
      in_port = force_port >= 0 ? force_port : $urandom_range(NUM_PORTS - 1);
      cls = $urandom_range(1);
      draw = $urandom_range(99);
      if (draw < escape_pct) kind = KIND_E;
      else if (draw < escape_pct + adaptive_pct) kind = $urandom_range(1) ? KIND_A1 : KIND_A0;
      else kind = (!is_host(in_port) && $urandom_range(1)) ? KIND_D1 : KIND_D0;
      dst  = random_node();
      host = $urandom_range(1);
      if ($urandom_range(4) == 0) dst = rc.here;
      dor = ck_ref_dor_port(rc, rc.here, dst, host);
      if (realistic) begin
        if (!arrival_possible(in_port, vc_of(cls, kind), dst, host)) continue;
      end else begin
        if (dor == in_port) continue;
        if (kind inside {KIND_A0, KIND_A1} && !is_host(
                in_port
            ) && ck_ref_productive(
                rc, rc.here, dst
            ) [in_port])
          continue;
      end
      return new_pkt(in_port, vc_of(cls, kind), dst, host, $urandom_range(MAX_PAYLOAD), poison_pct);
    end
    tb_error("no random packet found for this configuration");
    return null;
  endfunction

  task automatic random_traffic(input int packets, input int adaptive_pct, input int escape_pct,
                                input int poison_pct, input bit realistic,
                                input int max_queued = 48);
    for (int count = 0; count < packets && !traffic_stop; count++) begin
      ck_router_pkt pkt;
      while (queued_packets() >= max_queued) @(posedge clk);
      pkt = random_pkt(adaptive_pct, escape_pct, poison_pct, realistic);
      if ($urandom_range(3) == 0) @(posedge clk);
    end
  endtask

  function automatic ck_route_cfg_t random_cfg();
    ck_route_cfg_t cfg;
    int ring[3];
    for (int dim = 0; dim < 3; dim++)
    ring[dim] = $urandom_range(4) == 0 ? $urandom_range(3, 1) : $urandom_range(32, 2);
    cfg = make_cfg(
        ring[0],
        ring[1],
        ring[2],
        $urandom_range(
            ring[0] - 1
        ),
        $urandom_range(
            ring[1] - 1
        ),
        $urandom_range(
            ring[2] - 1)
    );
    for (int dim = 0; dim < 3; dim++) cfg.dateline[dim] = COORD_W'($urandom_range(ring[dim] - 1));
    return cfg;
  endfunction

  function automatic void set_traffic_controls(input int gap_pct, input int ready_pct,
                                               input int burst_pct, input int delay_min,
                                               input int delay_max);
    for (int port = 0; port < NUM_PORTS; port++) begin
      src_gap_pct[port] = gap_pct;
      sink_ready_pct[port] = ready_pct;
      sink_burst_pct[port] = burst_pct;
      sink_delay_min[port] = delay_min;
      sink_delay_max[port] = delay_max;
    end
  endfunction

  `include "ck_router_tests.svh"
  `include "ck_router_rule_tests.svh"

  // TEST SELECTION
  initial begin
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    bfm_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    bfm_rst_n = 1'b0;
    route_cfg = '0;
    cycle = 0;
    errors = 0;
    next_id = 1;
    watchdog = 200000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", watchdog));
    trace = $test$plusargs("trace");
    // Router assertions can be switched off to see the testbench checks past the first one.
    if ($test$plusargs("no_dut_assert")) $assertoff(0, u_router);
    void'($urandom(seed));
    default_controls();
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "latency": test_latency();
      "ties": test_ties();
      "two_node": test_two_node();
      "escape_drop": test_escape_drop();
      "adaptive_vc": test_adaptive_vc();
      "dateline_turn": test_dateline_turn();
      "eject": test_eject();
      "starvation": test_starvation();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "random": test_random();
      "throughput": test_throughput();
      "refcheck": test_refcheck();
      "second_bid": test_second_bid();
      "demand": test_demand();
      "far_hold": test_far_hold();
      "adapt_free": test_adapt_free();
      "adapt_room": test_adapt_room();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
