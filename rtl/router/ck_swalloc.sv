// Speculative separable switch allocator in packet mode, with back-to-back joins and holds.
module ck_swalloc
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports,
    input logic [NUM_PORTS-1:0] in_busy,  // input joined to an output
    input logic [NUM_PORTS-1:0] in_last,  // tail read this cycle
    input logic [NUM_PORTS-1:0] out_enable,  // output clock enabled, may take new grants
    output ck_grant_t [NUM_PORTS-1:0] grant,  // per input, to the ibuf
    output ck_grant_t [NUM_PORTS-1:0] take,  // per output, to the obuf
    output logic [NUM_PORTS-1:0] out_busy  // per output, registered
);

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [LEN_W:0] flits_t;

  // A busy input this close to its tail may reserve an output that no free input wants.
  localparam flits_t NEAR_FLITS = 2;
  // An input and an output both this close to their tails may be paired ahead by a hold.
  localparam flits_t SOON_FLITS = 4;
  localparam flits_t OUT_NEAR_FLITS = 4;

  if (CFG.num_ports != NUM_PORTS || CFG.num_vcs != NUM_VCS) begin : g_config_check
    $error("ck_swalloc is built for %0d ports of %0d VCs", NUM_PORTS, NUM_VCS);
  end

  // Decoders are built from compares, because synthesis tries to share shifters between
  // exclusive uses, and every mux that adds lies on the grant path.
  function automatic logic [NUM_PORTS-1:0] port_hot(input ck_port_e port);
    for (int index = 0; index < NUM_PORTS; index++) port_hot[index] = port == ck_port_e'(index);
  endfunction

  // JOIN AND HOLD STATE
  logic      [NUM_PORTS-1:0] in_joined;
  port_t     [NUM_PORTS-1:0] in_output;  // output the input is joined to
  logic      [NUM_PORTS-1:0] out_joined;
  logic      [NUM_PORTS-1:0] out_held;  // kept idle for a hold
  logic      [NUM_PORTS-1:0] hold_valid;  // per input
  ck_grant_t [NUM_PORTS-1:0] hold;
  flits_t    [NUM_PORTS-1:0] hold_flits;
  flits_t    [NUM_PORTS-1:0] in_remaining;  // flits left at one per cycle, a lower bound
  logic      [NUM_PORTS-1:0] chosen_valid;  // per input, the old head served first
  ck_vc_t    [NUM_PORTS-1:0] chosen_vc;

  // AVAILABILITY
  // Arbitration sees only registered state, so an input or output whose tail is read this
  // cycle still counts as busy and near. The tail read decides only at the end whether a winner
  // is granted now or held, which keeps it off the arbitration path. An output whose packet
  // ends within OUT_NEAR_FLITS cycles is soon free and may be held for its next packet.
  // The output enables follow the demand of this cycle's head bids, so they arrive late and act
  // only on the winners. Second packets are not part of that demand and bid only for outputs
  // enabled in the cycle before, so an input never keeps picking an output that stays off.
  logic      [NUM_PORTS-1:0] in_free;
  logic      [NUM_PORTS-1:0] in_now;  // free, or its tail read this cycle
  logic      [NUM_PORTS-1:0] in_near;
  logic      [NUM_PORTS-1:0] in_soon;
  logic      [NUM_PORTS-1:0] out_freeing;
  logic      [NUM_PORTS-1:0] out_near;
  logic      [NUM_PORTS-1:0] out_open;
  logic      [NUM_PORTS-1:0] out_soon;  // frees shortly, may be held now
  logic      [NUM_PORTS-1:0] out_now;  // free, or its tail read this cycle
  logic      [NUM_PORTS-1:0] out_was_enabled;
  logic      [NUM_PORTS-1:0] out_late;  // joined input past its flit count
  logic      [NUM_PORTS-1:0] hold_late;  // per input, free and holding a late output
  logic      [NUM_PORTS-1:0] hold_vc_fresh;  // hold VC granted last cycle, not yet off its list

  always_comb begin
    out_freeing = '0;
    out_near    = '0;
    out_late    = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      in_free[in_port] = !in_joined[in_port];
      in_now[in_port]  = !in_joined[in_port] || in_last[in_port];
      in_near[in_port] = !in_free[in_port] && in_remaining[in_port] <= NEAR_FLITS;
      in_soon[in_port] = !in_free[in_port] && in_remaining[in_port] <= SOON_FLITS;
      if (in_joined[in_port] && in_last[in_port]) out_freeing[in_output[in_port]] = 1'b1;
      if (in_joined[in_port] && in_remaining[in_port] <= OUT_NEAR_FLITS) begin
        out_near[in_output[in_port]] = 1'b1;
      end
      if (in_joined[in_port] && in_remaining[in_port] == '0) out_late[in_output[in_port]] = 1'b1;
    end
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      hold_late[in_port] = hold_valid[in_port] && !in_joined[in_port]
          && out_late[hold[in_port].out_port];
    end
    out_open = ~out_joined & ~out_held;
    out_soon = out_joined & out_near & ~out_held;
    out_now  = ~out_joined | out_freeing;
  end

  // BIDS PER VC
  // A VC bids with its head, or with its second packet while the head is blocked on an output
  // that is not open and the second is bound for a port the head could never take. Bids for
  // open outputs come first, and a VC with none may bid for an output that frees soon. The VC
  // of a hold offers neither its head nor, when the hold is for its second packet, its second,
  // because the hold's grant names the packet by its place in the list.
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                vc_bid;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                vc_soon_bid;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                vc_second;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0]                vc_target;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                old_head;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                old_ready;  // head output open or soon
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_hot;  // head output, one-hot
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] target_hot;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        ck_vc_req_t head_req;
        ck_vc_req_t second_req;
        logic       head_ok;
        logic       second_ok;
        logic       head_soon;
        logic       second_soon;
        logic       use_head;
        logic       hold_here;
        head_req = req[in_port][vc][0];
        second_req = req[in_port][vc][1];
        hold_here = hold_valid[in_port] && hold[in_port].in_vc == ck_vc_t'(vc);
        head_ok = head_req.valid && out_open[head_req.out_port] && !hold_here;
        second_ok  = second_req.valid && head_req.valid && !out_open[head_req.out_port]
                  && !(hold_here && hold[in_port].second)
                  && !head_ports[in_port][vc][second_req.out_port]
                  && out_was_enabled[second_req.out_port]
                  && out_open[second_req.out_port];
        head_soon = head_req.valid && out_soon[head_req.out_port];
        second_soon = second_req.valid && head_req.valid && !out_open[head_req.out_port]
            && !out_soon[head_req.out_port] && !head_ports[in_port][vc][second_req.out_port]
            && out_soon[second_req.out_port] && out_was_enabled[second_req.out_port];
        use_head = head_ok || (!second_ok && head_soon);
        vc_bid[in_port][vc] = head_ok || second_ok;
        vc_soon_bid[in_port][vc] = head_soon || second_soon;
        vc_second[in_port][vc] = !use_head;
        vc_target[in_port][vc] = use_head ? head_req : second_req;
        old_head[in_port][vc] = head_req.valid && head_req.old;
        old_ready[in_port][vc] = head_ok || head_soon;
        head_hot[in_port][vc] = port_hot(head_req.out_port);
        target_hot[in_port][vc] = use_head ? head_hot[in_port][vc]
            : port_hot(second_req.out_port);
      end
    end
  end

  // CHOSEN OLD HEAD
  // Each input serves its old heads one at a time, so an old head keeps its place until it
  // is granted or loses its credit. This bounds the wait of every old head at the input. The
  // next old head is picked a cycle ahead and registered, which keeps the old-head arbiter off
  // the path from the requests to the grants. It leaves out the chosen head, so a grant of
  // that head hands its place on without a gap. A request withdrawn for one cycle after a take
  // at its output or a grant of its VC keeps its place, because a head that lost it there
  // could find its request down in every cycle in which the pick is made.
  logic   [NUM_PORTS-1:0] old_pick_valid;
  logic   [NUM_PORTS-1:0] chosen_now;
  ck_vc_t [NUM_PORTS-1:0] chosen_now_vc;
  logic   [NUM_PORTS-1:0] chosen_keep;
  logic   [NUM_PORTS-1:0] chosen_load;  // chosen head released or granted, take the next pick
  ck_vc_t [NUM_PORTS-1:0] chosen_next_vc;
  logic   [NUM_PORTS-1:0] chosen_blocked;  // a tail hold kept the chosen head from its output
  logic   [NUM_PORTS-1:0] chosen_blocked_now;
  logic   [NUM_PORTS-1:0] old_bid;
  logic   [NUM_PORTS-1:0] out_taken_q;  // take at the output in the cycle before
  logic   [NUM_PORTS-1:0] granted_q;  // grant at the input in the cycle before
  ck_vc_t [NUM_PORTS-1:0] granted_vc_q;

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_old
    logic [$clog2(NUM_VCS)-1:0] pick_index;
    logic [        NUM_VCS-1:0] unused_old_grant;
    logic [        NUM_VCS-1:0] old_other;  // old heads other than a kept chosen one
    logic                       chosen_old;
    ck_port_e                   chosen_port;
    logic                       chosen_withdrawn;

    assign chosen_old = req[in_port][chosen_vc[in_port]][0].old;
    assign chosen_port = req[in_port][chosen_vc[in_port]][0].out_port;
    assign chosen_withdrawn = chosen_old && (out_taken_q[chosen_port]
        || (granted_q[in_port] && granted_vc_q[in_port] == chosen_vc[in_port]));
    assign chosen_keep[in_port] = chosen_valid[in_port]
        && (old_head[in_port][chosen_vc[in_port]] || chosen_withdrawn
            || (hold_valid[in_port] && !hold[in_port].second
                && hold[in_port].in_vc == chosen_vc[in_port]));

    always_comb begin
      old_other = old_head[in_port];
      if (chosen_keep[in_port]) old_other[chosen_vc[in_port]] = 1'b0;
    end

    ck_rr_arb #(
        .N(NUM_VCS)
    ) u_old_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (old_other),
        .advance    (chosen_load[in_port]),
        .grant      (unused_old_grant),
        .grant_idx  (pick_index),
        .grant_valid(old_pick_valid[in_port])
    );

    assign chosen_now[in_port] = chosen_keep[in_port];
    assign chosen_blocked_now[in_port] = chosen_keep[in_port] && chosen_blocked[in_port];
    assign chosen_now_vc[in_port] = chosen_vc[in_port];
    assign chosen_next_vc[in_port] = ck_vc_t'(pick_index);
  end

  // INPUT STAGE
  // A free input offers its chosen old head if that one can bid, else a round-robin pick. A
  // busy input offers its chosen old head, or a round-robin pick when its tail is near, and a
  // busy input that wins an output holds it. Once such a hold has cost the chosen old head an
  // open output, the input makes no more of them until that head is granted. A free input whose
  // hold waits on a late packet offers a round-robin pick for an open output. The pick is
  // granted at once if it wins, and the hold waits for it.
  logic [NUM_PORTS-1:0] in_pick_old;
  ck_vc_t [NUM_PORTS-1:0] in_pick_vc;
  logic [NUM_PORTS-1:0] in_rr_used;
  logic [NUM_PORTS-1:0] in_soon_used;
  logic [NUM_PORTS-1:0] in_won;  // granted or held this cycle
  logic [NUM_PORTS-1:0] hold_start;  // winner holds its output
  ck_vc_req_t [NUM_PORTS-1:0] pick_req;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] pick_hot;  // [input][output]
  logic [NUM_PORTS-1:0] pick_second;

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_input
    logic [        NUM_VCS-1:0] rr_grant;
    logic [$clog2(NUM_VCS)-1:0] rr_index;
    logic                       rr_valid;
    logic [        NUM_VCS-1:0] soon_grant;
    logic [      NUM_PORTS-1:0] rr_hot;
    logic [      NUM_PORTS-1:0] soon_hot;
    logic [$clog2(NUM_VCS)-1:0] soon_index;
    logic                       soon_valid;

    ck_rr_arb #(
        .N       (NUM_VCS),
        .PARALLEL(1'b1)
    ) u_rr_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (vc_bid[in_port]),
        .advance    (in_won[in_port] && in_rr_used[in_port]),
        .grant      (rr_grant),
        .grant_idx  (rr_index),
        .grant_valid(rr_valid)
    );

    ck_rr_arb #(
        .N       (NUM_VCS),
        .PARALLEL(1'b1)
    ) u_soon_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (vc_soon_bid[in_port]),
        .advance    (in_won[in_port] && in_soon_used[in_port]),
        .grant      (soon_grant),
        .grant_idx  (soon_index),
        .grant_valid(soon_valid)
    );

    assign old_bid[in_port] = chosen_now[in_port] && old_ready[in_port][chosen_now_vc[in_port]];

    always_comb begin
      in_pick_old[in_port]  = 1'b0;
      in_rr_used[in_port]   = 1'b0;
      in_soon_used[in_port] = 1'b0;
      in_pick_vc[in_port]   = chosen_now_vc[in_port];
      if (!hold_valid[in_port]) begin
        if (old_bid[in_port]) begin
          in_pick_old[in_port] = 1'b1;
        end else if ((in_free[in_port] || (in_near[in_port] && !chosen_blocked_now[in_port]))
                     && rr_valid) begin
          in_rr_used[in_port] = 1'b1;
          in_pick_vc[in_port] = ck_vc_t'(rr_index);
        end else if ((in_free[in_port] || in_soon[in_port]) && !chosen_blocked_now[in_port]
                     && soon_valid) begin
          in_soon_used[in_port] = 1'b1;
          in_pick_vc[in_port]   = ck_vc_t'(soon_index);
        end
      end else if (hold_late[in_port] && !old_bid[in_port] && rr_valid) begin
        in_rr_used[in_port] = 1'b1;
        in_pick_vc[in_port] = ck_vc_t'(rr_index);
      end
    end

    // The requested output is formed one-hot from the arbiter grants, so the output stage
    // does not wait for an encoded VC number.
    always_comb begin
      rr_hot   = '0;
      soon_hot = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (rr_grant[vc]) rr_hot = rr_hot | target_hot[in_port][vc];
        if (soon_grant[vc]) soon_hot = soon_hot | target_hot[in_port][vc];
      end
      pick_hot[in_port] = '0;
      if (in_pick_old[in_port]) pick_hot[in_port] = head_hot[in_port][chosen_now_vc[in_port]];
      else if (in_rr_used[in_port]) pick_hot[in_port] = rr_hot;
      else if (in_soon_used[in_port]) pick_hot[in_port] = soon_hot;
    end

    // The picked request is selected from the arbiter grants in parallel with the VC number.
    // An old pick always names the head, whose output may be open or soon.
    always_comb begin
      ck_vc_req_t rr_req;
      ck_vc_req_t soon_req;
      logic       rr_second;
      logic       soon_second;
      rr_req      = '0;
      soon_req    = '0;
      rr_second   = 1'b0;
      soon_second = 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (rr_grant[vc]) begin
          rr_req    = rr_req | vc_target[in_port][vc];
          rr_second = rr_second | vc_second[in_port][vc];
        end
        if (soon_grant[vc]) begin
          soon_req    = soon_req | vc_target[in_port][vc];
          soon_second = soon_second | vc_second[in_port][vc];
        end
      end
      if (in_rr_used[in_port]) begin
        pick_req[in_port]    = rr_req;
        pick_second[in_port] = rr_second;
      end else if (in_soon_used[in_port]) begin
        pick_req[in_port]    = soon_req;
        pick_second[in_port] = soon_second;
      end else if (in_pick_old[in_port]) begin
        pick_req[in_port]    = req[in_port][chosen_now_vc[in_port]][0];
        pick_second[in_port] = 1'b0;
      end else begin
        pick_req[in_port]    = vc_target[in_port][chosen_now_vc[in_port]];
        pick_second[in_port] = vc_second[in_port][chosen_now_vc[in_port]];
      end
    end
  end

  // OUTPUT STAGE
  // Old picks win over the rest through two round-robin arbiters per output. A near input's
  // pick counts only when no free input asked for the output in the cycle before. The registered
  // test keeps the reduction over free picks off the arbitration path.
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req;  // [output][input]
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_old;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_win;  // [output][input], one-hot
  logic  [NUM_PORTS-1:0]                out_win_valid;
  logic  [NUM_PORTS-1:0]                out_taken;  // winner on an enabled output
  port_t [NUM_PORTS-1:0]                unused_win_input;

  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req_free;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req_near;
  logic  [NUM_PORTS-1:0]                out_free_asked;  // a free input picked it last cycle

  always_comb begin
    out_req_free = '0;
    out_req_near = '0;
    out_old      = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        out_old[out_port][in_port] = in_pick_old[in_port] && pick_hot[in_port][out_port];
        if (in_free[in_port] || in_pick_old[in_port]) begin
          out_req_free[out_port][in_port] = pick_hot[in_port][out_port];
        end else begin
          out_req_near[out_port][in_port] = pick_hot[in_port][out_port];
        end
      end
    end
    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      out_req[out_port] = out_req_free[out_port]
          | (out_free_asked[out_port] ? '0 : out_req_near[out_port]);
    end
  end

  assign out_taken = out_win_valid & out_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_free_asked <= '0;
    end else begin
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        out_free_asked[out_port] <= out_req_free[out_port] != '0;
      end
    end
  end

  for (genvar out_port = 0; out_port < NUM_PORTS; out_port++) begin : g_output
    ck_age_arb #(
        .N       (NUM_PORTS),
        .PARALLEL(1'b1)
    ) u_age_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (out_req[out_port]),
        .old        (out_old[out_port]),
        .advance    (out_enable[out_port]),
        .grant      (out_win[out_port]),
        .grant_idx  (unused_win_input[out_port]),
        .grant_valid(out_win_valid[out_port])
    );
  end

  // GRANTS, TAKES AND HOLDS
  // A winner whose input is busy, or whose output frees only soon, becomes a hold: its credit
  // is taken now, and the grant follows without a second take once input and output are free.
  logic      [NUM_PORTS-1:0] hold_grant;
  logic      [NUM_PORTS-1:0] hold_out_free;
  ck_grant_t [NUM_PORTS-1:0] hold_next;
  flits_t    [NUM_PORTS-1:0] hold_flits_next;

  always_comb begin
    grant           = '0;
    take            = '0;
    hold_start      = '0;
    hold_next       = hold;
    hold_flits_next = hold_flits;
    in_won          = '0;
    // An input asks one output, so at most one output picks it. Its grant fields are its own
    // pick, or its hold, and only the valid bit waits for the output stage. A hold gives way in
    // the cycle in which its input picks, which is known before the output stage, and in the
    // cycle after a grant to its own VC, because the input buffer takes that packet off the
    // list only then.
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      ck_grant_t chosen;
      logic      won_now;
      port_t     pick_port;
      chosen    = '0;
      won_now   = 1'b0;
      pick_port = '0;
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        if (pick_hot[in_port][out_port]) pick_port = pick_port | port_t'(out_port);
        if (out_taken[out_port] && out_win[out_port][in_port]) begin
          won_now         = won_now || out_now[out_port];
          in_won[in_port] = 1'b1;
        end
      end
      chosen.out_port = ck_port_e'(pick_port);
      chosen.valid = 1'b1;
      chosen.in_vc = in_pick_vc[in_port];
      chosen.second = pick_second[in_port];
      chosen.out_vc = pick_req[in_port].out_vc;
      hold_out_free[in_port] = !out_joined[hold[in_port].out_port]
          || out_freeing[hold[in_port].out_port];
      hold_grant[in_port] = hold_valid[in_port] && in_now[in_port] && hold_out_free[in_port]
          && !in_rr_used[in_port] && !hold_vc_fresh[in_port];
      if (hold_valid[in_port] && !in_rr_used[in_port]) begin
        grant[in_port]       = hold[in_port];
        grant[in_port].valid = hold_grant[in_port];
      end else begin
        grant[in_port]       = chosen;
        grant[in_port].valid = in_now[in_port] && won_now;
      end
      hold_start[in_port] = in_won[in_port] && !(in_now[in_port] && won_now);
      if (hold_start[in_port]) begin
        hold_next[in_port] = chosen;
        hold_flits_next[in_port] = flits_t'(pick_req[in_port].len) + 1'b1;
      end
    end

    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      take[out_port].valid    = out_taken[out_port];
      take[out_port].out_port = ck_port_e'(out_port);
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (out_win[out_port][in_port]) begin
          take[out_port].in_vc  = take[out_port].in_vc | in_pick_vc[in_port];
          take[out_port].second = take[out_port].second | pick_second[in_port];
          take[out_port].out_vc = take[out_port].out_vc | pick_req[in_port].out_vc;
        end
      end
    end
  end

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_chosen_load
    assign chosen_load[in_port] = !chosen_keep[in_port]
        || (grant[in_port].valid && !grant[in_port].second
            && grant[in_port].in_vc == chosen_vc[in_port]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_joined       <= '0;
      in_output       <= '0;
      out_joined      <= '0;
      out_held        <= '0;
      hold_valid      <= '0;
      hold            <= '0;
      hold_flits      <= '0;
      in_remaining    <= '0;
      chosen_valid    <= '0;
      chosen_blocked  <= '0;
      chosen_vc       <= '0;
      out_was_enabled <= '0;
      hold_vc_fresh   <= '0;
      out_taken_q     <= '0;
      granted_q       <= '0;
      granted_vc_q    <= '0;
    end else begin
      out_was_enabled <= out_enable;
      out_taken_q     <= out_taken;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        granted_q[in_port]    <= grant[in_port].valid;
        granted_vc_q[in_port] <= grant[in_port].in_vc;
      end
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        hold_vc_fresh[in_port] <= grant[in_port].valid && hold_valid[in_port]
            && grant[in_port].in_vc == hold[in_port].in_vc;
      end
      hold <= hold_next;
      hold_flits <= hold_flits_next;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (hold_grant[in_port]) in_remaining[in_port] <= hold_flits[in_port];
        else if (grant[in_port].valid) begin
          in_remaining[in_port] <= flits_t'(pick_req[in_port].len) + 1'b1;
        end else if (in_remaining[in_port] != '0) begin
          in_remaining[in_port] <= in_remaining[in_port] - 1'b1;
        end
      end
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (in_joined[in_port] && in_last[in_port]) begin
          in_joined[in_port]             <= 1'b0;
          out_joined[in_output[in_port]] <= 1'b0;
        end
      end
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (grant[in_port].valid) begin
          in_joined[in_port]                  <= 1'b1;
          in_output[in_port]                  <= grant[in_port].out_port;
          out_joined[grant[in_port].out_port] <= 1'b1;
        end
        if (hold_grant[in_port]) begin
          hold_valid[in_port]              <= 1'b0;
          out_held[hold[in_port].out_port] <= 1'b0;
        end
        if (hold_start[in_port]) begin
          hold_valid[in_port]                   <= 1'b1;
          out_held[hold_next[in_port].out_port] <= 1'b1;
        end
        if (chosen_load[in_port]) begin
          chosen_valid[in_port]   <= old_pick_valid[in_port];
          chosen_vc[in_port]      <= chosen_next_vc[in_port];
          chosen_blocked[in_port] <= 1'b0;
        end else begin
          chosen_blocked[in_port] <= chosen_blocked_now[in_port]
              || (hold_valid[in_port] && old_bid[in_port]);
        end
      end
    end
  end

  assign out_busy = out_joined | out_held;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] grant_matrix;  // [input][output]

  always_comb begin
    grant_matrix = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (grant[in_port].valid) grant_matrix[in_port][grant[in_port].out_port] = 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    logic [NUM_PORTS-1:0] grants_to_output;
    for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_column
      assign grants_to_output[in_port] = grant_matrix[in_port][port];
    end

    a_one_grant_per_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants_to_output));
    a_grant_input_free :
    assert property (@(posedge clk) disable iff (!rst_n) grant[port].valid |-> in_now[port]);
    a_grant_output_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port].valid |-> !out_joined[grant[port].out_port] || out_freeing[grant[port].out_port]);
    a_joined_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_joined[port] && !out_freeing[port]
      |-> !grants_to_output[port] && (!take[port].valid || out_soon[port]));
    a_held_owner_only :
    assert property (@(posedge clk) disable iff (!rst_n) out_held[port] |-> !take[port].valid);
    a_take_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      take[port].valid |-> take[port].out_port == ck_port_e'(port));
    a_take_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) take[port].valid |-> out_enable[port]);
    a_last_when_joined :
    assert property (@(posedge clk) disable iff (!rst_n) in_last[port] |-> in_joined[port]);
    a_busy_matches :
    assert property (@(posedge clk) disable iff (!rst_n) in_busy[port] == in_joined[port]);
    a_one_hold_per_input :
    assert property (@(posedge clk) disable iff (!rst_n) hold_start[port] |-> !hold_valid[port]);
    a_second_not_head_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port].valid && grant[port].second
      |-> !head_ports[port][grant[port].in_vc][grant[port].out_port]);
  end
`endif

endmodule
