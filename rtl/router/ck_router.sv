// Router core: eight input units, allocators, crossbar and eight output units.
module ck_router
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input ck_route_cfg_t route_cfg,
    // INPUTS
    input logic [NUM_PORTS-1:0] in_valid,
    input ck_flit_t [NUM_PORTS-1:0] in_flit,
    output logic [NUM_PORTS-1:0] in_free_valid,  // one packet slot freed
    output ck_vc_t [NUM_PORTS-1:0] in_free_vc,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] in_occupancy,
    // OUTPUTS
    output logic [NUM_PORTS-1:0] out_valid,
    output ck_flit_t [NUM_PORTS-1:0] out_flit,
    input logic [NUM_PORTS-1:0] out_ready,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit,
    input logic [NUM_PORTS-1:0] out_restart,  // partner reset seen
    input logic [NUM_PORTS-1:0] out_load,  // own reset, partner occupancy
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] out_load_count,
    // POWER
    input logic [NUM_PORTS-1:0] port_clk_en,  // input and output unit of each port
    input logic alloc_clk_en,
    output logic [NUM_PORTS-1:0] out_demand,
    output logic [NUM_PORTS-1:0] in_empty,
    // EVENTS
    output ck_router_evt_t [NUM_PORTS-1:0] evt
);

  // INTERNAL
  ck_bid_t          [NUM_PORTS-1:0][NUM_VCS-1:0][          1:0] bid;
  ck_bid_t          [NUM_PORTS-1:0]                             arrive_bid;
  ck_vc_t           [NUM_PORTS-1:0]                             arrive_vc;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][          3:0] arrive_place;
  logic             [NUM_PORTS-1:0]                             in_busy;
  logic             [NUM_PORTS-1:0]                             in_last;
  ck_grant_t        [NUM_PORTS-1:0]                             grant;
  ck_grant_t        [NUM_PORTS-1:0]                             take;
  logic             [NUM_PORTS-1:0]                             out_busy;
  logic             [NUM_PORTS-1:0]                             accept;
  ck_vc_req_t       [NUM_PORTS-1:0][NUM_VCS-1:0][          1:0] vc_req;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic             [NUM_PORTS-1:0]                             stall;
  ck_credit_state_t [NUM_PORTS-1:0]                             credit_state;
  logic             [NUM_PORTS-1:0]                             read_valid;
  ck_port_e         [NUM_PORTS-1:0]                             read_port;
  ck_flit_t         [NUM_PORTS-1:0]                             read_flit;
  logic             [NUM_PORTS-1:0]                             xbar_enable;
  logic             [NUM_PORTS-1:0]                             xbar_valid;
  ck_flit_t         [NUM_PORTS-1:0]                             xbar_flit;
  logic             [NUM_PORTS-1:0]                             escape_entry;
  logic             [NUM_PORTS-1:0]                             flit_out;
  logic             [NUM_PORTS-1:0]                             out_holding;
  logic             [NUM_PORTS-1:0]                             out_arriving;
  logic             [NUM_PORTS-1:0]                             head_demand;
  logic             [NUM_PORTS-1:0]                             out_enable;
  logic             [NUM_PORTS-1:0]                             out_busy_or_off;
  logic             [NUM_PORTS-1:0]                             credit_spent;
  logic             [NUM_LINKS-1:0][NUM_LINKS-1:0]              out_roomier;

  logic             [NUM_PORTS-1:0]                             in_clk_on;
  logic             [NUM_PORTS-1:0]                             in_clk;
  logic             [NUM_PORTS-1:0]                             out_clk_on;
  logic             [NUM_PORTS-1:0]                             out_clk;
  logic                                                         alloc_clk_on;
  logic                                                         header_in;
  logic                                                         alloc_clk;

  // CLOCK GATES
  // A unit's clock also runs while the unit still has work of its own (a flit, a free pulse, a
  // joined packet or an arriving credit), so an enable dropped early never strands state. New
  // grants need both enables, which ck_swalloc checks.
  always_comb begin
    out_arriving = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (read_valid[port]) out_arriving[read_port[port]] = 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_gate
    assign in_clk_on[port] = port_clk_en[port] || !in_empty[port];
    assign out_clk_on[port] = port_clk_en[port] || out_busy[port] || out_holding[port]
        || out_arriving[port] || out_credit[port] != '0 || out_restart[port] || out_load[port];

    ck_clock_gate u_in_gate (
        .clk        (clk),
        .enable     (in_clk_on[port]),
        .test_enable(1'b0),
        .gated_clk  (in_clk[port])
    );

    ck_clock_gate u_out_gate (
        .clk        (clk),
        .enable     (out_clk_on[port]),
        .test_enable(1'b0),
        .gated_clk  (out_clk[port])
    );
  end

  // The VC allocator chooses for a header in the cycle it is written, so an arriving header
  // also runs the allocator clock. Otherwise its first bid would wait a cycle for its choice.
  always_comb begin
    header_in = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) header_in |= in_valid[port] && in_flit[port].head;
  end

  assign alloc_clk_on = alloc_clk_en || in_busy != '0 || out_busy != '0 || header_in;

  ck_clock_gate u_alloc_gate (
      .clk        (clk),
      .enable     (alloc_clk_on),
      .test_enable(1'b0),
      .gated_clk  (alloc_clk)
  );

  // DEMAND
  // Head packets ask for every candidate output, adaptive ones included.
  always_comb begin
    head_demand = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) head_demand = head_demand | head_ports[in_port][vc];
    end
  end

  assign out_demand      = out_busy | out_holding | out_arriving | head_demand;
  assign out_enable      = port_clk_en & {NUM_PORTS{alloc_clk_en}};
  assign out_busy_or_off = out_busy | ~port_clk_en;

  // INPUT UNITS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_input
    ck_ibuf #(
        .CFG    (CFG),
        .IN_PORT(ck_port_e'(port))
    ) u_ibuf (
        .clk         (in_clk[port]),
        .free_clk    (clk),
        .clk_on      (in_clk_on[port]),
        .rst_n       (rst_n),
        .route_cfg   (route_cfg),
        .clk_en      (port_clk_en[port]),
        .empty       (in_empty[port]),
        .in_valid    (in_valid[port]),
        .in_flit     (in_flit[port]),
        .free_valid  (in_free_valid[port]),
        .free_vc     (in_free_vc[port]),
        .occupancy   (in_occupancy[port]),
        .bid         (bid[port]),
        .arrive_bid  (arrive_bid[port]),
        .arrive_vc   (arrive_vc[port]),
        .arrive_place(arrive_place[port]),
        .busy        (in_busy[port]),
        .last        (in_last[port]),
        .grant       (grant[port]),
        .accept      (accept),
        .out_valid   (read_valid[port]),
        .out_port    (read_port[port]),
        .out_flit    (read_flit[port])
    );
  end

  // ALLOCATION
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_spent
    assign credit_spent[port] = take[port].valid || out_load[port] || out_restart[port];
  end

  // DOWNSTREAM ROOM
  // Packets sent on each link and not yet credited back, all VCs together, steer the adaptive
  // port choice. The count only ranks ports, so after a restart it starts again from zero
  // rather than from the packets still in flight.
  localparam int unsigned OWED_W = $clog2(CFG.ibuf_credits + 1) + 1;
  localparam int unsigned ROOM_MARGIN = 2;  // packets, so that equal loads do not flip the rank

  typedef logic [OWED_W-1:0] owed_t;

  owed_t [NUM_LINKS-1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed        <= '0;
      out_roomier <= '0;
    end else begin
      for (int port = 0; port < NUM_LINKS; port++) begin
        logic [OWED_W+1:0] returned;
        logic [OWED_W+1:0] count;
        returned = '0;
        for (int vc = 0; vc < NUM_VCS; vc++) returned += (OWED_W + 2)'(out_credit[port][vc]);
        count = (OWED_W + 2)'(owed[port]) + (OWED_W + 2)'(take[port].valid);
        if (out_restart[port]) count = '0;
        else if (out_load[port]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) count += (OWED_W + 2)'(out_load_count[port][vc]);
        end
        count = count > returned ? count - returned : '0;
        owed[port] <= count > (OWED_W + 2)'(owed_t'('1)) ? '1 : owed_t'(count);
      end
      for (int port = 0; port < NUM_LINKS; port++) begin
        for (int other = 0; other < NUM_LINKS; other++) begin
          out_roomier[port][other] <= (OWED_W + 1)'(owed[port]) + (OWED_W + 1)'(ROOM_MARGIN)
              <= (OWED_W + 1)'(owed[other]);
        end
      end
    end
  end

  ck_vcalloc #(
      .CFG(CFG)
  ) u_vcalloc (
      .clk         (alloc_clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .credit_state(credit_state),
      .out_busy    (out_busy_or_off),
      .out_roomier (out_roomier),
      .credit_spent(credit_spent),
      .grant       (grant),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .req         (vc_req),
      .head_ports  (head_ports),
      .stall       (stall)
  );

  ck_swalloc #(
      .CFG(CFG)
  ) u_swalloc (
      .clk       (alloc_clk),
      .rst_n     (rst_n),
      .req       (vc_req),
      .head_ports(head_ports),
      .in_busy   (in_busy),
      .in_last   (in_last),
      .out_enable(out_enable),
      .grant     (grant),
      .take      (take),
      .out_busy  (out_busy)
  );

  // CROSSBAR
  assign xbar_enable = out_clk_on;

  ck_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (xbar_enable),
      .in_valid (read_valid),
      .in_port  (read_port),
      .in_flit  (read_flit),
      .out_valid(xbar_valid),
      .out_flit (xbar_flit)
  );

  // OUTPUT UNITS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    ck_obuf #(
        .CFG (CFG),
        .PORT(ck_port_e'(port))
    ) u_obuf (
        .clk             (out_clk[port]),
        .rst_n           (rst_n),
        .take            (take[port]),
        .accept          (accept[port]),
        .in_valid        (xbar_valid[port]),
        .in_flit         (xbar_flit[port]),
        .out_valid       (out_valid[port]),
        .out_flit        (out_flit[port]),
        .out_ready       (out_ready[port]),
        .out_credit      (out_credit[port]),
        .out_restart     (out_restart[port]),
        .out_load        (out_load[port]),
        .out_load_count  (out_load_count[port]),
        .credit_state    (credit_state[port]),
        .holding         (out_holding[port]),
        .evt_escape_entry(escape_entry[port]),
        .evt_flit_out    (flit_out[port])
    );

    assign evt[port].escape_entry = escape_entry[port];
    assign evt[port].flit_out     = flit_out[port];
    assign evt[port].stall        = stall[port];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] check_granted;  // [output][input]

  always_comb begin
    check_granted = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (grant[in_port].valid) check_granted[grant[in_port].out_port][in_port] = 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_one_grant_per_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(check_granted[port]));
    a_flit_to_enabled_input :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid[port] |-> port_clk_en[port]);
    a_take_to_enabled_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      take[port].valid |-> port_clk_en[port] && alloc_clk_en);
    a_grant_to_clocked_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port].valid |-> out_clk_on[grant[port].out_port] && alloc_clk_on);
    a_free_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) in_free_valid[port] |-> $past(
        in_last[port]
    ));
  end
`endif

endmodule
