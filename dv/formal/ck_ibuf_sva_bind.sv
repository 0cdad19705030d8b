// Concurrent checks of the input unit, bound into every ck_ibuf.
module ck_ibuf_sva
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG     = CK_CFG_DEFAULT,
    localparam int unsigned SLOTS   = CFG.ibuf_credits,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned IDX_W   = $clog2(MAX_PKT_FLITS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rd_fire,
    input logic                    rd_tail,
    input logic       [SLOT_W-1:0] jn_slot,
    input logic       [ IDX_W-1:0] jn_idx,
    input logic                    wr_head,
    input logic       [SLOT_W-1:0] alloc_slot,
    input logic       [ SLOTS-1:0] free_mask,
    input ck_grant_t               grant,
    input logic       [SLOT_W-1:0] grant_slot,
    input logic       [SLOT_W-1:0] vc_head    [NUM_VCS],
    input logic       [SLOT_W-1:0] vc_second  [NUM_VCS],
    input logic       [COUNT_W-1:0] vc_count  [NUM_VCS],
    input logic       [SLOT_W-1:0] slot_next  [SLOTS],
    input logic       [ OCC_W-1:0] vc_occ     [NUM_VCS]
);
  typedef logic [COUNT_W-1:0] count_t;
`include "ck_ibuf_sva.svh"
endmodule

bind ck_ibuf ck_ibuf_sva #(.CFG(CFG)) u_sva (.*);
