// Sequential ASAP7 cells of the unit netlists, for the Verilator gate-level test.
`timescale 1ns / 1ps

// The library's sequential UDPs are built by this Verilator as blocking updates in the active
// region, so an RTL flop that samples a netlist flop on the same edge can take its new value.
// These models update with nonblocking assignments, as the RTL does.

// D flop
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// D flop with inverted output and asynchronous set and reset, set dominant as in the library
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule

// Integrated clock gate, the same latch as the RTL clock gate
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  always @* begin
    if (!CLK) enable_latched = ENA || SE;
  end

  assign GCLK = CLK && enable_latched;

endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );

endmodule
