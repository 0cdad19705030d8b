// Two round-robin arbiters in parallel, one over old requests and one over all, old first.
module ck_age_arb #(
    parameter int unsigned N = 4,
    parameter bit PARALLEL = 1'b0,  // one parallel comparison for both arbiters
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

  logic [N-1:0] old_req;
  logic         old_valid;

  assign old_req   = req & old;
  assign old_valid = old_req != '0;

  // The parallel form folds both arbiters into one comparison per pair of requesters, where an
  // old request beats any other and two of a kind compare under their own arbiter's pointer.
  if (PARALLEL) begin : g_parallel
    logic [N-1:0] old_mask;
    logic [N-1:0] all_mask;

    always_comb begin
      for (int index = 0; index < N; index++) begin
        logic wins;
        wins = req[index];
        for (int other = 0; other < N; other++) begin
          if (other != index) begin
            logic [N-1:0] mask;
            logic         beats;
            mask = old_req[index] ? old_mask : all_mask;
            if (old_req[index] != old_req[other]) beats = old_req[index];
            else if (other < index) beats = mask[index] && !mask[other];
            else beats = mask[index] || !mask[other];
            wins &= !req[other] || beats;
          end
        end
        grant[index] = wins;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        old_mask <= '1;
        all_mask <= '1;
      end else if (advance && old_valid) begin
        old_mask <= ~((grant << 1) - 1'b1);
      end else if (advance && req != '0) begin
        all_mask <= ~((grant << 1) - 1'b1);
      end
    end

    always_comb begin
      grant_idx = '0;
      for (int index = 0; index < N; index++) begin
        if (grant[index]) grant_idx = IDX_W'(index);
      end
    end
  end else begin : g_pair
    logic [    N-1:0] old_grant;
    logic [    N-1:0] all_grant;
    logic [IDX_W-1:0] old_idx;
    logic [IDX_W-1:0] all_idx;
    logic             unused_old_valid;
    logic             unused_all_valid;

    ck_rr_arb #(
        .N(N)
    ) u_old (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (old_req),
        .advance    (advance && old_valid),
        .grant      (old_grant),
        .grant_idx  (old_idx),
        .grant_valid(unused_old_valid)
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
        .grant_valid(unused_all_valid)
    );

    assign grant     = old_valid ? old_grant : all_grant;
    assign grant_idx = old_valid ? old_idx : all_idx;
  end

  assign grant_valid = req != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_old_first :
  assert property (@(posedge clk) disable iff (!rst_n) old_req != '0 |-> (grant & old_req) != '0);
`endif

endmodule
