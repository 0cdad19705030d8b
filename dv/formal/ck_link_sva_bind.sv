// Concurrent checks of the link units, bound into every ck_link_rx, ck_link_tx and ck_link_credit.
module ck_link_rx_sva
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    partner_reset,
    input ck_rx_word_t             check,
    input logic                    accept,
    input ck_seq_t                 expected,
    input logic [REPLAY_CNT_W-1:0] drop_count,
    input logic                    duplicate,
    input logic                    waiting,
    input logic                    nak_request,
    input logic                    region_valid_q,
    input logic                    word_ctl,
    input logic                    is_header
);
`include "ck_link_rx_sva.svh"
endmodule

module ck_link_tx_sva
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           partner_reset,
    input logic           start_replay,
    input ck_seq_t        start_seq,
    input logic           nak_valid,
    input ck_seq_t        nak_in,
    input ck_seq_t        marker_seq,
    input ck_seq_t        acked,
    input ck_seq_t        unacked,
    input logic     [1:0] slot_next,
    input ck_seq_t        replay_seq,
    input ck_seq_t        replay_ptr,
    input logic           stamp_now,
    input ck_credit_cnt_t sent_credit,
    input ck_credit_cnt_t credit_count,
    input ck_seq_t        sent_ack,
    input ck_seq_t        ack_value
);
  localparam logic [1:0] SLOT_REPLAY = 2'd2;  // value of the transmitter's slot kind
`include "ck_link_tx_sva.svh"
endmodule

module ck_link_credit_sva
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           region_valid,
    input logic           region_block,
    input logic           region_base,
    input ck_credit_cnt_t region_count,
    input ck_credit_cnt_t partner_count,
    input ck_credit_cnt_t tx_credit
);
`include "ck_link_credit_sva.svh"
endmodule

bind ck_link_rx ck_link_rx_sva u_sva (.*);
bind ck_link_tx ck_link_tx_sva u_sva (.*);
bind ck_link_credit ck_link_credit_sva u_sva (.*);
