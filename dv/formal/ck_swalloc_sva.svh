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
