// Two round-robin arbiters in parallel, one over old requests and one over all, old first.
module ck_age_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] old,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [    N-1:0] old_req;
  logic [    N-1:0] old_grant;
  logic [    N-1:0] all_grant;
  logic [IDX_W-1:0] old_idx;
  logic [IDX_W-1:0] all_idx;
  logic             old_valid;
  logic             all_valid;

  assign old_req = req & old;

  ck_rr_arb #(
      .N(N)
  ) u_old (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (old_req),
      .advance    (advance && old_valid),
      .grant      (old_grant),
      .grant_idx  (old_idx),
      .grant_valid(old_valid)
  );

  ck_rr_arb #(
      .N(N)
  ) u_all (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance && !old_valid),
      .grant      (all_grant),
      .grant_idx  (all_idx),
      .grant_valid(all_valid)
  );

  assign grant       = old_valid ? old_grant : all_grant;
  assign grant_idx   = old_valid ? old_idx : all_idx;
  assign grant_valid = all_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_old_first :
  assert property (@(posedge clk) disable iff (!rst_n) old_req != '0 |-> (grant & old_req) != '0);
`endif

endmodule
