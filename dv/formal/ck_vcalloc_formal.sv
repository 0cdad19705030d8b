// VC allocator over routed bids, granted at random, against the credit units of all outputs.
module ck_vcalloc_formal
  import ck_pkg::*;
#(
    localparam int unsigned INPUTS = 2,
    localparam int unsigned KINDS = 3
) (
    input logic                                  clk,
    input logic [INPUTS-1:0][KINDS-1:0][1:0]     bid_valid,
    input logic [INPUTS-1:0][KINDS-1:0][1:0][LEN_W-1:0] bid_len,
    input ck_port_e [INPUTS-1:0][KINDS-1:0][1:0] bid_la_port,
    input logic [INPUTS-1:0][KINDS-1:0][1:0][5:0] bid_la_prod,
    input logic [INPUTS-1:0]                     arrive_valid,
    input logic [INPUTS-1:0][1:0]                arrive_kind,
    input ck_port_e [INPUTS-1:0]                 arrive_la_port,
    input logic [INPUTS-1:0][5:0]                arrive_la_prod,
    input logic [INPUTS-1:0][NUM_VCS-1:0][3:0]   arrive_place_in,
    input logic [INPUTS-1:0]                     grant_go,
    input logic [INPUTS-1:0][1:0]                grant_kind,
    input logic [INPUTS-1:0]                     grant_second,
    input logic [NUM_PORTS-1:0]                  return_go,
    input ck_vc_t [NUM_PORTS-1:0]                return_vc,
    input logic [NUM_PORTS-1:0]                  out_busy
);

  // Two inputs, a host port and a link, bid on three VCs of the request class each: the
  // adaptive A0, the escape VC and the ordered D0. The other VCs carry no bids.
  localparam ck_port_e IN_PORT[INPUTS] = '{PORT_H0, PORT_XM};
  localparam ck_vc_t IN_VC[KINDS] = '{ck_vc_t'(KIND_A0), ck_vc_t'(KIND_E), ck_vc_t'(KIND_D0)};

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ROUTES
  // A four-node ring in X with adaptive routing, seen from node 1.
  ck_route_cfg_t route_cfg;

  always_comb begin
    route_cfg             = '0;
    route_cfg.adaptive_en = 1'b1;
    route_cfg.ring        = {RING_W'(1), RING_W'(1), RING_W'(4)};
    route_cfg.dateline    = '{default: COORD_W'(3)};
    route_cfg.here.x      = COORD_W'(1);
  end

  ck_bid_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid;
  ck_bid_t [NUM_PORTS-1:0]                   arrive_bid;
  ck_vc_t  [NUM_PORTS-1:0]                   arrive_vc;
  logic    [NUM_PORTS-1:0][NUM_VCS-1:0][3:0] arrive_place;

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      for (genvar slot = 0; slot < 2; slot++) begin : g_slot
        ck_route_t route;

        ck_route #(
            .IN_PORT(IN_PORT[input_index])
        ) u_route (
            .route_cfg(route_cfg),
            .in_vc    (IN_VC[kind]),
            .la_port  (bid_la_port[input_index][kind][slot]),
            .la_prod  (bid_la_prod[input_index][kind][slot]),
            .route    (route)
        );

        always_comb begin
          bid[IN_PORT[input_index]][IN_VC[kind]][slot] = '{
              valid: bid_valid[input_index][kind][slot] && (slot == 0
                                                            || bid_valid[input_index][kind][0]),
              len: bid_len[input_index][kind][slot],
              route: route
          };
        end
      end
    end

    ck_route_t arrive_route;

    ck_route #(
        .IN_PORT(IN_PORT[input_index])
    ) u_arrive_route (
        .route_cfg(route_cfg),
        .in_vc    (IN_VC[arrive_kind[input_index]]),
        .la_port  (arrive_la_port[input_index]),
        .la_prod  (arrive_la_prod[input_index]),
        .route    (arrive_route)
    );

    always_comb begin
      arrive_bid[IN_PORT[input_index]] = '{valid: arrive_valid[input_index], len: '0,
                                           route: arrive_route};
      arrive_vc[IN_PORT[input_index]] = IN_VC[arrive_kind[input_index]];
      arrive_place[IN_PORT[input_index]] = arrive_valid[input_index]
          ? arrive_place_in[input_index] : '0;
      assume (arrive_kind[input_index] < 2'(KINDS));
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != PORT_H0 && port != PORT_XM) begin
        bid[port]          = '0;
        arrive_bid[port]   = '0;
        arrive_vc[port]    = '0;
        arrive_place[port] = '0;
      end
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (vc != KIND_A0 && vc != KIND_E && vc != KIND_D0) bid[port][vc] = '0;
      end
    end
  end

  // CREDIT UNITS OF THE OUTPUTS
  logic             [NUM_PORTS-1:0]                           take_valid;
  ck_vc_t           [NUM_PORTS-1:0]                           take_vc;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit;
  ck_credit_state_t [NUM_PORTS-1:0]                           credit_state;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    ck_credit #(
        .EJECT(port >= PORT_H0)
    ) u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .take_valid   (take_valid[port]),
        .take_vc      (take_vc[port]),
        .credit       (credit[port]),
        .restart      (1'b0),
        .restart_count('0),
        .load         (1'b0),
        .load_count   ('0),
        .state        (credit_state[port])
    );

    // A credit comes back only for a packet the output has sent.
    always_comb begin
      credit[port] = '0;
      if (return_go[port] && u_credit.count[return_vc[port]] != '0) begin
        credit[port][return_vc[port]] = CREDIT_CNT_W'(1);
      end
      assume (return_vc[port] < ck_vc_t'(NUM_VCS));
    end
  end

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] out_count;  // packets sent, not credited

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_count
    assign out_count[port] = g_output[port].u_credit.count;
  end

  // ALLOCATOR
  ck_grant_t  [NUM_PORTS-1:0]                             grant;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]           req;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic       [NUM_PORTS-1:0]                             stall;

  ck_vcalloc u_vcalloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .grant       (grant),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .req         (req),
      .head_ports  (head_ports),
      .stall       (stall)
  );

  // GRANTS
  // Any request may be granted, one per input and one per output, the host port first.
  ck_vc_req_t [INPUTS-1:0] picked;

  always_comb begin
    grant      = '0;
    take_valid = '0;
    take_vc    = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      ck_port_e in_port;
      ck_vc_t   in_vc;
      assume (grant_kind[input_index] < 2'(KINDS));
      in_port             = IN_PORT[input_index];
      in_vc               = IN_VC[grant_kind[input_index]];
      picked[input_index] = req[in_port][in_vc][grant_second[input_index]];
      if (grant_go[input_index] && picked[input_index].valid
          && !take_valid[picked[input_index].out_port]) begin
        grant[in_port] = '{valid: 1'b1, in_vc: in_vc, second: grant_second[input_index],
                           out_port: picked[input_index].out_port,
                           out_vc: picked[input_index].out_vc};
        take_valid[picked[input_index].out_port] = 1'b1;
        take_vc[picked[input_index].out_port]    = picked[input_index].out_vc;
      end
    end
  end

  // ESCAPE RULE
  // A packet taking an escape VC from a host port, from another VC or from escape on a link of
  // another dimension or direction enters the ring and needs the downstream escape VC empty.
  // Every other grant needs a credit of its VC, and escape packets stay on escape.
  always_comb begin
    if (rst_n) begin
      for (int input_index = 0; input_index < INPUTS; input_index++) begin
        ck_port_e   in_port;
        ck_grant_t  given;
        ck_route_t  route;
        logic       entering;
        int unsigned count;
        in_port  = IN_PORT[input_index];
        given    = grant[in_port];
        route    = bid[in_port][given.in_vc][given.second].route;
        entering = ck_vc_kind(given.in_vc) != KIND_E || !ck_port_is_link(in_port)
            || given.out_port != ck_port_opposite(in_port);
        if (given.valid) begin
          count = 32'(out_count[given.out_port][given.out_vc]);
          assert (ck_vc_class(given.out_vc) == route.cls);
          if (ck_vc_kind(given.out_vc) == KIND_E && ck_port_is_link(given.out_port)) begin
            if (entering) assert (count == 0);
            else assert (count < CK_CFG_DEFAULT.esc_reserve);
          end
          if (ck_vc_kind(given.in_vc) == KIND_E && !route.eject) begin
            assert (ck_vc_kind(given.out_vc) == KIND_E);
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (grant[PORT_H0].valid && ck_vc_kind(grant[PORT_H0].out_vc) == KIND_E);
      cover (grant[PORT_XM].valid && grant[PORT_XM].in_vc == ck_vc_t'(KIND_A0)
             && ck_vc_kind(grant[PORT_XM].out_vc) == KIND_E);
      cover (grant[PORT_XM].valid && grant[PORT_XM].in_vc == ck_vc_t'(KIND_E)
             && grant[PORT_XM].out_port == PORT_XP
             && out_count[PORT_XP][KIND_E] == OCC_W'(1));
    end
  end

endmodule
