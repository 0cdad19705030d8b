// The routes of every bid and arriving header of a router, as ck_vcalloc sees them.
module ck_esc_enter_top
  import ck_pkg::*;
#(
    parameter int unsigned SLOTS = 2 * NUM_VCS + 1  // head and second of each VC, then arrival
) (
    input logic clk,
    input logic rst_n,

    // Headers. A stored bid keeps the route computed when its header arrived.
    input ck_route_cfg_t [NUM_PORTS-1:0][SLOTS-1:0]      hdr_cfg,
    input ck_port_e      [NUM_PORTS-1:0][SLOTS-1:0]      la_port,
    input logic          [NUM_PORTS-1:0][SLOTS-1:0][5:0] la_other,  // more productive ports
    input ck_vc_t        [NUM_PORTS-1:0]                 arrive_vc,

    // Lookahead of any header source
    input ck_route_cfg_t any_cfg,
    input ck_xyz_t       any_node,
    input ck_xyz_t       any_dst,
    input logic          any_host,

    // Allocator
    input  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]            bid_valid,
    input  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][1:0][LEN_W-1:0] bid_len,
    input  logic             [NUM_PORTS-1:0]                              arrive_valid,
    input  logic             [NUM_PORTS-1:0][LEN_W-1:0]                   arrive_len,
    input  ck_credit_state_t [NUM_PORTS-1:0]                              credit_state,
    input  logic             [NUM_PORTS-1:0]                              out_busy,
    input  logic             [NUM_PORTS-1:0]                              credit_spent,
    input  ck_grant_t        [NUM_PORTS-1:0]                              grant,
    input  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][3:0]            arrive_place,
    output ck_vc_req_t       [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]            req,
    output logic             [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0]  head_ports,
    output logic             [NUM_PORTS-1:0]                              stall
);

  localparam int unsigned ARRIVE = 2 * NUM_VCS;

  // LOOKAHEAD
  // Every header source fills la_port and la_prod from ck_route_la, whose link port is always
  // among its productive ports, as asserted here. The headers below are all such pairs.
  ck_la_t any_la;

  assign any_la = ck_route_la(any_cfg, any_node, any_dst, any_host);

  always_comb begin
    assert (!ck_port_is_link(any_la.port) || any_la.prod[any_la.port]);
  end

  logic   [NUM_PORTS-1:0][SLOTS-1:0][5:0] la_prod;
  ck_vc_t [NUM_PORTS-1:0][SLOTS-1:0]      in_vc;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        la_prod[port][slot] = la_other[port][slot];
        if (ck_port_is_link(la_port[port][slot])) la_prod[port][slot][la_port[port][slot]] = 1'b1;
        in_vc[port][slot] = slot == ARRIVE ? arrive_vc[port] : ck_vc_t'(slot / 2);
      end
    end
  end

  // ROUTES
  ck_route_t [NUM_PORTS-1:0][SLOTS-1:0] route;

  ck_route_bank u_route (
      .route_cfg(hdr_cfg),
      .in_vc    (in_vc),
      .la_port  (la_port),
      .la_prod  (la_prod),
      .route    (route)
  );

  // BIDS
  ck_bid_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid;
  ck_bid_t [NUM_PORTS-1:0]                   arrive_bid;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int slot = 0; slot < 2; slot++) begin
          bid[port][vc][slot] = '{valid: bid_valid[port][vc][slot],
                                  len: bid_len[port][vc][slot],
                                  route: route[port][2*vc+slot]};
        end
      end
      arrive_bid[port] = '{valid: arrive_valid[port], len: arrive_len[port],
                           route: route[port][ARRIVE]};
    end
  end

  // ALLOCATOR
  ck_vcalloc u_vcalloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .credit_spent(credit_spent),
      .grant       (grant),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .req         (req),
      .head_ports  (head_ports),
      .stall       (stall)
  );

endmodule
