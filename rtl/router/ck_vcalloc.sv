// VC allocator: output VC of every bid under the class, dateline and escape rules, and head age.
module ck_vcalloc
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input ck_bid_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid,  // per input, 0 head, 1 second
    input ck_credit_state_t [NUM_PORTS-1:0] credit_state,  // per output
    input logic [NUM_PORTS-1:0] out_busy,  // per output, registered
    // [p][q]: link p has clearly more free downstream credits than link q, registered
    input logic [NUM_LINKS-1:0][NUM_LINKS-1:0] out_roomier = '0,
    input logic [NUM_PORTS-1:0] credit_spent,  // per output, credit state may drop next cycle
    input ck_grant_t [NUM_PORTS-1:0] grant,  // per input
    input ck_bid_t [NUM_PORTS-1:0] arrive_bid,  // header written this cycle
    input ck_vc_t [NUM_PORTS-1:0] arrive_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][3:0] arrive_place,  // where it lands, per case
    output ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req,  // registered
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports,  // head candidates
    output logic [NUM_PORTS-1:0] stall  // per input
);

  // A head is old once its wait counter saturates at 511 cycles. A shorter limit lets holds
  // idle outputs often enough at full load to cost several percent of throughput.
  localparam int unsigned AGE_W = 9;

  typedef logic [AGE_W-1:0] age_t;

  if (CFG.num_ports != NUM_PORTS || CFG.num_vcs != NUM_VCS) begin : g_config_check
    $error("ck_vcalloc is built for %0d ports of %0d VCs", NUM_PORTS, NUM_VCS);
  end

  age_t [NUM_PORTS-1:0][NUM_VCS-1:0] age;

  // Lowest or highest set bit of a port mask, as a port number.
  function automatic ck_port_e pick_port(input logic [NUM_LINKS-1:0] mask, input logic from_top);
    ck_port_e port;
    port = PORT_XP;
    for (int index = 0; index < NUM_LINKS; index++) begin
      logic [PORT_W-1:0] probe;
      probe = from_top ? PORT_W'(index) : PORT_W'(NUM_LINKS - 1 - index);
      if (mask[probe]) port = ck_port_e'(probe);
    end
    return port;
  endfunction

  // OUTPUT VC PER BID
  // Adaptive bids take a productive port that no other productive port with a credit beats on
  // free downstream credits, prefer among those one whose output is not joined, and then the
  // adaptive VC of the same kind as the input VC. The search order alternates with the input VC
  // to spread load.
  function automatic ck_vc_req_t choose(
      input ck_route_t route, input ck_vc_t vc,
      input logic [0:0] in_port,  // only the parity orders the search
      input ck_credit_state_t [NUM_PORTS-1:0] credits, input logic [NUM_PORTS-1:0] busy,
      input logic [NUM_LINKS-1:0][NUM_LINKS-1:0] beaten_by);
    ck_credit_state_t                 dor_state;
    logic             [NUM_LINKS-1:0] adapt_credit;
    logic             [NUM_LINKS-1:0] adapt_ok;  // with a credit and not beaten on room
    logic             [NUM_LINKS-1:0] adapt_idle;
    logic                             need_two;
    logic                             adaptive;
    ck_port_e                         adapt_port;
    ck_vc_kind_e                      adapt_kind;
    ck_vc_kind_e                      other_kind;
    ck_vc_req_t                       choice;

    dor_state = credits[route.dor_port];
    need_two  = route.esc_enter;
    adaptive  = !route.eject && route.adapt_ports != '0;

    for (int port = 0; port < NUM_LINKS; port++) begin
      adapt_credit[port] = route.adapt_ports[port]
          && (credits[port].avail[ck_vc(route.cls, KIND_A0)]
              || credits[port].avail[ck_vc(route.cls, KIND_A1)]);
    end
    for (int port = 0; port < NUM_LINKS; port++) begin
      adapt_ok[port]   = adapt_credit[port] && (adapt_credit & beaten_by[port]) == '0;
      adapt_idle[port] = adapt_ok[port] && !busy[port];
    end
    adapt_port = pick_port(adapt_idle != '0 ? adapt_idle : adapt_ok, vc[0] ^ in_port[0]);
    adapt_kind = ck_vc_kind(ck_vc_t'(vc)) == KIND_A1 ? KIND_A1 : KIND_A0;
    other_kind = adapt_kind == KIND_A1 ? KIND_A0 : KIND_A1;
    if (!credits[adapt_port].avail[ck_vc(route.cls, adapt_kind)]) begin
      adapt_kind = other_kind;
    end

    choice = '0;
    if (adaptive && adapt_ok != '0) begin
      choice.valid    = 1'b1;
      choice.out_port = adapt_port;
      choice.out_vc   = ck_vc(route.cls, adapt_kind);
    end else begin
      // An adaptive packet that finds no adaptive VC enters escape at the ordered port.
      if (adaptive) need_two = 1'b1;
      choice.out_port = route.dor_port;
      if (adaptive || (!route.eject && route.dor_kind == KIND_E)) begin
        choice.out_vc = ck_vc(route.cls, KIND_E);
        choice.valid  = dor_state.esc_free[route.cls] >= (need_two ? 2'd2 : 2'd1);
      end else begin
        choice.out_vc = ck_vc(route.cls, route.eject ? KIND_D0 : route.dor_kind);
        choice.valid  = dor_state.avail[choice.out_vc];
      end
    end
    return choice;
  endfunction

  // [p][q]: link q has clearly more free downstream credits than link p
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] out_beaten_by;

  always_comb begin
    for (int port = 0; port < NUM_LINKS; port++) begin
      for (int other = 0; other < NUM_LINKS; other++) begin
        out_beaten_by[port][other] = out_roomier[other][port];
      end
    end
  end

  // CHOICES FOR THE NEXT CYCLE
  // Each request is made one cycle ahead for the bid that will stand in its place, from this
  // cycle's credits, and registered, so switch allocation starts from flops. The input buffer
  // applies a grant to its bids one cycle late, so the choices follow the grant of the cycle
  // before. A packet moving up to second place by a grant has no choice for that one cycle.
  ck_grant_t  [NUM_PORTS-1:0]                   grant_q;  // applied to the bids this cycle
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] choice_now;
  ck_vc_req_t [NUM_PORTS-1:0]                   choice_arrive;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] choice_next;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req_next;
  age_t       [NUM_PORTS-1:0][NUM_VCS-1:0]      age_next;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      choice_arrive[in_port] = choose(arrive_bid[in_port].route, arrive_vc[in_port], 1'(in_port),
                                      credit_state, out_busy, out_beaten_by);
      choice_arrive[in_port].valid &= arrive_bid[in_port].valid;
      choice_arrive[in_port].len = arrive_bid[in_port].len;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        logic take_head;
        logic take_second;
        for (int slot = 0; slot < 2; slot++) begin
          choice_now[in_port][vc][slot] = choose(bid[in_port][vc][slot].route, ck_vc_t'(vc),
                                                 1'(in_port), credit_state, out_busy,
                                                 out_beaten_by);
          choice_now[in_port][vc][slot].valid &= bid[in_port][vc][slot].valid;
          choice_now[in_port][vc][slot].len = bid[in_port][vc][slot].len;
        end
        take_head = grant_q[in_port].valid && grant_q[in_port].in_vc == ck_vc_t'(vc)
            && !grant_q[in_port].second;
        take_second = grant_q[in_port].valid && grant_q[in_port].in_vc == ck_vc_t'(vc)
            && grant_q[in_port].second;
        if (take_head) begin
          choice_next[in_port][vc][0] = arrive_place[in_port][vc][1] ? choice_arrive[in_port]
              : choice_now[in_port][vc][1];
        end else if (take_second) begin
          choice_next[in_port][vc][0] = arrive_place[in_port][vc][1] ? choice_arrive[in_port]
              : choice_now[in_port][vc][0];
        end else begin
          choice_next[in_port][vc][0] = arrive_place[in_port][vc][0] ? choice_arrive[in_port]
              : choice_now[in_port][vc][0];
        end
        if (take_head || take_second) begin
          choice_next[in_port][vc][1] = arrive_place[in_port][vc][3] ? choice_arrive[in_port] : '0;
        end else begin
          choice_next[in_port][vc][1] = arrive_place[in_port][vc][2] ? choice_arrive[in_port]
              : choice_now[in_port][vc][1];
        end
      end
    end
  end

  // REQUESTS
  // A request counts on the credit state of the cycle in which it was chosen. That state can
  // only drop through a take, a restart or a load at the same output, so any of those withdraws
  // the request for a cycle, and a VC granted now waits a cycle for its bids to be updated.
  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        logic granted;
        granted = grant[in_port].valid && grant[in_port].in_vc == ck_vc_t'(vc);
        for (int slot = 0; slot < 2; slot++) begin
          ck_vc_req_t next;
          next = choice_next[in_port][vc][slot];
          next.valid = next.valid && !granted && !credit_spent[next.out_port];
          next.old = slot == 0 && age_next[in_port][vc] == '1;
          req_next[in_port][vc][slot] = next;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req     <= '0;
      grant_q <= '0;
    end else begin
      req     <= req_next;
      grant_q <= grant;
    end
  end

  // HEAD CANDIDATES
  // Kept apart from the requests, which depend on the output state, so that out_demand is
  // plainly a function of the bids alone. A head granted in the cycle before is gone.
  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        head_ports[in_port][vc] = NUM_PORTS'(bid[in_port][vc][0].route.adapt_ports);
        head_ports[in_port][vc][bid[in_port][vc][0].route.dor_port] = 1'b1;
        if (!bid[in_port][vc][0].valid || (grant_q[in_port].valid && !grant_q[in_port].second
            && grant_q[in_port].in_vc == ck_vc_t'(vc))) begin
          head_ports[in_port][vc] = '0;
        end
      end
    end
  end

  // HEAD AGE
  // A head granted now, or granted in the cycle before and still shown, starts again from zero.
  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        logic head_granted;
        head_granted = (grant[in_port].valid && !grant[in_port].second
                        && grant[in_port].in_vc == ck_vc_t'(vc))
            || (grant_q[in_port].valid && !grant_q[in_port].second
                && grant_q[in_port].in_vc == ck_vc_t'(vc));
        age_next[in_port][vc] = age[in_port][vc];
        if (!bid[in_port][vc][0].valid || head_granted) age_next[in_port][vc] = '0;
        else if (age[in_port][vc] != '1) age_next[in_port][vc] = age[in_port][vc] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= '0;
    else age <= age_next;
  end

  // STALL EVENTS
  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      logic waiting;
      waiting = 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) waiting |= bid[in_port][vc][0].valid;
      stall[in_port] = waiting && !grant[in_port].valid;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A request names a port and VC that its own bid may take, with the bubble test met.
  function automatic logic legal(input ck_route_t route, input ck_port_e out_port,
                                 input ck_vc_t out_vc,
                                 input ck_credit_state_t [NUM_PORTS-1:0] credits);
    logic adaptive;
    logic need_two;
    logic ok;
    adaptive = !route.eject && route.adapt_ports != '0;
    need_two = route.esc_enter || adaptive;
    ok = out_port == route.dor_port &&
        out_vc == ck_vc(route.cls, route.eject ? KIND_D0 : route.dor_kind);
    if (adaptive) begin
      ok = (out_port == route.dor_port && out_vc == ck_vc(route.cls, KIND_E)) ||
          (ck_port_is_link(out_port) && route.adapt_ports[out_port[PORT_W-1:0]] &&
           (out_vc == ck_vc(route.cls, KIND_A0) || out_vc == ck_vc(route.cls, KIND_A1)));
    end
    if (ck_vc_kind(
            out_vc
        ) == KIND_E && need_two && credits[out_port].esc_free[route.cls] != 2'd2) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_check
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      for (genvar slot = 0; slot < 2; slot++) begin : g_slot
        a_class_kept :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid |->
            ck_vc_class(
            req[in_port][vc][slot].out_vc
        ) == bid[in_port][vc][slot].route.cls);
        a_escape_kept :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid && ck_vc_kind(
            ck_vc_t'(vc)
        ) == KIND_E && !bid[in_port][vc][slot].route.eject |-> ck_vc_kind(
            req[in_port][vc][slot].out_vc
        ) == KIND_E);
        a_legal_choice :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid |-> bid[in_port][vc][slot].valid
            && req[in_port][vc][slot].len == bid[in_port][vc][slot].len
            && legal(
            bid[in_port][vc][slot].route,
            req[in_port][vc][slot].out_port,
            req[in_port][vc][slot].out_vc,
            credit_state
        ));
        a_with_credit :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid |->
            credit_state[req[in_port][vc][slot].out_port].avail[req[in_port][vc][slot].out_vc]);
      end
    end
  end
`endif

endmodule
