module ck_cover_tracker
  import ck_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned CNT_W   = 9
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [  CNT_W-1:0]             free_count,
    input logic                           close_valid,
    input logic [ CONN_W-1:0]             close_conn,
    input logic [ENTRIES-1:0]             listed,
    input logic [ENTRIES-1:0]             complete,
    input logic [ENTRIES-1:0][CONN_W-1:0] entry_conn
);

  logic [ENTRIES-1:0] reset_conn_entry;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++)
    reset_conn_entry[entry] = listed[entry] && entry_conn[entry] == close_conn;
  end

  c_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

  // RECEIVE CONNECTION RESET
  // One reset that finds both a complete entry and one still taking packets on its connection
  c_reset_complete_and_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_valid && (reset_conn_entry & complete) != '0 && (reset_conn_entry & ~complete) != '0);

endmodule
