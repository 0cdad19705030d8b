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
  typedef struct packed {
    logic     valid;
    ck_port_e out_port;
  } ck_bid_port_t;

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

  // Round robin in parallel form, the lowest bid at or above the mask first.
  function automatic logic [NUM_VCS-1:0] rr_pick(input logic [NUM_VCS-1:0] bids,
                                                 input logic [NUM_VCS-1:0] mask);
    for (int index = 0; index < NUM_VCS; index++) begin
      logic wins;
      wins = bids[index];
      for (int other = 0; other < NUM_VCS; other++) begin
        if (other < index) wins &= !bids[other] || (mask[index] && !mask[other]);
        else if (other > index) wins &= !bids[other] || mask[index] || !mask[other];
      end
      rr_pick[index] = wins;
    end
  endfunction

  // Exactly one bit set, from pairs, without a carry chain
  function automatic logic single(input logic [NUM_VCS-1:0] bits);
    logic pair;
    pair = 1'b0;
    for (int index = 0; index < NUM_VCS; index++) begin
      for (int other = index + 1; other < NUM_VCS; other++) pair |= bits[index] && bits[other];
    end
    single = bits != '0 && !pair;
  endfunction

  function automatic ck_vc_t vc_index(input logic [NUM_VCS-1:0] hot);
    vc_index = '0;
    for (int index = 0; index < NUM_VCS; index++) begin
      if (hot[index]) vc_index = vc_index | ck_vc_t'(index);
    end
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
  logic      [NUM_PORTS-1:0] out_idle;  // neither joined nor held
  logic      [NUM_PORTS-1:0] out_open;  // idle in the next cycle, for the picks made now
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
    out_idle = ~out_joined & ~out_held;
    out_soon = out_joined & out_near & ~out_held;
    out_now  = ~out_joined | out_freeing;
  end

  // HEADS OF THIS CYCLE
  // A head that reaches an idle input bids in the cycle after it was written, so this one
  // request is looked at in the cycle of its bid. It bids only when it is the input's only
  // head, which spares an arbiter on the way to the grant. Heads that arrive together are
  // picked in the next cycle.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] old_head;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] head_valid;
  logic [NUM_PORTS-1:0] lone_head;  // exactly one head request at the input
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] lone_hot;  // [input][output], its idle output
  ck_vc_t [NUM_PORTS-1:0] lone_vc;
  ck_vc_req_t [NUM_PORTS-1:0] lone_req;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      lone_hot[in_port] = '0;
      lone_vc[in_port]  = '0;
      lone_req[in_port] = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        head_valid[in_port][vc] = req[in_port][vc][0].valid;
        old_head[in_port][vc]   = req[in_port][vc][0].valid && req[in_port][vc][0].old;
        if (head_valid[in_port][vc]) begin
          lone_hot[in_port] = lone_hot[in_port] | port_hot(req[in_port][vc][0].out_port);
          lone_vc[in_port]  = lone_vc[in_port] | ck_vc_t'(vc);
          lone_req[in_port] = lone_req[in_port] | req[in_port][vc][0];
        end
      end
      lone_head[in_port] = single(head_valid[in_port]);
      lone_hot[in_port]  = lone_hot[in_port] & out_idle;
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
    logic     [$clog2(NUM_VCS)-1:0] pick_index;
    logic     [        NUM_VCS-1:0] unused_old_grant;
    logic     [        NUM_VCS-1:0] old_other;  // old heads other than a kept chosen one
    logic                           chosen_old;
    ck_port_e                       chosen_port;
    logic                           chosen_withdrawn;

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

    assign chosen_blocked_now[in_port] = chosen_valid[in_port] && chosen_blocked[in_port];
    assign chosen_next_vc[in_port] = ck_vc_t'(pick_index);
  end

  // REGISTERED PICK
  // Each input bids with one requester picked in the cycle before (see NEXT PICKS): its chosen
  // old head, a round-robin pick for an open output, or a pick for an output that frees soon.
  // The pick bids if the output is still free enough and the input is in a state to take it,
  // which registered state alone decides. Whether its request still stands for the same
  // output is known only late, so a pick whose request has gone or moved may win the output
  // and is then neither granted nor taken. That costs the output one cycle, which is rare,
  // because an output taken in the cycle of the pick was already left out of it.
  logic       [NUM_PORTS-1:0]                cand_valid;
  logic       [NUM_PORTS-1:0]                cand_old;  // the chosen old head
  logic       [NUM_PORTS-1:0]                cand_soon;  // for an output that frees soon
  ck_vc_t     [NUM_PORTS-1:0]                cand_vc;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0] cand_vc_hot;
  logic       [NUM_PORTS-1:0]                cand_second;
  ck_port_e   [NUM_PORTS-1:0]                cand_port;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] cand_hot;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0] rr_mask;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0] soon_mask;
  logic       [NUM_PORTS-1:0]                cand_fit;  // output and input still suit it
  logic       [NUM_PORTS-1:0]                cand_live;
  logic       [NUM_PORTS-1:0]                cand_stands;  // its request stands unchanged
  ck_vc_req_t [NUM_PORTS-1:0]                cand_req;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      logic [NUM_PORTS-1:0] cand_head_ports;
      logic [NUM_PORTS-1:0] cand_outputs;  // outputs the pick may still bid for
      logic                 cand_hold_vc;
      logic                 cand_input_ok;
      cand_req[in_port] = '0;
      cand_head_ports   = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (cand_vc_hot[in_port][vc]) begin
          cand_req[in_port] = cand_req[in_port] | req[in_port][vc][cand_second[in_port]];
          cand_head_ports   = cand_head_ports | head_ports[in_port][vc];
        end
      end
      cand_hold_vc = hold_valid[in_port] && hold[in_port].in_vc == cand_vc[in_port]
          && (hold[in_port].second || !cand_second[in_port]);
      cand_outputs = cand_hold_vc ? '0 : out_idle;
      if (cand_old[in_port] || cand_soon[in_port]) cand_outputs = cand_outputs | out_soon;
      if (hold_valid[in_port]) begin
        cand_input_ok = hold_late[in_port] && !cand_old[in_port] && !cand_soon[in_port];
      end else if (cand_old[in_port]) begin
        cand_input_ok = 1'b1;
      end else if (cand_soon[in_port]) begin
        cand_input_ok = (in_free[in_port] || in_soon[in_port]) && !chosen_blocked_now[in_port];
      end else begin
        cand_input_ok = in_free[in_port] || (in_near[in_port] && !chosen_blocked_now[in_port]);
      end
      cand_fit[in_port] = cand_valid[in_port] && (cand_hot[in_port] & cand_outputs) != '0
          && (!cand_second[in_port] || (cand_hot[in_port] & out_was_enabled) != '0);
      cand_stands[in_port] = cand_req[in_port].valid
          && cand_req[in_port].out_port == cand_port[in_port]
          && (!cand_second[in_port] || (cand_hot[in_port] & cand_head_ports) == '0);
      cand_live[in_port] = cand_fit[in_port] && cand_input_ok;
    end
  end

  // INPUT STAGE
  // An input offers its registered pick, or, when it is free, holds nothing and has no pick,
  // its only head if that one is bound for an idle output. A busy input that wins an output
  // holds it. Once such a hold has cost the chosen old head an open output, the input makes no
  // more of them until that head is granted. A free input whose hold waits on a late packet
  // offers its round-robin pick for an open output. The pick is granted at once if it wins,
  // and the hold waits for it.
  logic [NUM_PORTS-1:0] in_pick_old;
  ck_vc_t [NUM_PORTS-1:0] in_pick_vc;
  logic [NUM_PORTS-1:0] in_rr_used;
  logic [NUM_PORTS-1:0] in_lone_used;
  logic [NUM_PORTS-1:0] in_soon_used;
  logic [NUM_PORTS-1:0] in_won;  // granted or held this cycle
  logic [NUM_PORTS-1:0] hold_start;  // winner holds its output
  ck_vc_req_t [NUM_PORTS-1:0] pick_req;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] pick_hot;  // [input][output]
  logic [NUM_PORTS-1:0] pick_second;

  logic [NUM_PORTS-1:0] pick_ok;  // the request behind the pick stands, known late

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      logic lone_ok;
      lone_ok = in_free[in_port] && !hold_valid[in_port] && !cand_valid[in_port]
          && lone_head[in_port];
      pick_ok[in_port] = lone_ok || cand_stands[in_port];
      old_bid[in_port] = cand_fit[in_port] && cand_stands[in_port] && cand_old[in_port];
      in_pick_old[in_port] = cand_live[in_port] && cand_old[in_port];
      in_soon_used[in_port] = cand_live[in_port] && cand_soon[in_port];
      in_lone_used[in_port] = lone_ok && lone_hot[in_port] != '0;
      in_rr_used[in_port]   = (cand_live[in_port] && !cand_old[in_port] && !cand_soon[in_port])
          || in_lone_used[in_port];
      if (lone_ok) begin
        pick_hot[in_port]    = lone_hot[in_port];
        pick_req[in_port]    = lone_req[in_port];
        pick_second[in_port] = 1'b0;
        in_pick_vc[in_port]  = lone_vc[in_port];
      end else begin
        pick_hot[in_port]    = cand_live[in_port] ? cand_hot[in_port] : '0;
        pick_req[in_port]    = cand_req[in_port];
        pick_second[in_port] = cand_second[in_port];
        in_pick_vc[in_port]  = cand_vc[in_port];
      end
    end
  end

  // OUTPUT STAGE
  // Old picks win over the rest through two round-robin arbiters per output. A near input's
  // pick counts only when no free input asked for the output in the cycle before. The registered
  // test keeps the reduction over free picks off the arbitration path. The arbiters move on
  // past a winner whose request turned out not to stand, so that winner keeps no other input
  // from its turn.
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

  always_comb begin
    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      out_taken[out_port] = out_win_valid[out_port] && out_enable[out_port]
          && (out_win[out_port] & pick_ok) != '0;
    end
  end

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
      // The input's own late test is applied after the OR over outputs, off the arbiter path.
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        if (pick_hot[in_port][out_port]) pick_port = pick_port | port_t'(out_port);
        if (out_enable[out_port] && out_win[out_port][in_port]) begin
          won_now         = won_now || out_now[out_port];
          in_won[in_port] = 1'b1;
        end
      end
      won_now = won_now && pick_ok[in_port];
      in_won[in_port] = in_won[in_port] && pick_ok[in_port];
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

  // NEXT PICKS
  // The pick for the next cycle is made from this cycle's requests and registered. An output
  // that has a bid now and is enabled will be taken, so it is not open for the pick, which
  // turns a bid lost here into a pick for another output. A VC bids with its head, or with its
  // second packet while the head is blocked on an output that is not open and the second is
  // bound for a port the head could never take. Bids for open outputs come first, and a VC
  // with none may bid for an output that frees soon. The VC of a hold offers neither its head
  // nor, when the hold is for its second packet, its second, because the hold's grant names the
  // packet by its place in the list. The chosen old head of the next cycle comes first when
  // its output is open or frees soon. A take of that output in this cycle does not hold it
  // back, because the take is most often another input's bid that the old head would beat in
  // the next cycle, and leaving it out would let such bids keep the old head from ever bidding.
  // For the same reason an old head whose request is down for the cycle after a take at its
  // output is picked, as its request is back in the cycle of the bid.
  // The input's state in the next cycle is taken as if it won nothing now, because an input
  // that wins is busy for its packet.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] vc_bid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] vc_soon_bid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] vc_second;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] vc_soon_second;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] vc_old_ready;
  logic [NUM_PORTS-1:0] out_near_next;  // joined input near its tail in the next cycle
  logic [NUM_PORTS-1:0] out_soon_next;
  logic [NUM_PORTS-1:0] out_reach;  // open or soon in the next cycle unless taken now

  always_comb begin
    out_near_next = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (in_joined[in_port] && in_remaining[in_port] <= OUT_NEAR_FLITS + 1) begin
        out_near_next[in_output[in_port]] = 1'b1;
      end
    end
    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      logic taking;
      taking = (out_req[out_port] & pick_ok) != '0 && out_enable[out_port];
      out_open[out_port] = (out_idle[out_port] || (out_freeing[out_port] && !out_held[out_port]))
          && !taking;
      out_soon_next[out_port] = out_joined[out_port] && !out_freeing[out_port]
          && out_near_next[out_port] && !out_held[out_port] && !taking;
      out_reach[out_port] = !out_held[out_port]
          && (!out_joined[out_port] || out_freeing[out_port] || out_near_next[out_port]);
    end
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        ck_bid_port_t head_req;
        ck_bid_port_t second_req;
        logic         head_ok;
        logic         second_ok;
        logic         head_soon;
        logic         second_soon;
        logic         hold_here;
        head_req = '{valid: req[in_port][vc][0].valid, out_port: req[in_port][vc][0].out_port};
        second_req = '{valid: req[in_port][vc][1].valid, out_port: req[in_port][vc][1].out_port};
        hold_here = hold_valid[in_port] && hold[in_port].in_vc == ck_vc_t'(vc);
        head_ok = head_req.valid && out_open[head_req.out_port] && !hold_here;
        second_ok  = second_req.valid && head_req.valid && !out_open[head_req.out_port]
                  && !(hold_here && hold[in_port].second)
                  && !head_ports[in_port][vc][second_req.out_port]
                  && out_was_enabled[second_req.out_port]
                  && out_open[second_req.out_port];
        head_soon = head_req.valid && out_soon_next[head_req.out_port];
        second_soon = second_req.valid && head_req.valid && !out_open[head_req.out_port]
            && !out_soon_next[head_req.out_port] && !head_ports[in_port][vc][second_req.out_port]
            && out_soon_next[second_req.out_port] && out_was_enabled[second_req.out_port];
        vc_bid[in_port][vc] = head_ok || second_ok;
        vc_soon_bid[in_port][vc] = head_soon || second_soon;
        vc_second[in_port][vc] = !head_ok;
        vc_soon_second[in_port][vc] = !head_soon;
        vc_old_ready[in_port][vc] = (head_req.valid || out_taken_q[head_req.out_port])
            && req[in_port][vc][0].old && out_reach[head_req.out_port];
      end
    end
  end

  logic     [NUM_PORTS-1:0]              next_valid;
  logic     [NUM_PORTS-1:0]              next_old;
  logic     [NUM_PORTS-1:0]              next_soon;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0] next_vc_hot;
  logic     [NUM_PORTS-1:0]              next_second;
  ck_port_e [NUM_PORTS-1:0]              next_port;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      logic   [NUM_VCS-1:0] rr_grant;
      logic   [NUM_VCS-1:0] soon_grant;
      ck_vc_t               old_vc;
      logic                 old_ready;
      logic                 rr_next;  // a round-robin pick may bid in the next cycle
      logic                 soon_next;
      logic   [ PORT_W-1:0] port;
      rr_grant = rr_pick(vc_bid[in_port], rr_mask[in_port]);
      soon_grant = rr_pick(vc_soon_bid[in_port], soon_mask[in_port]);
      old_vc = chosen_load[in_port] ? chosen_next_vc[in_port] : chosen_vc[in_port];
      old_ready = (chosen_load[in_port] ? old_pick_valid[in_port] : chosen_valid[in_port])
          && vc_old_ready[in_port][old_vc];
      rr_next = in_now[in_port] || in_remaining[in_port] <= NEAR_FLITS + 1;
      soon_next = in_now[in_port] || in_remaining[in_port] <= SOON_FLITS + 1;
      next_old[in_port] = old_ready;
      next_soon[in_port] = !old_ready && !(rr_next && rr_grant != '0) && soon_next
          && soon_grant != '0;
      if (next_old[in_port]) next_vc_hot[in_port] = NUM_VCS'(1) << old_vc;
      else if (next_soon[in_port]) next_vc_hot[in_port] = soon_grant;
      else next_vc_hot[in_port] = rr_grant;
      next_valid[in_port] = next_vc_hot[in_port] != '0;
      next_second[in_port] = 1'b0;
      port = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        logic second;
        second = !next_old[in_port] && (next_soon[in_port] ? vc_soon_second[in_port][vc]
                                                           : vc_second[in_port][vc]);
        if (next_vc_hot[in_port][vc]) begin
          next_second[in_port] = next_second[in_port] | second;
          port = port | req[in_port][vc][second].out_port;
        end
      end
      next_port[in_port] = ck_port_e'(port);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid  <= '0;
      cand_old    <= '0;
      cand_soon   <= '0;
      cand_vc     <= '0;
      cand_vc_hot <= '0;
      cand_second <= '0;
      cand_port   <= '0;
      cand_hot    <= '0;
      rr_mask     <= '1;
      soon_mask   <= '1;
    end else begin
      cand_valid  <= next_valid;
      cand_old    <= next_old;
      cand_soon   <= next_soon;
      cand_vc_hot <= next_vc_hot;
      cand_second <= next_second;
      cand_port   <= next_port;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        cand_vc[in_port]  <= vc_index(next_vc_hot[in_port]);
        cand_hot[in_port] <= port_hot(next_port[in_port]);
        if (in_won[in_port] && in_rr_used[in_port] && !in_lone_used[in_port]) begin
          rr_mask[in_port] <= ~((cand_vc_hot[in_port] << 1) - 1'b1);
        end
        if (in_won[in_port] && in_soon_used[in_port]) begin
          soon_mask[in_port] <= ~((cand_vc_hot[in_port] << 1) - 1'b1);
        end
      end
    end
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
