module ck_cover_csr
  import ck_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input ck_apb_req_t apb_req,
    input ck_apb_rsp_t apb_rsp
);

  // Register rows of the register map, arrays counted once
  typedef enum int unsigned {
    R_ID,
    R_NODE,
    R_RING,
    R_DATELINE,
    R_MODE,
    R_EAGER_MAX,
    R_MSG_TIMEOUT,
    R_LINK_ENABLE,
    R_LINK_STATUS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_SCONN_RESET,
    R_RCONN_RESET,
    R_PWR_IDLE,
    R_PWR_STATUS,
    R_SCONN_DST,
    R_SCONN_CFG,
    R_RCONN_SRC,
    R_RCONN_CFG,
    R_LINK_CNT,
    R_PORT_CNT,
    R_NI_CNT,
    R_PWR_CNT,
    R_UNMAPPED
  } row_e;

  function automatic row_e row_of(input logic [APB_ADDR_W-1:0] paddr);
    logic [APB_ADDR_W-1:0] a;
    a = {paddr[APB_ADDR_W-1:2], 2'b00};
    unique case (a)
      16'h000: return R_ID;
      16'h004: return R_NODE;
      16'h008: return R_RING;
      16'h00C: return R_DATELINE;
      16'h010: return R_MODE;
      16'h014: return R_EAGER_MAX;
      16'h018: return R_MSG_TIMEOUT;
      16'h01C: return R_LINK_ENABLE;
      16'h020: return R_LINK_STATUS;
      16'h024: return R_IRQ_STATUS;
      16'h028: return R_IRQ_ENABLE;
      16'h030: return R_SCONN_RESET;
      16'h034: return R_RCONN_RESET;
      16'h040: return R_PWR_IDLE;
      16'h044: return R_PWR_STATUS;
      default: ;
    endcase
    if (a >= 16'h100 && a < 16'h300) return a[2] ? R_SCONN_CFG : R_SCONN_DST;
    if (a >= 16'h300 && a < 16'h500) return a[2] ? R_RCONN_CFG : R_RCONN_SRC;
    if (a >= 16'h800 && a < 16'h8C0) return R_LINK_CNT;
    if (a >= 16'hA00 && a < 16'hA80 && a[3:2] != 2'd3) return R_PORT_CNT;
    if (a >= 16'hB00 && a < 16'hB34) return R_NI_CNT;
    if (a >= 16'hC00 && a < 16'hC80 && a[3:2] != 2'd3) return R_PWR_CNT;
    return R_UNMAPPED;
  endfunction

  logic started;  // first edge after the reset has passed
  logic held;  // access offered in the first cycle and not yet completed
  logic first_done;

  // FIRST ACCESS AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      held    <= 1'b0;
    end else begin
      started <= 1'b1;
      if (!started) held <= apb_req.psel;
      else if (!apb_req.psel || (apb_req.penable && apb_rsp.pready)) held <= 1'b0;
    end
  end

  assign first_done = apb_req.psel && apb_req.penable && apb_rsp.pready
                   && (held || (!started && apb_req.psel));

`define CK_COVER_FIRST(row) \
  c_first_``row: cover property (@(posedge clk) disable iff (!rst_n) \
      first_done && row_of(apb_req.paddr) == R_``row);

  `CK_COVER_FIRST(ID)
  `CK_COVER_FIRST(NODE)
  `CK_COVER_FIRST(RING)
  `CK_COVER_FIRST(DATELINE)
  `CK_COVER_FIRST(MODE)
  `CK_COVER_FIRST(EAGER_MAX)
  `CK_COVER_FIRST(MSG_TIMEOUT)
  `CK_COVER_FIRST(LINK_ENABLE)
  `CK_COVER_FIRST(LINK_STATUS)
  `CK_COVER_FIRST(IRQ_STATUS)
  `CK_COVER_FIRST(IRQ_ENABLE)
  `CK_COVER_FIRST(SCONN_RESET)
  `CK_COVER_FIRST(RCONN_RESET)
  `CK_COVER_FIRST(PWR_IDLE)
  `CK_COVER_FIRST(PWR_STATUS)
  `CK_COVER_FIRST(SCONN_DST)
  `CK_COVER_FIRST(SCONN_CFG)
  `CK_COVER_FIRST(RCONN_SRC)
  `CK_COVER_FIRST(RCONN_CFG)
  `CK_COVER_FIRST(LINK_CNT)
  `CK_COVER_FIRST(PORT_CNT)
  `CK_COVER_FIRST(NI_CNT)
  `CK_COVER_FIRST(PWR_CNT)
  `CK_COVER_FIRST(UNMAPPED)

`undef CK_COVER_FIRST

endmodule
