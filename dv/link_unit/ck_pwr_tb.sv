// Random testbench of ck_pwr against a cycle model of the Power section.
module ck_pwr_tb;
  import ck_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned MIN_IDLE = 16;

  logic                             clk;
  logic                             rst_n;
  ck_pwr_cfg_t                      cfg;
  logic             [NUM_PORTS-1:0] out_demand;
  logic             [NUM_PORTS-1:0] in_empty;
  logic             [NUM_PORTS-1:0] port_clk_en;
  logic                             alloc_clk_en;
  ck_link_pwr_t     [NUM_LINKS-1:0] link_pwr;
  ck_link_pwr_ctl_t [NUM_LINKS-1:0] link_pwr_ctl;
  logic                             inject_idle;
  logic                             eject_idle;
  ck_pwr_state_e    [NUM_PORTS-1:0] state;
  ck_pwr_evt_t      [NUM_PORTS-1:0] evt;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ck_pwr u_pwr (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .out_demand  (out_demand),
      .in_empty    (in_empty),
      .port_clk_en (port_clk_en),
      .alloc_clk_en(alloc_clk_en),
      .link_pwr    (link_pwr),
      .link_pwr_ctl(link_pwr_ctl),
      .inject_idle (inject_idle),
      .eject_idle  (eject_idle),
      .state       (state),
      .evt         (evt)
  );

  // STIMULUS
  // Each port is busy in bursts and quiet for runs long enough to pass the idle count. Link
  // states move slowly, and a refusal or wake error is rare.
  int unsigned quiet_left[NUM_PORTS];
  int unsigned ni_quiet_left;

  function automatic ck_pwr_state_e next_link_state(input ck_pwr_state_e current);
    if ($urandom_range(40, 0) != 0) return current;
    return ck_pwr_state_e'($urandom_range(3, 0));
  endfunction

  task automatic drive();
    logic         [NUM_PORTS-1:0] demand;
    logic         [NUM_PORTS-1:0] empty;
    ck_link_pwr_t [NUM_LINKS-1:0] links;
    demand = out_demand;
    empty  = in_empty;
    links  = link_pwr;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (quiet_left[p] == 0) begin
        if ($urandom_range(3, 0) == 0) quiet_left[p] = $urandom_range(60, 1);
        demand[p] = $urandom_range(1, 0);
        empty[p]  = $urandom_range(1, 0);
      end else begin
        quiet_left[p]--;
        demand[p] = $urandom_range(300, 0) == 0;
        empty[p]  = $urandom_range(300, 0) != 0;
      end
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      links[l].state      = next_link_state(link_pwr[l].state);
      links[l].idle       = $urandom_range(50, 0) != 0;
      links[l].refused    = $urandom_range(200, 0) == 0;
      links[l].wake_error = $urandom_range(500, 0) == 0;
    end
    out_demand <= demand;
    in_empty   <= empty;
    link_pwr   <= links;
    if (ni_quiet_left == 0) begin
      if ($urandom_range(3, 0) == 0) ni_quiet_left = $urandom_range(80, 1);
      inject_idle <= $urandom_range(1, 0);
      eject_idle  <= $urandom_range(1, 0);
    end else begin
      ni_quiet_left--;
      inject_idle <= $urandom_range(400, 0) != 0;
      eject_idle  <= $urandom_range(400, 0) != 0;
    end
  endtask

  // MODEL
  int unsigned   count       [NUM_PORTS];
  int unsigned   alloc_count;
  bit            host_low    [NUM_PORTS];
  bit            alloc_low;
  ck_pwr_state_e state_1     [NUM_PORTS];
  ck_pwr_state_e state_2     [NUM_PORTS];
  bit            error_1     [NUM_LINKS];
  int unsigned   errors;
  int unsigned   checks;
  int unsigned   gated       [NUM_PORTS];
  int unsigned   requests    [NUM_LINKS];
  int unsigned   alloc_gated;

  function automatic int unsigned threshold();
    return cfg.idle < MIN_IDLE ? MIN_IDLE : int'(cfg.idle);
  endfunction

  function automatic bit port_idle(input int p);
    bit idle;
    idle = !out_demand[p] && in_empty[p];
    if (p < NUM_LINKS) idle &= link_pwr[p].idle;
    else idle &= inject_idle && eject_idle;
    return idle;
  endfunction

  task automatic check(input bit got, input bit want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors < 20) $error("%s: got %0b, expected %0b", what, got, want);
    end
  endtask

  // Outputs are checked against the model just before the edge, then the model steps.
  always @(negedge clk) begin
    if (rst_n) begin
      bit enabled;
      bit quiet;
      enabled = cfg.idle != 0;
      quiet   = out_demand == '0 && in_empty == '1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit expired;
        expired = enabled && port_idle(p) && count[p] >= threshold();
        if (p < NUM_LINKS) begin
          bit low;
          low = link_pwr[p].state == PWR_LOW;
          check(link_pwr_ctl[p].request, expired, $sformatf("request %0d", p));
          check(link_pwr_ctl[p].wake, !enabled || out_demand[p] || !in_empty[p], $sformatf(
                "wake %0d", p));
          check(link_pwr_ctl[p].ram_sleep, low, $sformatf("ram_sleep %0d", p));
          check(port_clk_en[p], !low || out_demand[p] || !in_empty[p], $sformatf(
                "port_clk_en %0d", p));
          check(state[p] == link_pwr[p].state, 1'b1, $sformatf("state %0d", p));
          if (expired) requests[p]++;
        end else begin
          check(port_clk_en[p], !host_low[p] || !port_idle(p) || !enabled, $sformatf(
                "port_clk_en %0d", p));
          check(state[p] == (host_low[p] ? PWR_LOW : PWR_ON), 1'b1, $sformatf("state %0d", p));
        end
        check(evt[p].entry, state_1[p] == PWR_LOW && state_2[p] != PWR_LOW, $sformatf("entry %0d", p
              ));
        check(evt[p].wake, state_1[p] != PWR_LOW && state_2[p] == PWR_LOW, $sformatf(
              "wake event %0d", p));
        check(evt[p].wake_error, p < NUM_LINKS ? error_1[p%NUM_LINKS] : 1'b0, $sformatf(
              "wake_error %0d", p));
        if (!port_clk_en[p]) gated[p]++;
      end
      check(alloc_clk_en, !alloc_low || !quiet || !enabled, "alloc_clk_en");
      if (!alloc_clk_en) alloc_gated++;

      // step
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit restart;
        restart = p < NUM_LINKS ? link_pwr[p%NUM_LINKS].refused : 1'b0;
        if (p >= NUM_LINKS) begin
          if (!enabled || !port_idle(p)) host_low[p] = 1'b0;
          else if (count[p] >= threshold()) host_low[p] = 1'b1;
        end
        if (!enabled || !port_idle(p) || restart) count[p] = 0;
        else if (count[p] < threshold()) count[p]++;
        state_2[p] = state_1[p];
        state_1[p] = state[p];
      end
      for (int l = 0; l < NUM_LINKS; l++) error_1[l] = link_pwr[l].wake_error;
      if (!enabled || !quiet) begin
        alloc_count = 0;
        alloc_low   = 1'b0;
      end else if (alloc_count < threshold()) begin
        alloc_count++;
      end else begin
        alloc_low = 1'b1;
      end
    end
  end

  // SEQUENCE
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    // The checker runs at the clock's first fall at time zero, so reset is low then and pulses
    // high between clock edges. Every flop then sees a falling edge before the first rising one.
    rst_n = 1'b0;
    #0.25;
    rst_n = 1'b1;
    #0.25;
    rst_n = 1'b0;
    cfg = '0;
    out_demand = '0;
    in_empty = '1;
    link_pwr = '0;
    inject_idle = 1'b1;
    eject_idle = 1'b1;
    ni_quiet_left = 0;
    alloc_count = 0;
    alloc_low = 1'b0;
    alloc_gated = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      quiet_left[p] = 0;
      count[p] = 0;
      host_low[p] = 1'b0;
      state_1[p] = PWR_ON;
      state_2[p] = PWR_ON;
      gated[p] = 0;
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      error_1[l]  = 1'b0;
      requests[l] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // PWR_IDLE zero, below the minimum, at it and above it, changed while running
    for (int k = 0; k < CYCLES; k++) begin
      @(posedge clk);
      if (k % 20_000 == 0) begin
        int unsigned pick;
        pick = $urandom_range(4, 0);
        cfg.idle <= pick == 0 ? 16'd0 : pick == 1 ? 16'd5 : pick == 2 ? 16'd16 : pick == 3
                    ? 16'd17 : 16'(40 + $urandom_range(
            20, 0
        ));
      end
      drive();
    end

    $display("%0d checks, alloc gated %0d cycles", checks, alloc_gated);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d gated %0d cycles%s", p, gated[p], p < NUM_LINKS ? $sformatf
               (", %0d requests", requests[p%NUM_LINKS]) : "");
      if (gated[p] == 0) begin
        $error("port %0d never gated", p);
        errors++;
      end
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (requests[l] == 0) begin
        $error("link %0d never requested", l);
        errors++;
      end
    end
    if (alloc_gated == 0) begin
      $error("allocators never gated");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
