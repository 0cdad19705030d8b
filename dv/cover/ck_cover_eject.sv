module ck_cover_eject
  import ck_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input ck_axi_req_t   axi_req,
    input ck_axi_rsp_t   axi_rsp,
    input ck_eject_evt_t evt,
    input logic [NUM_HOSTS-1:0] ej_valid,
    input logic [NUM_HOSTS-1:0] ej_ready,
    input ck_flit_t [NUM_HOSTS-1:0] ej_flit,
    input logic rconn_reset,
    input logic [CONN_W-1:0] rconn_reset_idx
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

  // A header taken from a host output in the first cycle after reset, and a request header of a
  // connection taken at the edge that samples RCONN_RESET of that connection, as in the first
  // cycle after the register write
  logic                 first_cycle;
  logic [NUM_HOSTS-1:0] head_taken;
  logic [NUM_HOSTS-1:0] reset_conn_taken;
  ck_hdr_t              header[NUM_HOSTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_cycle <= 1'b1;
    else first_cycle <= 1'b0;
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign header[h] = ck_hdr_t'(ej_flit[h].data[$bits(ck_hdr_t)-1:0]);
    assign head_taken[h] = ej_valid[h] && ej_ready[h] && ej_flit[h].head;
    assign reset_conn_taken[h] = head_taken[h]
        && ck_ptype_class(header[h].route.ptype) == CLASS_REQ && header[h].conn == rconn_reset_idx;
  end

  c_header_first_cycle: cover property (@(posedge clk) disable iff (!rst_n)
      first_cycle && head_taken != '0);
  c_header_at_rconn_reset: cover property (@(posedge clk) disable iff (!rst_n)
      rconn_reset && reset_conn_taken != '0);

endmodule
