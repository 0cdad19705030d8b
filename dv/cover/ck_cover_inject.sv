module ck_cover_inject
  import ck_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input ck_axi_req_t                    axi_req,
    input ck_axi_rsp_t                    axi_rsp,
    input logic        [NUM_HOSTS-1:0]    inj_valid,
    input ck_flit_t    [NUM_HOSTS-1:0]    inj_flit,
    input logic                           sconn_reset,
    input logic        [CONN_W-1:0]       sconn_reset_idx,
    input ck_cmd_req_t                    cmd_req,
    input ck_cmd_rsp_t                    cmd_rsp,
    input logic                           rx_resp_valid,
    input ck_resp_t                       rx_resp,
    input logic                           resp_drop
);

  logic                 read_beat;
  logic [NUM_HOSTS-1:0] data_open;
  ck_hdr_flit_t [NUM_HOSTS-1:0] header;

  assign read_beat = axi_rsp.r_valid && axi_req.r_ready;

  // DATA PACKETS BETWEEN HEAD AND TAIL
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign header[h] = ck_hdr_flit_t'(inj_flit[h].data);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) data_open[h] <= 1'b0;
      else if (inj_valid[h] && inj_flit[h].tail) data_open[h] <= 1'b0;
      else if (inj_valid[h] && inj_flit[h].head)
        data_open[h] <= header[h].hdr.route.ptype == PT_DATA;
    end
  end

  // AXI READ RESPONSES
  // The block issues no exclusive access, so EXOKAY is not a legal answer
  c_read_okay: cover property (@(posedge clk) disable iff (!rst_n)
      read_beat && axi_rsp.r.resp == AXI_RESP_OKAY);
  c_read_slverr: cover property (@(posedge clk) disable iff (!rst_n)
      read_beat && axi_rsp.r.resp == AXI_RESP_SLVERR);
  c_read_decerr: cover property (@(posedge clk) disable iff (!rst_n)
      read_beat && axi_rsp.r.resp == AXI_RESP_DECERR);

  // RESPONSES AND CONNECTION RESET
  c_nack_received: cover property (@(posedge clk) disable iff (!rst_n)
      rx_resp_valid && rx_resp.ptype == PT_NACK);
  c_conn_reset_data_open: cover property (@(posedge clk) disable iff (!rst_n)
      sconn_reset && data_open != '0);
  c_answer_dropped: cover property (@(posedge clk) disable iff (!rst_n) resp_drop);

  // A command on a connection taken at the edge that samples SCONN_RESET of that connection, as
  // in the first cycle after the register write, or in the cycle after
  logic              sconn_reset_q;
  logic [CONN_W-1:0] sconn_reset_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sconn_reset_q     <= 1'b0;
      sconn_reset_idx_q <= '0;
    end else begin
      sconn_reset_q     <= sconn_reset;
      sconn_reset_idx_q <= sconn_reset_idx;
    end
  end

  c_cmd_at_sconn_reset: cover property (@(posedge clk) disable iff (!rst_n)
      sconn_reset && cmd_req.valid && cmd_rsp.ready && cmd_req.desc.conn == sconn_reset_idx);
  c_cmd_after_sconn_reset: cover property (@(posedge clk) disable iff (!rst_n)
      sconn_reset_q && cmd_req.valid && cmd_rsp.ready && cmd_req.desc.conn == sconn_reset_idx_q);

endmodule
