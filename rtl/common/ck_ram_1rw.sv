// One-port synchronous RAM, behavioural or mapped to an ASAP7 fakeram macro.
module ck_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,     // free-running
    input  logic              clk_on,  // enable of the gate of the user's clock
    input  logic              sleep,   // contents kept, no access
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic access;
  logic clocked_access;

  assign access         = enable && !sleep;
  assign clocked_access = access && clk_on;

`ifdef CK_ASAP7_MACROS
  // MACRO MAPPING
  // The fake macros have no sleep pin and their libraries charge internal energy on every clock
  // edge, chip enable or not. The macro clock is therefore gated by the access itself. The gate
  // takes the free clock and the user's clock enable, because a gate behind the user's own gate
  // clocked the macro later than the flops that launch its write data, which cost hold repair.
  logic macro_clk;

  ck_clock_gate u_macro_gate (
      .clk        (clk),
      .enable     (clocked_access),
      .test_enable(1'b0),
      .gated_clk  (macro_clk)
  );

  if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (macro_clk),
        .ce_in  (access),
        .we_in  (write),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (macro_clk),
        .ce_in  (access),
        .we_in  (write),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_unmapped
    $error("ck_ram_1rw: no macro for %0d x %0d", DEPTH, WIDTH);
  end
`else
  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (clocked_access) begin
      if (write) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk) clocked_access |-> !$isunknown({write, addr}));
  a_no_x_ctrl :
  assert property (@(posedge clk) clk_on |-> !$isunknown({sleep, enable}));
`endif

endmodule
