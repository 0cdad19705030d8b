// Concurrent checks of the ejection side, bound into every ck_eject and ck_eject_trk.
module ck_eject_sva
  import ck_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input ck_cpl_req_t         cpl_req,
    input ck_cpl_rsp_t         cpl_rsp,
    input logic                resp_valid,
    input logic                resp_ready,
    input ck_resp_t            resp,
    input logic                rconn_reset,
    input logic   [CONN_W-1:0] rconn_reset_idx
);
`include "ck_eject_sva.svh"
endmodule

module ck_eject_trk_sva
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG     = CK_CFG_DEFAULT,
    localparam int unsigned ENTRIES = CFG.tracker_entries,
    localparam int unsigned IDX_W   = TRACKER_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_valid,
    input logic [IDX_W-1:0]   free_idx,
    input logic               free_valid,
    input logic [IDX_W-1:0]   free_entry,
    input logic               drain_valid,
    input logic [IDX_W-1:0]   drain_entry_q,
    input logic [ENTRIES-1:0] free_q
);
`include "ck_eject_trk_sva.svh"
endmodule

bind ck_eject ck_eject_sva u_sva (.*);
bind ck_eject_trk ck_eject_trk_sva #(.CFG(CFG)) u_sva (.*);
