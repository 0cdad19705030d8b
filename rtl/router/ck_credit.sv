// Per-VC packet credits of one downstream input buffer, with reservations and a shared pool.
module ck_credit
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG   = CK_CFG_DEFAULT,
    parameter bit      EJECT = 1'b0             // host output, credits on VC 0 and VC 5 only
) (
    input logic clk,
    input logic rst_n,
    input logic take_valid,  // one packet granted
    input ck_vc_t take_vc,
    input logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit,  // packets freed this cycle
    input logic restart,  // partner left reset
    input logic [NUM_VCS-1:0][OCC_W-1:0] restart_count,  // granted, header not yet out
    input logic load,  // own reset, partner still full
    input logic [NUM_VCS-1:0][OCC_W-1:0] load_count,
    output ck_credit_state_t state
);

  localparam int unsigned POOL_W = 8;

  typedef logic [OCC_W-1:0] count_t;
  typedef logic [OCC_W:0] wide_t;

  function automatic logic [NUM_VCS-1:0] escape_mask();
    logic [NUM_VCS-1:0] mask;
    for (int vc = 0; vc < NUM_VCS; vc++) mask[vc] = ck_vc_kind(ck_vc_t'(vc)) == KIND_E;
    return mask;
  endfunction

  function automatic logic [NUM_VCS-1:0][OCC_W-1:0] reserve_table();
    logic [NUM_VCS-1:0][OCC_W-1:0] table_out;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (EJECT) begin
        table_out[vc] = ck_vc_kind(ck_vc_t'(vc)) == KIND_D0 ? count_t'(CFG.eject_credits) : '0;
      end else begin
        table_out[vc] = ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? count_t'(CFG.esc_reserve) :
            count_t'(CFG.vc_reserve);
      end
    end
    return table_out;
  endfunction

  // Escape VCs never draw on the pool, so the pool is what the reservations leave.
  function automatic int unsigned pool_size();
    if (EJECT) return 0;
    return CFG.ibuf_credits - NUM_CLASSES * CFG.esc_reserve
         - (NUM_VCS - NUM_CLASSES) * CFG.vc_reserve;
  endfunction

  localparam logic [NUM_VCS-1:0] ESCAPE = escape_mask();
  localparam logic [NUM_VCS-1:0][OCC_W-1:0] RESERVE = reserve_table();
  localparam int unsigned POOL = pool_size();

  count_t           [NUM_VCS-1:0] count;  // packets sent, not credited
  count_t           [NUM_VCS-1:0] base;  // count after returns, restart and load
  logic             [NUM_VCS-1:0] base_underflow;
  logic             [NUM_VCS-1:0] take_hit;
  logic             [NUM_VCS-1:0] over_reserve;  // base already at or above the reservation
  count_t           [NUM_VCS-1:0] count_next;
  logic             [ POOL_W-1:0] pool_base;
  logic                           pool_room;
  ck_credit_state_t               state_next;

  // RETURNS, RESTART AND LOAD
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      wide_t value;
      value = {1'b0, count[vc]} - wide_t'(credit[vc]);
      if (load) value = value + wide_t'(load_count[vc]);
      if (restart) value = {1'b0, restart_count[vc]};
      base[vc]           = value[OCC_W-1:0];
      base_underflow[vc] = value[OCC_W];
      take_hit[vc]       = take_valid && take_vc == ck_vc_t'(vc);
      over_reserve[vc]   = base[vc] >= RESERVE[vc];
      count_next[vc]     = base[vc] + count_t'(take_hit[vc]);
    end
  end

  // SHARED POOL
  // The pool use is summed from the base counts, so the grant only adds one late term.
  always_comb begin
    pool_base = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (!ESCAPE[vc] && over_reserve[vc]) begin
        pool_base = pool_base + POOL_W'(base[vc] - RESERVE[vc]);
      end
    end
  end

  if (POOL == 0) begin : g_no_pool
    assign pool_room = 1'b0;
  end else begin : g_pool
    logic take_pool;
    assign take_pool = |(take_hit & over_reserve & ~ESCAPE);
    assign pool_room = take_pool ? pool_base + 1'b1 < POOL_W'(POOL) : pool_base < POOL_W'(POOL);
  end

  // STATE
  always_comb begin
    state_next = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (ESCAPE[vc]) begin
        state_next.avail[vc] = count_next[vc] < RESERVE[vc];
        state_next.esc_free[ck_vc_class(ck_vc_t'(vc))] = count_next[vc] < RESERVE[vc] ?
            2'(RESERVE[vc] - count_next[vc]) : 2'd0;
      end else begin
        state_next.avail[vc] = count_next[vc] < RESERVE[vc] || pool_room;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      state <= '0;
    end else begin
      count <= count_next;
      state <= state_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [POOL_W-1:0] pool_used;

  always_comb begin
    pool_used = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (!ESCAPE[vc] && count[vc] > RESERVE[vc]) begin
        pool_used = pool_used + POOL_W'(count[vc] - RESERVE[vc]);
      end
    end
  end

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> state.avail[take_vc]);
  a_take_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({take_valid, restart, load}));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) base_underflow == '0);
  a_pool_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pool_used <= POOL_W'(POOL));
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_check
    if (ESCAPE[vc]) begin : g_escape
      a_escape_limit :
      assert property (@(posedge clk) disable iff (!rst_n) count[vc] <= RESERVE[vc]);
    end else begin : g_other
      a_vc_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        32'(count[vc]) <= 32'(RESERVE[vc]) + POOL);
    end
  end
`endif

endmodule
