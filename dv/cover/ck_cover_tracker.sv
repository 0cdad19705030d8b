module ck_cover_tracker #(
    parameter int unsigned CNT_W = 9
) (
    input logic             clk,
    input logic             rst_n,
    input logic [CNT_W-1:0] free_count
);

  c_tracker_full: cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

endmodule
