  // CREDITS AGAINST GRANTS
  // Every grant has taken its credit, in its own cycle or earlier by a hold, and an output has
  // at most one hold waiting, which is what keeps it from other inputs.
  logic [NUM_PORTS-1:0][7:0] sva_takes;
  logic [NUM_PORTS-1:0][7:0] sva_grants;
  logic [NUM_PORTS-1:0][7:0] sva_grants_now;

  always_comb begin
    sva_grants_now = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      if (grant[in_port].valid) begin
        sva_grants_now[grant[in_port].out_port] = sva_grants_now[grant[in_port].out_port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_takes  <= '0;
      sva_grants <= '0;
    end else begin
      for (int out_port = 0; out_port < NUM_PORTS; out_port++) begin
        sva_takes[out_port]  <= sva_takes[out_port] + 8'(take[out_port].valid);
        sva_grants[out_port] <= sva_grants[out_port] + sva_grants_now[out_port];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sva_credit
    a_sva_grant_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
      8'(sva_takes[port] + 8'(take[port].valid) - sva_grants[port] - sva_grants_now[port])
          <= 8'd1);
    a_sva_held_is_open_take :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_held[port] == (sva_takes[port] != sva_grants[port]));
  end

  // EXCLUSIVE PER INPUT
  // An input holds at most one output and is granted only when free or reading its tail.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sva_input
    a_sva_grant_input_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port].valid |-> !in_joined[port] || in_last[port]);
    a_sva_hold_one_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid[port] |-> out_held[hold[port].out_port]);
  end

  // STARVATION BOUND
  // The specification's bound holds with outputs always ready and packets arriving without
  // gaps, so a cycle in which an output is disabled or a joined input misses its tail is not
  // counted. A head request that drops other than after a take at its output or a grant of
  // its VC has lost its credit, and its count starts again.
  localparam int unsigned SVA_STARVE_CYCLES = 2221;
  localparam int unsigned SVA_WAIT_W = 12;

  logic      [NUM_PORTS-1:0]                              sva_take_q;
  ck_grant_t [NUM_PORTS-1:0]                              sva_grant_q;
  logic                                                   sva_counted;
  logic      [NUM_PORTS-1:0][NUM_VCS-1:0][SVA_WAIT_W-1:0] sva_waited;

  always_comb begin
    sva_counted = out_enable == '1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (in_joined[port] && in_remaining[port] <= 1 && !in_last[port]) sva_counted = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_take_q  <= '0;
      sva_grant_q <= '0;
      sva_waited  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) sva_take_q[port] <= take[port].valid;
      sva_grant_q <= grant;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          logic head_grant;
          logic dropped;
          head_grant = grant[in_port].valid && !grant[in_port].second
              && grant[in_port].in_vc == ck_vc_t'(vc);
          dropped = !req[in_port][vc][0].valid && !sva_take_q[req[in_port][vc][0].out_port]
              && !(sva_grant_q[in_port].valid && sva_grant_q[in_port].in_vc == ck_vc_t'(vc));
          if (head_ports[in_port][vc] == '0 || head_grant || dropped) begin
            sva_waited[in_port][vc] <= '0;
          end else if (sva_counted && sva_waited[in_port][vc] != '1) begin
            sva_waited[in_port][vc] <= sva_waited[in_port][vc] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_sva_starve
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      a_sva_starvation_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        sva_waited[in_port][vc] < SVA_WAIT_W'(SVA_STARVE_CYCLES));
    end
  end
