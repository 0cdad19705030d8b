// Reset synchronizer, asserts at once and releases after STAGES clocks.
module ck_reset_sync #(
    parameter int unsigned STAGES = 3
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

`ifdef SYNTHESIS
  assign rst_n_sync = chain[STAGES-1];
`else
  // SIMULATION START
  // A simulator starts the chain at a random value, and where its last stage starts at zero the
  // output never falls, so an asynchronous-reset flop on a closed clock gate keeps its initial
  // value. The output is held high until the input is first seen low, so every flop of the block
  // sees the asserting edge, as it would in silicon.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign rst_n_sync = chain[STAGES-1] || !reset_seen;
`endif

endmodule
