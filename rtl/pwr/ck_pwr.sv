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
  logic [NUM_PORTS-1:0]             idle_now;
  logic [NUM_PORTS-1:0]             restart;
  logic [NUM_PORTS-1:0]             expired;
  logic [NUM_PORTS-1:0][IDLE_W-1:0] idle_count;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_idle
    if (p < NUM_LINKS) begin : g_link
      assign idle_now[p] = !out_demand[p] && in_empty[p] && link_pwr[p].idle;
      assign restart[p]  = link_pwr[p].refused;
    end else begin : g_host
      assign idle_now[p] = !out_demand[p] && in_empty[p] && inject_idle && eject_idle;
      assign restart[p]  = 1'b0;
    end

    assign expired[p] = enabled && idle_now[p] && idle_count[p] >= threshold;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_count[p] <= '0;
      end else if (!enabled || !idle_now[p] || restart[p]) begin
        idle_count[p] <= '0;
      end else if (idle_count[p] < threshold) begin
        idle_count[p] <= idle_count[p] + 1'b1;
      end
    end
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
  logic [NUM_PORTS-1:NUM_LINKS] host_low;

  for (genvar h = NUM_LINKS; h < NUM_PORTS; h++) begin : g_host_ctl
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_low[h] <= 1'b0;
      end else if (!enabled || !idle_now[h]) begin
        host_low[h] <= 1'b0;
      end else if (expired[h]) begin
        host_low[h] <= 1'b1;
      end
    end

    assign port_clk_en[h] = !host_low[h] || !idle_now[h] || !enabled;
    assign state[h]       = host_low[h] ? PWR_LOW : PWR_ON;
  end

  // ALLOCATORS
  logic              all_quiet;
  logic              alloc_low;
  logic [IDLE_W-1:0] alloc_count;

  assign all_quiet = out_demand == '0 && in_empty == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count <= '0;
      alloc_low   <= 1'b0;
    end else if (!enabled || !all_quiet) begin
      alloc_count <= '0;
      alloc_low   <= 1'b0;
    end else begin
      if (alloc_count < threshold) alloc_count <= alloc_count + 1'b1;
      else alloc_low <= 1'b1;
    end
  end

  assign alloc_clk_en = !alloc_low || !all_quiet || !enabled;

  // EVENTS
  ck_pwr_state_e [NUM_PORTS-1:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: PWR_ON};
      evt     <= '0;
    end else begin
      state_q <= state;
      for (int p = 0; p < NUM_PORTS; p++) begin
        evt[p].entry      <= state[p] == PWR_LOW && state_q[p] != PWR_LOW;
        evt[p].wake       <= state[p] != PWR_LOW && state_q[p] == PWR_LOW;
        evt[p].wake_error <= p < NUM_LINKS ? link_pwr[p%NUM_LINKS].wake_error : 1'b0;
      end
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

  a_alloc_gated_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc_clk_en |-> out_demand == '0 && in_empty == '1);
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_demand, in_empty, inject_idle, eject_idle, cfg}
  ));
`endif

endmodule
