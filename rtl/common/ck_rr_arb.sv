// Round-robin arbiter, the pointer moves past the winner when the grant is taken.
module ck_rr_arb #(
    parameter int unsigned N = 4,
    parameter bit PARALLEL = 1'b0,  // compare every pair, for a short path from req to grant
    localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,     // grant used this cycle
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [N-1:0] mask;

  // Lowest set bit of the masked requests, else of all requests. The parallel form gives each
  // requester its own test against every other, without the subtractor's carry chain, at a
  // cost that grows with the square of N.
  if (PARALLEL) begin : g_parallel
    always_comb begin
      for (int index = 0; index < N; index++) begin
        logic wins;
        wins = req[index];
        for (int other = 0; other < N; other++) begin
          if (other < index) wins &= !req[other] || (mask[index] && !mask[other]);
          else if (other > index) wins &= !req[other] || mask[index] || !mask[other];
        end
        grant[index] = wins;
      end
    end
  end else begin : g_encoder
    logic [N-1:0] masked_req;
    logic [N-1:0] masked_grant;
    logic [N-1:0] plain_grant;

    assign masked_req   = req & mask;
    assign masked_grant = masked_req & ~(masked_req - 1'b1);
    assign plain_grant  = req & ~(req - 1'b1);
    assign grant        = masked_req != '0 ? masked_grant : plain_grant;
  end

  assign grant_valid = req != '0;

  always_comb begin
    grant_idx = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) grant_idx = IDX_W'(index);
    end
  end

  // POINTER
  // The mask keeps every requester above the last winner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask <= '1;
    else if (advance && grant_valid) mask <= ~((grant << 1) - 1'b1);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0);
`endif

endmodule
