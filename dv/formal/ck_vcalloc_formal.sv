// VC allocator over routed bids, granted at random, against the credit units of all outputs.
module ck_vcalloc_formal
  import ck_pkg::*;
#(
    localparam int unsigned INPUTS = 2,
    localparam int unsigned KINDS = 3
) (
    input logic                                  clk,
    input logic [INPUTS-1:0][KINDS-1:0][LEN_W-1:0] third_len,
    input ck_port_e [INPUTS-1:0][KINDS-1:0]      third_la_port,
    input logic [INPUTS-1:0][KINDS-1:0][5:0]     third_la_prod,
    input logic [INPUTS-1:0]                     arrive_valid,
    input logic [INPUTS-1:0][1:0]                arrive_kind,
    input logic [INPUTS-1:0][LEN_W-1:0]          arrive_len,
    input ck_port_e [INPUTS-1:0]                 arrive_la_port,
    input logic [INPUTS-1:0][5:0]                arrive_la_prod,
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

  // INPUT BUFFERS
  // Each input VC keeps its packet count and the bids of its head and second packet the way
  // ck_ibuf does: a grant takes its packet off one cycle later, the second moves up, and a
  // header arriving is placed at the first free position. A third packet's bid is any route.
  localparam int unsigned PKTS_W = 3;

  ck_grant_t [NUM_PORTS-1:0] grant;
  ck_grant_t [NUM_PORTS-1:0] grant_q;
  ck_bid_t   [1:0]           held      [INPUTS][KINDS];
  ck_bid_t                   arrive_one[INPUTS];
  logic      [3:0]           place     [INPUTS][KINDS];

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    ck_route_t arrive_route;
    ck_bid_t   new_bid;

    ck_route #(
        .IN_PORT(IN_PORT[input_index])
    ) u_arrive_route (
        .route_cfg(route_cfg),
        .in_vc    (IN_VC[arrive_kind[input_index]]),
        .la_port  (arrive_la_port[input_index]),
        .la_prod  (arrive_la_prod[input_index]),
        .route    (arrive_route)
    );

    assign new_bid = '{valid: arrive_valid[input_index], len: arrive_len[input_index],
                       route: arrive_route};

    always_comb begin
      assume (arrive_kind[input_index] < 2'(KINDS));
      assume (arrive_len[input_index] <= LEN_W'(MAX_PAYLOAD));
    end

    assign arrive_one[input_index] = new_bid;

    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      ck_route_t                third_route;
      ck_bid_t                  third_bid;
      logic       [PKTS_W-1:0]  count;
      logic                     append;
      logic                     take_head;
      logic                     take_second;

      ck_route #(
          .IN_PORT(IN_PORT[input_index])
      ) u_third_route (
          .route_cfg(route_cfg),
          .in_vc    (IN_VC[kind]),
          .la_port  (third_la_port[input_index][kind]),
          .la_prod  (third_la_prod[input_index][kind]),
          .route    (third_route)
      );

      assign third_bid = '{valid: 1'b1, len: third_len[input_index][kind], route: third_route};
      assign append = arrive_valid[input_index] && arrive_kind[input_index] == 2'(kind);
      assign take_head = grant_q[IN_PORT[input_index]].valid
          && grant_q[IN_PORT[input_index]].in_vc == IN_VC[kind]
          && !grant_q[IN_PORT[input_index]].second;
      assign take_second = grant_q[IN_PORT[input_index]].valid
          && grant_q[IN_PORT[input_index]].in_vc == IN_VC[kind]
          && grant_q[IN_PORT[input_index]].second;

      always_comb begin
        assume (third_len[input_index][kind] <= LEN_W'(MAX_PAYLOAD));
        if (append) assume (count != '1);
      end

      assign place[input_index][kind] = {
        append && count == PKTS_W'(2), append && count == PKTS_W'(1),
        append && count == PKTS_W'(1), append && count == '0
      };

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held[input_index][kind] <= '0;
          count                   <= '0;
        end else begin
          count <= count + PKTS_W'(append) - PKTS_W'(take_head || take_second);
          if (take_head) begin
            held[input_index][kind][0] <= count == PKTS_W'(1) ? (append ? new_bid : '0)
                                        : held[input_index][kind][1];
          end else if (!take_second && count == '0 && append) begin
            held[input_index][kind][0] <= new_bid;
          end
          if (take_head || take_second) begin
            held[input_index][kind][1] <= count == PKTS_W'(2) ? (append ? new_bid : '0)
                                        : count > PKTS_W'(2) ? third_bid : '0;
          end else if (count == PKTS_W'(1) && append) begin
            held[input_index][kind][1] <= new_bid;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_q <= '0;
    else grant_q <= grant;
  end

  always_comb begin
    arrive_bid = '0;
    arrive_vc  = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      arrive_bid[IN_PORT[input_index]] = arrive_one[input_index];
      arrive_vc[IN_PORT[input_index]]  = IN_VC[arrive_kind[input_index]];
    end
  end

  always_comb begin
    bid          = '0;
    arrive_place = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        bid[IN_PORT[input_index]][IN_VC[kind]]          = held[input_index][kind];
        arrive_place[IN_PORT[input_index]][IN_VC[kind]] = place[input_index][kind];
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
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]           req;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic       [NUM_PORTS-1:0]                             stall;

  ck_vcalloc u_vcalloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .credit_spent(take_valid),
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
