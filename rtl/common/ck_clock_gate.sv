// Clock gate with a latch on the enable, test enable forces the clock on.
module ck_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef CK_ASAP7_CELLS
  // The x4 drive is used because a gate drives a clock tree root or an SRAM macro clock pin
  // directly. The x1 cell took about 150 ps there at the slow corner.
  ICGx4_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable || test_enable;
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
