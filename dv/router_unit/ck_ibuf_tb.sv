// Unit testbench of one input unit, with a random allocator and output backpressure.
module ck_ibuf_harness
  import ck_pkg::*;
#(
    parameter ck_port_e IN_PORT = PORT_XM,
    parameter int       SALT    = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output logic done,
    output int   errors,
    output int   packets_out,
    output int   min_latency
);

  `include "ck_ref_route.svh"

  localparam int SLOTS = 21;

  typedef struct {
    int                id;
    ck_vc_t            vc;
    int                len;
    ck_hdr_t           hdr;
    logic [FLIT_W-1:0] data[MAX_PKT_FLITS];
    logic              poison[MAX_PKT_FLITS];
    longint            in_cycle;
    ck_port_e          out_port;
    ck_vc_t            out_vc;
  } packet_t;

  // DUT SIGNALS
  ck_route_cfg_t                            route_cfg;
  logic                                     in_valid;
  ck_flit_t                                 in_flit;
  logic                                     free_valid;
  ck_vc_t                                   free_vc;
  logic          [  NUM_VCS-1:0][OCC_W-1:0] occupancy;
  ck_bid_t       [  NUM_VCS-1:0][      1:0] bid;
  logic                                     busy;
  logic                                     last;
  ck_grant_t                                grant;
  logic          [NUM_PORTS-1:0]            accept;
  logic                                     out_valid;
  ck_port_e                                 out_port;
  ck_flit_t                                 out_flit;

  ck_ibuf #(
      .IN_PORT(IN_PORT)
  ) u_dut (
      .clk       (clk),
      .free_clk  (clk),
      .clk_on    (1'b1),
      .rst_n     (rst_n),
      .route_cfg (route_cfg),
      .clk_en    (1'b1),
      .empty     (),
      .in_valid  (in_valid),
      .in_flit   (in_flit),
      .free_valid(free_valid),
      .free_vc   (free_vc),
      .occupancy (occupancy),
      .bid       (bid),
      .busy      (busy),
      .last      (last),
      .grant     (grant),
      .accept    (accept),
      .out_valid (out_valid),
      .out_port  (out_port),
      .out_flit  (out_flit)
  );

  // MODEL STATE
  packet_t queue[NUM_VCS][$];  // waiting for a grant, arrival order
  packet_t granted[$];  // granted, flits not yet all out
  bit taking;  // grant of the cycle before, still on its list
  int taking_vc;
  int taking_rank;
  int out_index;
  int held[NUM_VCS];  // packets from header to free
  int credits;  // packets sent and not yet freed
  int sent;
  int target;
  longint cycle;
  int gap_pct;
  int accept_pct;
  int grant_pct;
  int second_pct;
  bit directed;

  function automatic void fail(input string text);
    errors++;
    if (errors < 10) $display("%m cycle %0d: %s", cycle, text);
  endfunction

  // Legal output VCs as the route result describes them, for comparison with the reference.
  function automatic bit [NUM_PORTS-1:0][NUM_VCS-1:0] route_set(input ck_route_t route,
                                                                output bit [NUM_VCS-1:0] esc_two);
    bit [NUM_PORTS-1:0][NUM_VCS-1:0] set;
    set     = '0;
    esc_two = '0;
    if (route.eject || route.dor_kind inside {KIND_D0, KIND_D1}) begin
      set[route.dor_port][ck_vc(route.cls, route.dor_kind)] = 1'b1;
    end else begin
      for (int port = 0; port < int'(NUM_LINKS); port++) begin
        if (route.adapt_ports[port]) begin
          set[port][ck_vc(route.cls, KIND_A0)] = 1'b1;
          set[port][ck_vc(route.cls, KIND_A1)] = 1'b1;
        end
      end
      set[route.dor_port][ck_vc(route.cls, KIND_E)] = 1'b1;
      esc_two[ck_vc(route.cls, KIND_E)] = route.esc_enter;
    end
    return set;
  endfunction

  function automatic void check_route(input packet_t pkt, input ck_route_t route);
    bit [NUM_PORTS-1:0][NUM_VCS-1:0] got;
    bit [NUM_PORTS-1:0][NUM_VCS-1:0] want;
    bit [NUM_VCS-1:0] esc_two;
    got = route_set(route, esc_two);
    want = ck_ref_route_set(route_cfg, int'(IN_PORT), pkt.vc, pkt.hdr.route.dst,
                            pkt.hdr.route.dst_host);
    if (got != want)
      fail($sformatf("packet %0d vc %0d route set %h, reference %h", pkt.id, pkt.vc, got, want));
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
        int rule;
        if (!want[port][vc]) continue;
        rule = ck_ref_route_check(
            route_cfg,
            int'(IN_PORT),
            pkt.vc,
            pkt.hdr.route.dst,
            pkt.hdr.route.dst_host,
            port,
            ck_vc_t'(vc)
        );
        if (rule == CK_REF_ESC_TWO && !esc_two[vc] || rule == CK_REF_ESC_ONE && esc_two[vc])
          fail($sformatf("packet %0d escape rule at port %0d", pkt.id, port));
      end
    end
  endfunction

  function automatic ck_flit_t expected_flit(input packet_t pkt, input int index);
    ck_flit_t     flit;
    ck_hdr_flit_t hdr;
    ck_la_t       la;
    flit.head   = index == 0;
    flit.tail   = index == pkt.len;
    flit.poison = pkt.poison[index];
    flit.vc     = pkt.out_vc;
    hdr         = ck_hdr_flit_t'(pkt.data[index]);
    if (index == 0 && ck_ref_is_link(int'(pkt.out_port))) begin
      la = ck_ref_lookahead(
          route_cfg,
          ck_ref_neighbour(
              route_cfg, route_cfg.here, int'(pkt.out_port)
          ),
          pkt.hdr.route.dst,
          pkt.hdr.route.dst_host
      );
      hdr.hdr.route.la_port = la.port;
      hdr.hdr.route.la_prod = la.prod;
    end
    flit.data = hdr;
    return flit;
  endfunction

  // SETUP
  function automatic void pick_config();
    int sizes[7] = '{1, 2, 3, 4, 5, 8, 32};
    for (int dim = 0; dim < 3; dim++) begin
      int k;
      k                       = sizes[$urandom_range(6)];
      route_cfg.ring[dim]     = RING_W'(k);
      route_cfg.dateline[dim] = COORD_W'($urandom_range(k - 1));
    end
    if (route_cfg.ring[0] == 1) route_cfg.ring[0] = 2;
    route_cfg.here.x      = COORD_W'($urandom_range(int'(route_cfg.ring[0]) - 1));
    route_cfg.here.y      = COORD_W'($urandom_range(int'(route_cfg.ring[1]) - 1));
    route_cfg.here.z      = COORD_W'($urandom_range(int'(route_cfg.ring[2]) - 1));
    route_cfg.adaptive_en = 1'b1;
  endfunction

  function automatic packet_t new_packet(input int id);
    packet_t pkt;
    ck_la_t  la;
    pkt.id  = id;
    pkt.vc  = ck_vc_t'($urandom_range(NUM_VCS - 1));
    pkt.len = directed ? 0 : $urandom_range(MAX_PAYLOAD);
    for (int index = 0; index < MAX_PKT_FLITS; index++) begin
      pkt.data[index] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      pkt.poison[index] = $urandom_range(9) == 0;
    end
    pkt.hdr = ck_hdr_t'(pkt.data[0][LINK_REGION_LSB-1:0]);
    pkt.hdr.route.dst.x = COORD_W'($urandom_range(int'(route_cfg.ring[0]) - 1));
    pkt.hdr.route.dst.y = COORD_W'($urandom_range(int'(route_cfg.ring[1]) - 1));
    pkt.hdr.route.dst.z = COORD_W'($urandom_range(int'(route_cfg.ring[2]) - 1));
    if ($urandom_range(3) == 0) pkt.hdr.route.dst = route_cfg.here;
    la = ck_ref_lookahead(route_cfg, route_cfg.here, pkt.hdr.route.dst, pkt.hdr.route.dst_host);
    pkt.hdr.route.la_port = la.port;
    pkt.hdr.route.la_prod = la.prod;
    pkt.hdr.route.len = LEN_W'(pkt.len);
    pkt.data[0][LINK_REGION_LSB-1:0] = pkt.hdr;
    return pkt;
  endfunction

  // SOURCE
  packet_t sending;
  int      send_index;
  bit      in_packet;

  task automatic drive_source();
    in_valid = 1'b0;
    in_flit  = '0;
    if (!in_packet && sent < target && credits < SLOTS && $urandom_range(99) >= gap_pct) begin
      sending    = new_packet(sent);
      send_index = 0;
      in_packet  = 1'b1;
      sent++;
      credits++;
    end else if (in_packet && $urandom_range(99) < gap_pct) begin
      return;
    end
    if (!in_packet) return;
    in_valid       = 1'b1;
    in_flit.head   = send_index == 0;
    in_flit.tail   = send_index == sending.len;
    in_flit.poison = sending.poison[send_index];
    in_flit.vc     = sending.vc;
    in_flit.data   = sending.data[send_index];
    if (send_index == 0) sending.in_cycle = cycle;
  endtask

  // ALLOCATOR
  // Grants a random bid whenever the input is free next cycle. A second packet is granted only
  // to a port its head could not take, which is the allocator's ordering rule.
  task automatic drive_grant();
    int choices[$];
    grant = '0;
    if (busy && !last) return;
    if ($urandom_range(99) >= grant_pct) return;
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      if (bid[vc][0].valid && !(taking && vc == taking_vc)) choices.push_back(vc);
    end
    if (choices.size() == 0) return;
    begin
      int                                   vc;
      bit                                   second;
      ck_bid_t                              pick;
      bit      [NUM_PORTS-1:0][NUM_VCS-1:0] set;
      bit      [  NUM_VCS-1:0]              esc_two;
      int                                   options [$];
      vc     = choices[$urandom_range(choices.size()-1)];
      second = bid[vc][1].valid && $urandom_range(99) < second_pct;
      pick   = bid[vc][second];
      set    = route_set(pick.route, esc_two);
      for (int port = 0; port < int'(NUM_PORTS); port++) begin
        for (int out_vc = 0; out_vc < int'(NUM_VCS); out_vc++) begin
          if (!set[port][out_vc]) continue;
          if (second && (port == int'(bid[vc][0].route.dor_port) ||
                         (port < int'(NUM_LINKS) && bid[vc][0].route.adapt_ports[port])))
            continue;
          options.push_back(port * int'(NUM_VCS) + out_vc);
        end
      end
      if (options.size() == 0) return;
      begin
        int option;
        option         = options[$urandom_range(options.size()-1)];
        grant.valid    = 1'b1;
        grant.in_vc    = ck_vc_t'(vc);
        grant.second   = second;
        grant.out_port = ck_port_e'(option / int'(NUM_VCS));
        grant.out_vc   = ck_vc_t'(option % int'(NUM_VCS));
      end
    end
  endtask

  // CHECKS AT THE CLOCK EDGE
  // Compare first, then apply this edge's grant and arrival to the model, as the unit does.
  task automatic sample ();
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      for (int rank = 0; rank < 2; rank++) begin
        bit want;
        want = queue[vc].size() > rank;
        if (bid[vc][rank].valid !== want) begin
          fail($sformatf("vc %0d bid %0d valid %b, expected %b", vc, rank, bid[vc][rank].valid, want
               ));
        end else if (want) begin
          if (int'(bid[vc][rank].len) != queue[vc][rank].len)
            fail($sformatf("vc %0d bid %0d length %0d", vc, rank, bid[vc][rank].len));
          if (bid[vc][rank].route.cls != ck_vc_class(ck_vc_t'(vc)))
            fail($sformatf("vc %0d bid %0d class", vc, rank));
          check_route(queue[vc][rank], bid[vc][rank].route);
        end
      end
    end

    // Occupancy counts a packet until the cycle after its release pulse.
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      if (int'(occupancy[vc]) != held[vc])
        fail($sformatf("vc %0d occupancy %0d, expected %0d", vc, occupancy[vc], held[vc]));
    end

    if (out_valid) begin
      if (granted.size() == 0) begin
        fail("flit out with no packet granted");
      end else begin
        packet_t  pkt;
        ck_flit_t want;
        pkt  = granted[0];
        want = expected_flit(pkt, out_index);
        if (out_flit !== want) fail($sformatf("packet %0d flit %0d mismatch", pkt.id, out_index));
        if (out_port != pkt.out_port) fail($sformatf("packet %0d port %0d", pkt.id, out_port));
        if (out_index == 0) begin
          int latency;
          latency = int'(cycle - pkt.in_cycle);
          if (latency < min_latency) min_latency = latency;
        end
        if (out_index == pkt.len) begin
          if (!free_valid || free_vc != pkt.vc)
            fail($sformatf("packet %0d no slot release", pkt.id));
          else begin
            held[pkt.vc]--;
            credits--;
          end
          void'(granted.pop_front());
          out_index = 0;
          packets_out++;
        end else begin
          out_index++;
        end
      end
    end else if (free_valid) begin
      fail("slot released without a tail");
    end

    // A grant leaves the bids one cycle after it is made.
    if (taking) queue[taking_vc].delete(taking_rank);
    taking = 1'b0;
    if (grant.valid) begin
      int      rank;
      packet_t pkt;
      rank = int'(grant.second);
      if (queue[grant.in_vc].size() <= rank) begin
        fail("grant without a packet");
      end else begin
        pkt = queue[grant.in_vc][rank];
        taking      = 1'b1;
        taking_vc   = int'(grant.in_vc);
        taking_rank = rank;
        pkt.out_port = grant.out_port;
        pkt.out_vc   = grant.out_vc;
        granted.push_back(pkt);
      end
    end

    if (in_valid) begin
      if (in_flit.head) begin
        queue[in_flit.vc].push_back(sending);
        held[in_flit.vc]++;
      end
      send_index++;
      if (send_index > sending.len) in_packet = 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    done        = 1'b0;
    errors      = 0;
    packets_out = 0;
    min_latency = 1000;
    cycle       = 0;
    credits     = 0;
    sent        = 0;
    out_index   = 0;
    in_packet   = 1'b0;
    for (int vc = 0; vc < int'(NUM_VCS); vc++) held[vc] = 0;
    begin
      int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed * 1000 + SALT));
    end
    pick_config();
    in_valid = 1'b0;
    in_flit  = '0;
    grant    = '0;
    accept   = '0;

    wait (run);

    // Zero load: one header-only packet at a time, granted at once.
    directed   = 1'b1;
    gap_pct    = 0;
    accept_pct = 100;
    grant_pct  = 100;
    second_pct = 0;
    for (int round = 0; round < 20; round++) begin
      target = sent + 1;
      repeat (8) begin
        @(negedge clk);
        drive_source();
        accept = '1;
        #1;
        drive_grant();
        @(posedge clk);
        sample ();
        cycle++;
      end
    end
    if (min_latency != 3) fail($sformatf("zero-load latency to the crossbar %0d", min_latency));

    // Random traffic with gaps, backpressure and second-packet grants.
    directed = 1'b0;
    target   = sent + 3000;
    while (sent < target || credits > 0) begin
      if (cycle % 2000 == 0) begin
        gap_pct    = $urandom_range(60);
        accept_pct = 40 + $urandom_range(60);
        grant_pct  = 30 + $urandom_range(70);
        second_pct = $urandom_range(60);
      end
      @(negedge clk);
      drive_source();
      for (int port = 0; port < int'(NUM_PORTS); port++)
      accept[port] = $urandom_range(99) < accept_pct;
      #1;
      drive_grant();
      @(posedge clk);
      sample ();
      cycle++;
      if (cycle > 400000) begin
        fail("watchdog");
        break;
      end
    end

    @(negedge clk);
    in_valid = 1'b0;
    grant    = '0;
    repeat (3) @(posedge clk);
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      if (occupancy[vc] != 0 || queue[vc].size() != 0) fail($sformatf("vc %0d not empty", vc));
    end
    if (granted.size() != 0) fail("packets left granted");
    done = 1'b1;
  end

endmodule

module ck_ibuf_tb;
  import ck_pkg::*;

  localparam int NUM_HARNESS = 3;

  logic                   clk;
  logic                   rst_n;
  logic                   run;
  logic [NUM_HARNESS-1:0] done;
  int                     errors     [NUM_HARNESS];
  int                     packets_out[NUM_HARNESS];
  int                     min_latency[NUM_HARNESS];
  int                     seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  ck_ibuf_harness #(
      .IN_PORT(PORT_XM),
      .SALT   (11)
  ) u_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .done       (done[0]),
      .errors     (errors[0]),
      .packets_out(packets_out[0]),
      .min_latency(min_latency[0])
  );

  ck_ibuf_harness #(
      .IN_PORT(PORT_ZP),
      .SALT   (23)
  ) u_link_z (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .done       (done[1]),
      .errors     (errors[1]),
      .packets_out(packets_out[1]),
      .min_latency(min_latency[1])
  );

  ck_ibuf_harness #(
      .IN_PORT(PORT_H1),
      .SALT   (37)
  ) u_host (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .done       (done[2]),
      .errors     (errors[2]),
      .packets_out(packets_out[2]),
      .min_latency(min_latency[2])
  );

  initial begin
    int total;
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    run   = 1'b0;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run = 1'b1;
    fork
      wait (&done);
      begin
        repeat (500000) @(posedge clk);
        $display("watchdog: cycle limit reached");
      end
    join_any
    total = 0;
    for (int index = 0; index < NUM_HARNESS; index++) begin
      $display("harness %0d: %0d packets, %0d errors, zero-load latency to crossbar %0d", index,
               packets_out[index], errors[index], min_latency[index]);
      total += errors[index];
    end
    if (&done && total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
