module ck_cover_eject
  import ck_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input ck_axi_req_t   axi_req,
    input ck_axi_rsp_t   axi_rsp,
    input ck_eject_evt_t evt
);

  logic write_response;

  assign write_response = axi_rsp.b_valid && axi_req.b_ready;

  // AXI WRITE RESPONSES
  c_write_okay: cover property (@(posedge clk) disable iff (!rst_n)
      write_response && axi_rsp.b.resp == AXI_RESP_OKAY);
  c_write_slverr: cover property (@(posedge clk) disable iff (!rst_n)
      write_response && axi_rsp.b.resp == AXI_RESP_SLVERR);
  c_write_decerr: cover property (@(posedge clk) disable iff (!rst_n)
      write_response && axi_rsp.b.resp == AXI_RESP_DECERR);

  // DROPPED PACKETS
  c_drop_two_or_more: cover property (@(posedge clk) disable iff (!rst_n) evt.drop_pkt >= 2'd2);

endmodule
