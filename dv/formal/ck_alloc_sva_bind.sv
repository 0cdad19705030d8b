// Concurrent checks of the credit units and allocators, bound into every instance.
module ck_credit_sva
  import ck_pkg::*;
#(
    localparam int unsigned POOL_W = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 take_valid,
    input ck_vc_t                               take_vc,
    input logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit,
    input logic                                 restart,
    input logic                                 load,
    input logic [NUM_VCS-1:0]                   take_hit,
    input logic [NUM_VCS-1:0][OCC_W-1:0]        count,
    input logic [NUM_VCS-1:0][OCC_W-1:0]        count_next,
    input logic [POOL_W-1:0]                    pool_used,
    input logic [NUM_VCS-1:0][OCC_W-1:0]        RESERVE,
    input logic [NUM_VCS-1:0]                   ESCAPE,
    input int unsigned                          POOL
);
`include "ck_credit_sva.svh"
endmodule

module ck_swalloc_sva
  import ck_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]         req,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports,
    input logic       [NUM_PORTS-1:0]                           out_enable,
    input logic       [NUM_PORTS-1:0][LEN_W:0]                  in_remaining,
    input ck_grant_t  [NUM_PORTS-1:0]                           grant,
    input ck_grant_t  [NUM_PORTS-1:0]                           take,
    input logic       [NUM_PORTS-1:0]                           in_joined,
    input logic       [NUM_PORTS-1:0]                           in_last,
    input logic       [NUM_PORTS-1:0]                           out_held,
    input logic       [NUM_PORTS-1:0]                           hold_valid,
    input ck_grant_t  [NUM_PORTS-1:0]                           hold
);
`include "ck_swalloc_sva.svh"
endmodule

module ck_vcalloc_sva
  import ck_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input ck_vc_req_t       [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req,
    input ck_credit_state_t [NUM_PORTS-1:0]             credit_state
);
`include "ck_vcalloc_sva.svh"
endmodule

bind ck_credit ck_credit_sva u_sva (
    .*,
    .RESERVE(RESERVE),
    .ESCAPE (ESCAPE),
    .POOL   (POOL)
);
bind ck_swalloc ck_swalloc_sva u_sva (.*);
bind ck_vcalloc ck_vcalloc_sva u_sva (.*);
