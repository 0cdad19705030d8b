// Power manager: per-port idle counters, link low-power control, clock enables and SRAM sleep.
module ck_pwr
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ck_pwr_cfg_t                      cfg,
    // ROUTER
    input  logic             [NUM_PORTS-1:0] out_demand,
    input  logic             [NUM_PORTS-1:0] in_empty,
    output logic             [NUM_PORTS-1:0] port_clk_en,
    output logic                             alloc_clk_en,
    // LINKS
    input  ck_link_pwr_t     [NUM_LINKS-1:0] link_pwr,
    output ck_link_pwr_ctl_t [NUM_LINKS-1:0] link_pwr_ctl,
    // NETWORK INTERFACE
    input  logic                             inject_idle,
    input  logic                             eject_idle,
    // REGISTERS
    output ck_pwr_state_e    [NUM_PORTS-1:0] state,
    output ck_pwr_evt_t      [NUM_PORTS-1:0] evt
);

  localparam int unsigned IDLE_W = 16;
  // Shorter counts are raised to this, so the one-cycle pulses of a unit have settled before its
  // clock stops.
  localparam logic [IDLE_W-1:0] MIN_IDLE = 16;

  logic              enabled;
  logic [IDLE_W-1:0] threshold;

  assign enabled   = cfg.idle != '0;
  assign threshold = cfg.idle < MIN_IDLE ? MIN_IDLE : cfg.idle;

  // IDLE COUNTERS
  // A counter is clocked only when it counts or restarts from a nonzero value, so it stops at
  // the threshold and at zero. A host port's low-power flop shares its counter's gate.
  logic [NUM_PORTS-1:0]             idle_now;
  logic [NUM_PORTS-1:0]             restart;
  logic [NUM_PORTS-1:0]             clear;
  logic [NUM_PORTS-1:0]             below;
  logic [NUM_PORTS-1:0]             expired;
  logic [NUM_PORTS-1:0][IDLE_W-1:0] idle_count;
  logic [NUM_PORTS-1:0][IDLE_W-1:0] idle_next;
  logic [NUM_PORTS-1:0]             idle_clk_en;
  logic [NUM_PORTS-1:0]             idle_clk;
  logic [NUM_HOSTS-1:0]             host_step;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_idle
    logic              count_step;
    logic [IDLE_W-1:0] count_q;

    if (p < NUM_LINKS) begin : g_link
      assign idle_now[p] = !out_demand[p] && in_empty[p] && link_pwr[p].idle;
      assign restart[p] = link_pwr[p].refused;
      assign idle_clk_en[p] = count_step;
    end else begin : g_host
      assign idle_now[p] = !out_demand[p] && in_empty[p] && inject_idle && eject_idle;
      assign restart[p] = 1'b0;
      assign idle_clk_en[p] = count_step || host_step[p-NUM_LINKS];
    end

    assign clear[p]   = !enabled || !idle_now[p] || restart[p];
    assign below[p]   = idle_count[p] < threshold;
    assign expired[p] = enabled && idle_now[p] && !below[p];

    always_comb begin
      if (clear[p]) idle_next[p] = '0;
      else if (below[p]) idle_next[p] = idle_count[p] + 1'b1;
      else idle_next[p] = idle_count[p];
    end

    assign count_step = clear[p] ? idle_count[p] != '0 : below[p];

    ck_clock_gate u_idle_gate (
        .clk        (clk),
        .enable     (idle_clk_en[p]),
        .test_enable(1'b0),
        .gated_clk  (idle_clk[p])
    );

    always_ff @(posedge idle_clk[p] or negedge rst_n) begin
      if (!rst_n) count_q <= '0;
      else count_q <= idle_next[p];
    end

    assign idle_count[p] = count_q;
  end

  // LINK PORTS
  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link_ctl
    logic low;

    assign low                       = link_pwr[l].state == PWR_LOW;
    assign link_pwr_ctl[l].request   = expired[l];
    assign link_pwr_ctl[l].wake      = !enabled || out_demand[l] || !in_empty[l];
    assign link_pwr_ctl[l].ram_sleep = low;
    assign port_clk_en[l]            = !low || out_demand[l] || !in_empty[l];
    assign state[l]                  = link_pwr[l].state;
  end

  // HOST PORTS
  // The enable rises combinationally with any sign of work, so a flit or credit from the
  // interface is always clocked in.
  logic [NUM_HOSTS-1:0] host_low;
  logic [NUM_HOSTS-1:0] host_next;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_ctl
    localparam int unsigned PORT = NUM_LINKS + h;

    logic low_q;

    always_comb begin
      if (!enabled || !idle_now[PORT]) host_next[h] = 1'b0;
      else if (expired[PORT]) host_next[h] = 1'b1;
      else host_next[h] = host_low[h];
    end

    assign host_step[h] = host_low[h] ? !enabled || !idle_now[PORT] : expired[PORT];

    always_ff @(posedge idle_clk[PORT] or negedge rst_n) begin
      if (!rst_n) low_q <= 1'b0;
      else low_q <= host_next[h];
    end

    assign host_low[h]       = low_q;
    assign port_clk_en[PORT] = !host_low[h] || !idle_now[PORT] || !enabled;
    assign state[PORT]       = host_low[h] ? PWR_LOW : PWR_ON;
  end

  // ALLOCATORS
  logic              all_quiet;
  logic              alloc_low;
  logic              alloc_low_next;
  logic              alloc_below;
  logic [IDLE_W-1:0] alloc_count;
  logic [IDLE_W-1:0] alloc_count_next;
  logic              alloc_step;
  logic              alloc_gate_en;
  logic              alloc_count_clk;

  assign all_quiet   = out_demand == '0 && in_empty == '1;
  assign alloc_below = alloc_count < threshold;

  always_comb begin
    alloc_count_next = alloc_count;
    alloc_low_next   = alloc_low;
    if (!enabled || !all_quiet) begin
      alloc_count_next = '0;
      alloc_low_next   = 1'b0;
    end else if (alloc_below) begin
      alloc_count_next = alloc_count + 1'b1;
    end else begin
      alloc_low_next = 1'b1;
    end
  end

  assign alloc_step    = !enabled || !all_quiet ? alloc_count != '0 || alloc_low
                                                : alloc_below || !alloc_low;
  assign alloc_gate_en = alloc_step;

  ck_clock_gate u_alloc_gate (
      .clk        (clk),
      .enable     (alloc_gate_en),
      .test_enable(1'b0),
      .gated_clk  (alloc_count_clk)
  );

  always_ff @(posedge alloc_count_clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count <= '0;
      alloc_low   <= 1'b0;
    end else begin
      alloc_count <= alloc_count_next;
      alloc_low   <= alloc_low_next;
    end
  end

  assign alloc_clk_en = !alloc_low || !all_quiet || !enabled;

  // EVENTS
  // Clocked while a port changes state, an event is high or a link reports a wake error.
  ck_pwr_state_e [NUM_PORTS-1:0] state_q;
  ck_pwr_evt_t   [NUM_PORTS-1:0] evt_next;
  logic                          wake_error_any;
  logic                          evt_clk_en;
  logic                          evt_clk;

  always_comb begin
    wake_error_any = 1'b0;
    for (int l = 0; l < NUM_LINKS; l++) wake_error_any |= link_pwr[l].wake_error;
    for (int p = 0; p < NUM_PORTS; p++) begin
      evt_next[p].entry      = state[p] == PWR_LOW && state_q[p] != PWR_LOW;
      evt_next[p].wake       = state[p] != PWR_LOW && state_q[p] == PWR_LOW;
      evt_next[p].wake_error = p < NUM_LINKS ? link_pwr[p%NUM_LINKS].wake_error : 1'b0;
    end
  end

  assign evt_clk_en = state != state_q || evt != '0 || wake_error_any;

  ck_clock_gate u_evt_gate (
      .clk        (clk),
      .enable     (evt_clk_en),
      .test_enable(1'b0),
      .gated_clk  (evt_clk)
  );

  always_ff @(posedge evt_clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: PWR_ON};
      evt     <= '0;
    end else begin
      state_q <= state;
      evt     <= evt_next;
    end
  end

  if (CFG.num_ports != NUM_PORTS || CFG.num_links != NUM_LINKS) begin : g_size_check
    $error("ck_pwr: built for %0d ports and %0d links", NUM_PORTS, NUM_LINKS);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert
    a_gated_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      !port_clk_en[p] |-> in_empty[p] && !out_demand[p]);
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_assert_link
    a_gated_link_low :
    assert property (@(posedge clk) disable iff (!rst_n)
      !port_clk_en[l] |-> link_pwr[l].state == PWR_LOW);
    a_no_request_on_demand :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_pwr_ctl[l].request |-> !link_pwr_ctl[l].wake);
  end

  for (genvar h = NUM_LINKS; h < NUM_PORTS; h++) begin : g_assert_host
    a_gated_host_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !port_clk_en[h] |-> inject_idle && eject_idle);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_gate
    a_idle_count_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !idle_clk_en[p] |-> idle_next[p] == idle_count[p]);
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_assert_host_gate
    a_host_low_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !idle_clk_en[NUM_LINKS+h] |-> host_next[h] == host_low[h]);
  end

  a_alloc_count_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc_gate_en |-> alloc_count_next == alloc_count && alloc_low_next == alloc_low);
  a_events_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !evt_clk_en |-> evt_next == evt && state == state_q);
  a_alloc_gated_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc_clk_en |-> out_demand == '0 && in_empty == '1);
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_demand, in_empty, inject_idle, eject_idle, cfg}
  ));
`endif

endmodule
