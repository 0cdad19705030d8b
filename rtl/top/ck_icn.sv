// Top level of the cusk-ICN node: router, six links and the network interface.
module ck_icn
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type axi_req_t = ck_axi_req_t,
    parameter type axi_rsp_t = ck_axi_rsp_t,
    parameter type apb_req_t = ck_apb_req_t,
    parameter type apb_rsp_t = ck_apb_rsp_t,
    parameter type cmd_req_t = ck_cmd_req_t,
    parameter type cmd_rsp_t = ck_cmd_rsp_t,
    parameter type cpl_req_t = ck_cpl_req_t,
    parameter type cpl_rsp_t = ck_cpl_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // TORUS LINKS
    output ck_phy_tx_t [NUM_LINKS-1:0] phy_tx,
    input  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx,
    // HOST
    input  cmd_req_t                   cmd_req,
    output cmd_rsp_t                   cmd_rsp,
    output cpl_req_t                   cpl_req,
    input  cpl_rsp_t                   cpl_rsp,
    output axi_req_t                   axi_req,
    input  axi_rsp_t                   axi_rsp,
    input  apb_req_t                   apb_req,
    output apb_rsp_t                   apb_rsp,
    output logic                       irq
);

  // RESET
  logic rst_n_sync;

  ck_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // CONFIGURATION
  ck_route_cfg_t                                                        route_cfg;
  ck_ni_cfg_t                                                           ni_cfg;
  logic             [     NUM_LINKS-1:0]                                link_enable;
  ck_link_status_t  [     NUM_LINKS-1:0]                                link_status;
  ck_sconn_t        [CFG.send_conns-1:0]                                sconn;
  ck_rconn_t        [CFG.recv_conns-1:0]                                rconn;
  logic                                                                 sconn_reset;
  logic             [        CONN_W-1:0]                                sconn_reset_idx;
  logic                                                                 rconn_reset;
  logic             [        CONN_W-1:0]                                rconn_reset_idx;
  logic                                                                 cfg_written;
  ck_link_evt_t     [     NUM_LINKS-1:0]                                link_evt;
  ck_router_evt_t   [     NUM_PORTS-1:0]                                router_evt;
  ck_inject_evt_t                                                       inject_evt;
  ck_eject_evt_t                                                        eject_evt;

  // POWER
  ck_pwr_cfg_t                                                          pwr_cfg;
  ck_pwr_state_e    [     NUM_PORTS-1:0]                                pwr_state;
  ck_pwr_evt_t      [     NUM_PORTS-1:0]                                pwr_evt;
  ck_link_pwr_t     [     NUM_LINKS-1:0]                                link_pwr;
  ck_link_pwr_ctl_t [     NUM_LINKS-1:0]                                link_pwr_ctl;
  logic             [     NUM_PORTS-1:0]                                port_clk_en;
  logic                                                                 alloc_clk_en;
  logic             [     NUM_PORTS-1:0]                                out_demand;
  logic             [     NUM_PORTS-1:0]                                in_empty;
  logic                                                                 inject_idle;
  logic                                                                 eject_idle;

  // ROUTER PORTS
  logic             [     NUM_PORTS-1:0]                                in_valid;
  ck_flit_t         [     NUM_PORTS-1:0]                                in_flit;
  logic             [     NUM_PORTS-1:0]                                in_free_valid;
  ck_vc_t           [     NUM_PORTS-1:0]                                in_free_vc;
  logic             [     NUM_PORTS-1:0][NUM_VCS-1:0][       OCC_W-1:0] in_occupancy;
  logic             [     NUM_PORTS-1:0]                                out_valid;
  ck_flit_t         [     NUM_PORTS-1:0]                                out_flit;
  logic             [     NUM_PORTS-1:0]                                out_ready;
  logic             [     NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit;
  logic             [     NUM_PORTS-1:0]                                out_restart;
  logic             [     NUM_PORTS-1:0]                                out_load;
  logic             [     NUM_PORTS-1:0][NUM_VCS-1:0][       OCC_W-1:0] out_load_count;

  // NETWORK INTERFACE
  axi_req_t                                                             axi_req_inject;
  axi_req_t                                                             axi_req_eject;
  logic                                                                 resp_valid;
  logic                                                                 resp_ready;
  ck_resp_t                                                             resp;
  logic                                                                 rx_resp_valid;
  ck_resp_t                                                             rx_resp;
  logic                                                                 resp_drop;
  logic                                                                 scpl_valid;
  logic                                                                 scpl_ready;
  ck_cpl_t                                                              scpl;

  // REGISTERS
  ck_csr #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .link_enable    (link_enable),
      .link_status    (link_status),
      .sconn          (sconn),
      .sconn_reset    (sconn_reset),
      .sconn_reset_idx(sconn_reset_idx),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .cfg_written    (cfg_written),
      .link_evt       (link_evt),
      .router_evt     (router_evt),
      .inject_evt     (inject_evt),
      .eject_evt      (eject_evt),
      .pwr_cfg        (pwr_cfg),
      .pwr_state      (pwr_state),
      .pwr_evt        (pwr_evt),
      .irq            (irq)
  );

  // POWER MANAGER
  ck_pwr #(
      .CFG(CFG)
  ) u_pwr (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .cfg         (pwr_cfg),
      .out_demand  (out_demand),
      .in_empty    (in_empty),
      .port_clk_en (port_clk_en),
      .alloc_clk_en(alloc_clk_en),
      .link_pwr    (link_pwr),
      .link_pwr_ctl(link_pwr_ctl),
      .inject_idle (inject_idle),
      .eject_idle  (eject_idle),
      .state       (pwr_state),
      .evt         (pwr_evt)
  );

  // LINKS
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    ck_link #(
        .CFG(CFG)
    ) u_link (
        .clk          (clk),
        .rst_n        (rst_n_sync),
        .enable       (link_enable[link]),
        .status       (link_status[link]),
        .phy_tx       (phy_tx[link]),
        .phy_rx       (phy_rx[link]),
        .tx_valid     (out_valid[link]),
        .tx_flit      (out_flit[link]),
        .tx_ready     (out_ready[link]),
        .tx_credit    (out_credit[link]),
        .tx_restart   (out_restart[link]),
        .tx_load      (out_load[link]),
        .tx_load_count(out_load_count[link]),
        .rx_valid     (in_valid[link]),
        .rx_flit      (in_flit[link]),
        .rx_free_valid(in_free_valid[link]),
        .rx_free_vc   (in_free_vc[link]),
        .rx_occupancy (in_occupancy[link]),
        .pwr_ctl      (link_pwr_ctl[link]),
        .pwr          (link_pwr[link]),
        .evt          (link_evt[link])
    );
  end

  // Host outputs never restart or load, because the interface is reset with the router.
  assign out_restart[PORT_H1:PORT_H0]    = '0;
  assign out_load[PORT_H1:PORT_H0]       = '0;
  assign out_load_count[PORT_H1:PORT_H0] = '0;

  // ROUTER
  ck_router #(
      .CFG(CFG)
  ) u_router (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .route_cfg     (route_cfg),
      .in_valid      (in_valid),
      .in_flit       (in_flit),
      .in_free_valid (in_free_valid),
      .in_free_vc    (in_free_vc),
      .in_occupancy  (in_occupancy),
      .out_valid     (out_valid),
      .out_flit      (out_flit),
      .out_ready     (out_ready),
      .out_credit    (out_credit),
      .out_restart   (out_restart),
      .out_load      (out_load),
      .out_load_count(out_load_count),
      .port_clk_en   (port_clk_en),
      .alloc_clk_en  (alloc_clk_en),
      .out_demand    (out_demand),
      .in_empty      (in_empty),
      .evt           (router_evt)
  );

  // INTERFACE CLOCK GATES
  // Each unit runs while it is not idle and in every cycle in which an input brings it work, so
  // the first cycle of a command, flit, credit, response, reset or register write is clocked.
  logic ni_started_q;
  logic inject_clk_en;
  logic eject_clk_en;
  logic inject_clk;
  logic eject_clk;

  // Both clocks also run during reset and in the first cycle after it. Otherwise an assertion
  // attempt started before a reset would end at the first edge after it.
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) ni_started_q <= 1'b0;
    else ni_started_q <= 1'b1;
  end

  assign inject_clk_en = !inject_idle || !ni_started_q || cmd_req.valid || axi_rsp.r_valid
      || in_free_valid[PORT_H1:PORT_H0] != '0 || resp_valid || rx_resp_valid || sconn_reset
      || cfg_written;

  assign eject_clk_en = !eject_idle || !ni_started_q || out_valid[PORT_H1:PORT_H0] != '0
      || axi_rsp.b_valid || scpl_valid || resp_drop || rconn_reset || cfg_written;

  ck_clock_gate u_inject_gate (
      .clk        (clk),
      .enable     (inject_clk_en),
      .test_enable(1'b0),
      .gated_clk  (inject_clk)
  );

  ck_clock_gate u_eject_gate (
      .clk        (clk),
      .enable     (eject_clk_en),
      .test_enable(1'b0),
      .gated_clk  (eject_clk)
  );

  // INJECTION
  ck_inject #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .cmd_req_t(cmd_req_t),
      .cmd_rsp_t(cmd_rsp_t)
  ) u_inject (
      .clk            (inject_clk),
      .free_clk       (clk),
      .clk_on         (inject_clk_en),
      .rst_n          (rst_n_sync),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .sconn          (sconn),
      .sconn_reset    (sconn_reset),
      .sconn_reset_idx(sconn_reset_idx),
      .cmd_req        (cmd_req),
      .cmd_rsp        (cmd_rsp),
      .axi_req        (axi_req_inject),
      .axi_rsp        (axi_rsp),
      .inj_valid      (in_valid[PORT_H1:PORT_H0]),
      .inj_flit       (in_flit[PORT_H1:PORT_H0]),
      .inj_free_valid (in_free_valid[PORT_H1:PORT_H0]),
      .inj_free_vc    (in_free_vc[PORT_H1:PORT_H0]),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl           (scpl),
      .evt            (inject_evt),
      .resp_drop      (resp_drop),
      .idle           (inject_idle)
  );

  // EJECTION
  ck_eject #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .cpl_req_t(cpl_req_t),
      .cpl_rsp_t(cpl_rsp_t)
  ) u_eject (
      .clk            (eject_clk),
      .free_clk       (clk),
      .clk_on         (eject_clk_en),
      .rst_n          (rst_n_sync),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .ej_valid       (out_valid[PORT_H1:PORT_H0]),
      .ej_flit        (out_flit[PORT_H1:PORT_H0]),
      .ej_ready       (out_ready[PORT_H1:PORT_H0]),
      .ej_credit      (out_credit[PORT_H1:PORT_H0]),
      .axi_req        (axi_req_eject),
      .axi_rsp        (axi_rsp),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl           (scpl),
      .cpl_req        (cpl_req),
      .cpl_rsp        (cpl_rsp),
      .resp_drop      (resp_drop),
      .evt            (eject_evt),
      .idle           (eject_idle)
  );

  // AXI MASTER
  // Reads belong to the injection side and writes to the ejection side.
  always_comb begin
    axi_req          = axi_req_eject;
    axi_req.ar       = axi_req_inject.ar;
    axi_req.ar_valid = axi_req_inject.ar_valid;
    axi_req.r_ready  = axi_req_inject.r_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A gated unit holds its outputs, so an idle unit must drive no pulse or valid.
  a_inject_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    inject_idle && !cmd_req.valid |-> inject_evt == '0 && in_valid[PORT_H1:PORT_H0] == '0
        && !scpl_valid && !axi_req_inject.ar_valid);
  a_eject_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    eject_idle |-> eject_evt == '0 && out_credit[PORT_H1:PORT_H0] == '0 && !resp_valid
        && !rx_resp_valid && !cpl_req.valid && !axi_req_eject.aw_valid
        && !axi_req_eject.w_valid);
`endif

endmodule
