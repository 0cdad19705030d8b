// One cusk-ICN, built once and instantiated at every node of the torus.
module ck_torus_dut
  import ck_pkg::*;
  import ck_torus_probe_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    output ck_phy_tx_t [NUM_LINKS-1:0] phy_tx,
    input  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx,
    input  ck_cmd_req_t                cmd_req,
    output ck_cmd_rsp_t                cmd_rsp,
    output ck_cpl_req_t                cpl_req,
    input  ck_cpl_rsp_t                cpl_rsp,
    output ck_axi_req_t                axi_req,
    input  ck_axi_rsp_t                axi_rsp,
    input  ck_apb_req_t                apb_req,
    output ck_apb_rsp_t                apb_rsp,
    output logic                       irq,
    output ck_probe_t                  probe
);
  /*verilator hier_block*/

  function automatic ck_cfg_t dut_config();
    ck_cfg_t cfg;
    cfg = CK_CFG_DEFAULT;
`ifdef CK_TORUS_SMALL_TRACKER
    cfg.tracker_entries = 32;
`endif
    return cfg;
  endfunction

  localparam ck_cfg_t DUT_CFG = dut_config();

  ck_icn #(
      .CFG(DUT_CFG)
  ) u_icn (
      .clk    (clk),
      .rst_n  (rst_n),
      .phy_tx (phy_tx),
      .phy_rx (phy_rx),
      .cmd_req(cmd_req),
      .cmd_rsp(cmd_rsp),
      .cpl_req(cpl_req),
      .cpl_rsp(cpl_rsp),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .irq    (irq)
  );

`ifdef CK_TORUS_DUMP
  assign probe = ck_probe_t'(0);
`else
  assign probe = u_icn.u_probe.probe;
`endif

endmodule
