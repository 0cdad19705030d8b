// Switch allocator with any requests, and inputs that read their packets at one flit a cycle.
module ck_swalloc_formal
  import ck_pkg::*;
(
    input logic                                            clk,
    input ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]    req_in,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports,
    input logic       [NUM_PORTS-1:0]                      last_in,
    input logic       [NUM_PORTS-1:0]                      out_enable_in,
    input logic       [PORT_W-1:0]                         watch_port,
    input ck_vc_t                                          watch_vc
);

  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned ACTIVE_VC[2] = '{3, 8};
  localparam logic [NUM_PORTS-1:0] ACTIVE_INPUTS = 8'b1100_0011;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // REQUESTS
  // Four inputs, two links and both host ports, request on two VCs each, one of each class,
  // because the solver cannot carry the requests of all inputs and VCs within a useful depth.
  // The arbiters treat every input and every VC alike.
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req;
  logic       [NUM_PORTS-1:0]                   out_enable;

  always_comb begin
    req        = '0;
    out_enable = out_enable_in;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if ((vc == ACTIVE_VC[0] || vc == ACTIVE_VC[1]) && ACTIVE_INPUTS[in_port]) begin
          req[in_port][vc] = req_in[in_port][vc];
        end
        req[in_port][vc][1].old = 1'b0;
        for (int slot = 0; slot < 2; slot++) begin
          assume (req_in[in_port][vc][slot].len <= LEN_W'(MAX_PAYLOAD));
          assume (req_in[in_port][vc][slot].out_vc < ck_vc_t'(NUM_VCS));
        end
      end
    end
  end

  // INPUTS
  // An input joined by a grant reads one flit a cycle at most, so its tail comes no earlier
  // than the packet's length after the grant.
  logic      [NUM_PORTS-1:0]             joined;
  logic      [NUM_PORTS-1:0][LEN_W-1:0]  left;
  logic      [NUM_PORTS-1:0][PORT_W-1:0] joined_output;
  logic      [NUM_PORTS-1:0]             in_last;
  ck_grant_t [NUM_PORTS-1:0]             grant;
  ck_grant_t [NUM_PORTS-1:0]             take;
  logic      [NUM_PORTS-1:0]             out_busy;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      in_last[in_port] = joined[in_port] && left[in_port] == '0 && last_in[in_port];
    end
  end

  ck_swalloc u_swalloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .head_ports(head_ports),
      .in_busy   (joined),
      .in_last   (in_last),
      .out_enable(out_enable),
      .grant     (grant),
      .take      (take),
      .out_busy  (out_busy)
  );

  // Length of the granted packet, from the request it was granted for or from the take that
  // held it.
  logic [NUM_PORTS-1:0][LEN_W-1:0] held_len;
  logic [NUM_PORTS-1:0]            held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined        <= '0;
      left          <= '0;
      joined_output <= '0;
    end else begin
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (grant[in_port].valid) begin
          joined[in_port]        <= 1'b1;
          joined_output[in_port] <= grant[in_port].out_port;
          left[in_port]          <= u_swalloc.hold_grant[in_port] ? held_len[in_port]
              : req[in_port][grant[in_port].in_vc][grant[in_port].second].len;
        end else begin
          if (in_last[in_port]) joined[in_port] <= 1'b0;
          if (left[in_port] != '0) left[in_port] <= left[in_port] - 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  logic [NUM_PORTS-1:0]                            out_joined;
  logic [NUM_PORTS-1:0]                            out_freeing;
  logic [NUM_PORTS-1:0][TOTAL_W-1:0]               takes;
  logic [NUM_PORTS-1:0][TOTAL_W-1:0]               grants;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]             grant_to;  // [output][input]

  always_comb begin
    out_joined  = '0;
    out_freeing = '0;
    grant_to    = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (joined[in_port]) out_joined[joined_output[in_port]] = 1'b1;
      if (joined[in_port] && in_last[in_port]) out_freeing[joined_output[in_port]] = 1'b1;
      if (grant[in_port].valid) grant_to[grant[in_port].out_port][in_port] = 1'b1;
    end
  end

  // An input whose take came without its grant holds the output until the grant follows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes    <= '0;
      grants   <= '0;
      held     <= '0;
      held_len <= '0;
    end else begin
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        takes[out_port]  <= takes[out_port] + TOTAL_W'(take[out_port].valid);
        grants[out_port] <= grants[out_port] + TOTAL_W'($countones(grant_to[out_port]));
      end
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (u_swalloc.hold_grant[in_port]) held[in_port] <= 1'b0;
        else if (u_swalloc.hold_start[in_port]) begin
          held[in_port]     <= 1'b1;
          held_len[in_port] <= req[in_port][u_swalloc.in_pick_vc[in_port]][
              u_swalloc.pick_second[in_port]].len;
        end
      end
    end
  end

  // EXCLUSIVE GRANTS AND CREDITS
  always_comb begin
    if (rst_n) begin
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        assert ((grant_to[out_port] & (grant_to[out_port] - 1'b1)) == '0);
        if (grant_to[out_port] != '0) assert (!out_joined[out_port] || out_freeing[out_port]);
        assert (out_busy[out_port] == (out_joined[out_port]
                                       || takes[out_port] != grants[out_port]));
        assert (TOTAL_W'(takes[out_port] - grants[out_port]) <= TOTAL_W'(1));
        if (take[out_port].valid) begin
          assert (out_enable[out_port]);
          assert (take[out_port].out_port == ck_port_e'(out_port));
          assert (take[out_port].out_vc < ck_vc_t'(NUM_VCS));
        end
      end
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (grant[in_port].valid) begin
          assert (!joined[in_port] || in_last[in_port]);
          if (grant[in_port].second) begin
            assert (!head_ports[in_port][grant[in_port].in_vc][grant[in_port].out_port]
                    || held[in_port]);
          end
        end
      end
    end
  end

  // STATE OF THE ALLOCATOR
  // The allocator's own join and hold state matches the one kept here, which makes the
  // properties above inductive.
  always_comb begin
    if (rst_n) begin
      assert (u_swalloc.in_joined == joined);
      assert (u_swalloc.out_joined == out_joined);
      assert (u_swalloc.hold_valid == held);
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        assert (u_swalloc.chosen_vc[in_port] < ck_vc_t'(NUM_VCS));
        assert (u_swalloc.cand_vc[in_port] < ck_vc_t'(NUM_VCS));
        assert (u_swalloc.cand_vc_hot[in_port]
                == (u_swalloc.cand_valid[in_port] ? NUM_VCS'(1) << u_swalloc.cand_vc[in_port] : '0));
        if (u_swalloc.cand_valid[in_port]) begin
          assert (u_swalloc.cand_hot[in_port] == NUM_PORTS'(1) << u_swalloc.cand_port[in_port]);
        end
        assert (!(u_swalloc.cand_old[in_port] && u_swalloc.cand_soon[in_port]));
        for (int vc = 0; vc + 1 < NUM_VCS; vc++) begin
          if (u_swalloc.rr_mask[in_port][vc]) assert (u_swalloc.rr_mask[in_port][vc+1]);
          if (u_swalloc.soon_mask[in_port][vc]) assert (u_swalloc.soon_mask[in_port][vc+1]);
        end
        assert (u_swalloc.hold[in_port].in_vc < ck_vc_t'(NUM_VCS));
        assert (u_swalloc.hold[in_port].out_vc < ck_vc_t'(NUM_VCS));
        if (joined[in_port]) assert (u_swalloc.in_output[in_port] == joined_output[in_port]);
        if (held[in_port]) begin
          assert (u_swalloc.out_held[u_swalloc.hold[in_port].out_port]);
          assert (takes[u_swalloc.hold[in_port].out_port]
                  != grants[u_swalloc.hold[in_port].out_port]);
          assert (u_swalloc.hold_flits[in_port] == (LEN_W + 1)'(held_len[in_port]) + 1'b1);
          for (int other = 0; other < NUM_PORTS; other++) begin
            if (other != in_port && held[other]) begin
              assert (u_swalloc.hold[other].out_port != u_swalloc.hold[in_port].out_port);
            end
          end
        end
        for (int other = 0; other < NUM_PORTS; other++) begin
          if (other != in_port && joined[in_port] && joined[other]) begin
            assert (joined_output[other] != joined_output[in_port]);
          end
        end
      end
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        logic holder;
        holder = 1'b0;
        for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
          if (held[in_port] && u_swalloc.hold[in_port].out_port == ck_port_e'(out_port)) begin
            holder = 1'b1;
          end
        end
        assert (u_swalloc.out_held[out_port] == (takes[out_port] != grants[out_port]));
        assert (u_swalloc.out_held[out_port] == holder);
      end
    end
  end

  // REACHABILITY
  // A head that waits several cycles and is then granted, and a second packet granted.
  logic [WAIT_W-1:0] wait_count;
  logic              watch_grant;
  ck_port_e          watch_in;

  assign watch_in    = ck_port_e'(watch_port);
  assign watch_grant = grant[watch_in].valid && grant[watch_in].in_vc == watch_vc
                    && !grant[watch_in].second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (watch_grant) begin
      wait_count <= '0;
    end else if (req[watch_in][watch_vc][0].valid && wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (watch_grant && wait_count > WAIT_W'(4));
      cover (grant[watch_in].valid && grant[watch_in].second);
    end
  end

endmodule
