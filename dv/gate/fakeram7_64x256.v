// Simulation model of the ASAP7 fakeram7_64x256 macro for gate-level runs.
`timescale 1ns / 1ps
module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];

  // Read data changes only on a read and holds through a write. An unknown enable, write or
  // address makes the read data unknown, and on a write also the addressed word or the whole array.
  integer i;
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= ^addr_in === 1'bx ? {256{1'bx}} : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) begin
        for (i = 0; i < 64; i = i + 1) mem[i] = {256{1'bx}};
      end else begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= {256{1'bx}};
      if (we_in !== 1'b0) begin
        for (i = 0; i < 64; i = i + 1) mem[i] = {256{1'bx}};
      end
    end
  end

endmodule
