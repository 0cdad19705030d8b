// Flop FIFO with valid and ready on both sides.
module ck_fifo #(
    parameter  type         data_t = logic,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              in_valid,
    output logic              in_ready,
    input  data_t             in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output data_t             out_data,
    output logic  [CNT_W-1:0] count
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  data_t             mem    [DEPTH];
  logic  [PTR_W-1:0] rd_ptr;
  logic  [PTR_W-1:0] wr_ptr;
  logic              push;
  logic              pop;

  assign in_ready  = count < CNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign out_data  = mem[rd_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return ptr == PTR_W'(DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A depth of one less than a power of two fills the count, so there is nothing to check.
  if ((1 << CNT_W) - 1 > DEPTH) begin : g_count_check
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH));
  end
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid);
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready, flush}));
`endif

endmodule
