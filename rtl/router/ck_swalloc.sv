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
    output ck_grant_t [NUM_PORTS-1:0] grant,  // per input, to the ibuf
    output ck_grant_t [NUM_PORTS-1:0] take,  // per output, to the obuf
    output logic [NUM_PORTS-1:0] out_busy  // per output, registered
);

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [LEN_W:0] flits_t;

  // A busy input this close to its tail may reserve an output that no free input wants.
  localparam flits_t NEAR_FLITS = 2;

  if (CFG.num_ports != NUM_PORTS || CFG.num_vcs != NUM_VCS) begin : g_config_check
    $error("ck_swalloc is built for %0d ports of %0d VCs", NUM_PORTS, NUM_VCS);
  end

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
  // An input or output whose tail is read this cycle is free for a grant now.
  logic      [NUM_PORTS-1:0] in_free;
  logic      [NUM_PORTS-1:0] in_near;
  logic      [NUM_PORTS-1:0] out_freeing;
  logic      [NUM_PORTS-1:0] out_open;

  always_comb begin
    out_freeing = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      in_free[in_port] = !in_joined[in_port] || in_last[in_port];
      in_near[in_port] = !in_free[in_port] && in_remaining[in_port] <= NEAR_FLITS;
      if (in_joined[in_port] && in_last[in_port]) out_freeing[in_output[in_port]] = 1'b1;
    end
    out_open = (~out_joined | out_freeing) & ~out_held;
  end

  // BIDS PER VC
  // A VC bids with its head, or with its second packet while the head is blocked on an output
  // that is not open and the second is bound for a port the head could never take.
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] vc_bid;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] vc_second;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0] vc_target;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] old_head;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        ck_vc_req_t head_req;
        ck_vc_req_t second_req;
        logic       head_ok;
        logic       second_ok;
        head_req = req[in_port][vc][0];
        second_req = req[in_port][vc][1];
        head_ok = head_req.valid && out_open[head_req.out_port];
        second_ok  = second_req.valid && head_req.valid && !out_open[head_req.out_port]
                  && !head_ports[in_port][vc][second_req.out_port]
                  && out_open[second_req.out_port];
        vc_bid[in_port][vc] = head_ok || second_ok;
        vc_second[in_port][vc] = !head_ok;
        vc_target[in_port][vc] = head_ok ? head_req : second_req;
        old_head[in_port][vc] = head_req.valid && head_req.old;
      end
    end
  end

  // CHOSEN OLD HEAD
  // Each input serves its old heads one at a time, so an old head keeps its place until it
  // is granted or loses its credit. This bounds the wait of every old head at the input.
  logic   [NUM_PORTS-1:0] old_pick_valid;
  logic   [NUM_PORTS-1:0] chosen_now;
  ck_vc_t [NUM_PORTS-1:0] chosen_now_vc;
  logic   [NUM_PORTS-1:0] chosen_keep;
  logic   [NUM_PORTS-1:0] chosen_blocked;  // a tail hold kept the chosen head from its output
  logic   [NUM_PORTS-1:0] chosen_blocked_now;
  logic   [NUM_PORTS-1:0] old_bid;

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_old
    logic [$clog2(NUM_VCS)-1:0] pick_index;
    logic [        NUM_VCS-1:0] unused_old_grant;

    assign chosen_keep[in_port] = chosen_valid[in_port]
        && (old_head[in_port][chosen_vc[in_port]]
            || (hold_valid[in_port] && !hold[in_port].second
                && hold[in_port].in_vc == chosen_vc[in_port]));

    ck_rr_arb #(
        .N(NUM_VCS)
    ) u_old_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (old_head[in_port]),
        .advance    (!chosen_keep[in_port]),
        .grant      (unused_old_grant),
        .grant_idx  (pick_index),
        .grant_valid(old_pick_valid[in_port])
    );

    assign chosen_now[in_port] = chosen_keep[in_port] || old_pick_valid[in_port];
    assign chosen_blocked_now[in_port] = chosen_keep[in_port] && chosen_blocked[in_port];
    assign chosen_now_vc[in_port] = chosen_keep[in_port] ? chosen_vc[in_port] : ck_vc_t'(pick_index);
  end

  // INPUT STAGE
  // A free input offers its chosen old head if that one can bid, else a round-robin pick. A
  // busy input offers its chosen old head, or a round-robin pick when its tail is near, and a
  // busy input that wins an output holds it. Once such a hold has cost the chosen old head an
  // open output, the input makes no more of them until that head is granted.
  logic   [NUM_PORTS-1:0] in_pick_valid;
  logic   [NUM_PORTS-1:0] in_pick_old;
  ck_vc_t [NUM_PORTS-1:0] in_pick_vc;
  logic   [NUM_PORTS-1:0] in_rr_used;
  logic   [NUM_PORTS-1:0] in_granted;  // normal grant this cycle
  logic   [NUM_PORTS-1:0] hold_start;  // busy winner holds its output

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_input
    logic [        NUM_VCS-1:0] unused_rr_grant;
    logic [$clog2(NUM_VCS)-1:0] rr_index;
    logic                       rr_valid;

    ck_rr_arb #(
        .N(NUM_VCS)
    ) u_rr_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (vc_bid[in_port]),
        .advance    ((in_granted[in_port] || hold_start[in_port]) && in_rr_used[in_port]),
        .grant      (unused_rr_grant),
        .grant_idx  (rr_index),
        .grant_valid(rr_valid)
    );

    assign old_bid[in_port] = chosen_now[in_port] && vc_bid[in_port][chosen_now_vc[in_port]]
                  && !vc_second[in_port][chosen_now_vc[in_port]];

    always_comb begin
      in_pick_valid[in_port] = 1'b0;
      in_pick_old[in_port]   = 1'b0;
      in_rr_used[in_port]    = 1'b0;
      in_pick_vc[in_port]    = chosen_now_vc[in_port];
      if (!hold_valid[in_port]) begin
        if (old_bid[in_port]) begin
          in_pick_valid[in_port] = 1'b1;
          in_pick_old[in_port]   = 1'b1;
        end else if ((in_free[in_port] || (in_near[in_port] && !chosen_blocked_now[in_port]))
                     && rr_valid) begin
          in_pick_valid[in_port] = 1'b1;
          in_rr_used[in_port]    = 1'b1;
          in_pick_vc[in_port]    = ck_vc_t'(rr_index);
        end
      end
    end
  end

  // OUTPUT STAGE
  // Old picks win over the rest through two round-robin arbiters per output. A near input's
  // pick counts only when no free input asks for the output.
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req;  // [output][input]
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_old;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] unused_out_win;
  logic  [NUM_PORTS-1:0]                out_win_valid;
  port_t [NUM_PORTS-1:0]                out_win_input;

  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req_free;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] out_req_near;

  always_comb begin
    out_req_free = '0;
    out_req_near = '0;
    out_old      = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      port_t target;
      target = vc_target[in_port][in_pick_vc[in_port]].out_port;
      out_old[target][in_port] = in_pick_old[in_port];
      if (in_free[in_port] || in_pick_old[in_port]) begin
        out_req_free[target][in_port] = in_pick_valid[in_port];
      end else begin
        out_req_near[target][in_port] = in_pick_valid[in_port];
      end
    end
    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      out_req[out_port] = out_req_free[out_port]
          | (out_req_free[out_port] == '0 ? out_req_near[out_port] : '0);
    end
  end

  for (genvar out_port = 0; out_port < NUM_PORTS; out_port++) begin : g_output
    ck_age_arb #(
        .N(NUM_PORTS)
    ) u_age_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (out_req[out_port]),
        .old        (out_old[out_port]),
        .advance    (1'b1),
        .grant      (unused_out_win[out_port]),
        .grant_idx  (out_win_input[out_port]),
        .grant_valid(out_win_valid[out_port])
    );
  end

  // GRANTS, TAKES AND HOLDS
  // A winner whose input is busy becomes a hold: its credit is taken now, the output stays
  // idle, and the grant follows without a second take as soon as the input frees.
  logic      [NUM_PORTS-1:0] hold_grant;
  ck_grant_t [NUM_PORTS-1:0] hold_next;
  flits_t    [NUM_PORTS-1:0] hold_flits_next;

  always_comb begin
    grant           = '0;
    take            = '0;
    hold_start      = '0;
    hold_next       = hold;
    hold_flits_next = hold_flits;
    in_granted      = '0;
    hold_grant      = hold_valid & in_free;

    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (hold_grant[in_port]) grant[in_port] = hold[in_port];
    end

    for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
      port_t     winner;
      ck_grant_t chosen;
      winner          = out_win_input[out_port];
      chosen.valid    = 1'b1;
      chosen.in_vc    = in_pick_vc[winner];
      chosen.second   = vc_second[winner][in_pick_vc[winner]];
      chosen.out_port = ck_port_e'(out_port);
      chosen.out_vc   = vc_target[winner][in_pick_vc[winner]].out_vc;
      if (out_win_valid[out_port]) begin
        take[out_port] = chosen;
        if (in_free[winner]) begin
          grant[winner]      = chosen;
          in_granted[winner] = 1'b1;
        end else begin
          hold_start[winner] = 1'b1;
          hold_next[winner] = chosen;
          hold_flits_next[winner] = flits_t'(vc_target[winner][in_pick_vc[winner]].len) + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_joined      <= '0;
      in_output      <= '0;
      out_joined     <= '0;
      out_held       <= '0;
      hold_valid     <= '0;
      hold           <= '0;
      hold_flits     <= '0;
      in_remaining   <= '0;
      chosen_valid   <= '0;
      chosen_blocked <= '0;
      chosen_vc      <= '0;
    end else begin
      hold <= hold_next;
      hold_flits <= hold_flits_next;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (hold_grant[in_port]) in_remaining[in_port] <= hold_flits[in_port];
        else if (grant[in_port].valid) begin
          in_remaining[in_port] <= flits_t'(vc_target[in_port][in_pick_vc[in_port]].len) + 1'b1;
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
        chosen_valid[in_port] <= chosen_now[in_port]
            && !(grant[in_port].valid && !grant[in_port].second
                 && grant[in_port].in_vc == chosen_now_vc[in_port]);
        chosen_vc[in_port] <= chosen_now_vc[in_port];
        chosen_blocked[in_port] <= chosen_blocked_now[in_port]
            || (hold_valid[in_port] && old_bid[in_port]);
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
    assert property (@(posedge clk) disable iff (!rst_n) grant[port].valid |-> in_free[port]);
    a_grant_output_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port].valid |-> !out_joined[grant[port].out_port] || out_freeing[grant[port].out_port]);
    a_joined_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_joined[port] && !out_freeing[port] |-> !grants_to_output[port] && !take[port].valid);
    a_held_owner_only :
    assert property (@(posedge clk) disable iff (!rst_n) out_held[port] |-> !take[port].valid);
    a_take_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      take[port].valid |-> take[port].out_port == ck_port_e'(port));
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
