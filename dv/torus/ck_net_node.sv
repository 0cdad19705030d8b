// One torus node without its network interface: router, six links and power manager.
module ck_net_node
  import ck_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  ck_route_cfg_t                           route_cfg,
    input  logic          [NUM_LINKS-1:0]           link_enable,
    output ck_link_status_t [NUM_LINKS-1:0]         link_status,
    // TORUS LINKS
    output ck_phy_tx_t    [NUM_LINKS-1:0]           phy_tx,
    input  ck_phy_rx_t    [NUM_LINKS-1:0]           phy_rx,
    // HOST INPUTS
    input  logic          [NUM_HOSTS-1:0]           inj_valid,
    input  ck_flit_t      [NUM_HOSTS-1:0]           inj_flit,
    output logic          [NUM_HOSTS-1:0]           inj_free_valid,
    output ck_vc_t        [NUM_HOSTS-1:0]           inj_free_vc,
    // HOST OUTPUTS
    output logic          [NUM_HOSTS-1:0]           ej_valid,
    output ck_flit_t      [NUM_HOSTS-1:0]           ej_flit,
    input  logic          [NUM_HOSTS-1:0]           ej_ready,
    input  logic [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit,
    // ROUTER PORTS SEEN BY THE CHECKERS
    output logic          [NUM_PORTS-1:0]           in_valid,
    output ck_flit_t      [NUM_PORTS-1:0]           in_flit,
    output logic          [NUM_PORTS-1:0]           out_valid,
    output ck_flit_t      [NUM_PORTS-1:0]           out_flit,
    output logic          [NUM_PORTS-1:0]           out_ready
);
  /*verilator hier_block*/

  // RESET
  logic rst_n_sync;

  ck_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // POWER
  ck_pwr_cfg_t                                                     pwr_cfg;
  ck_pwr_state_e    [NUM_PORTS-1:0]                                pwr_state;
  ck_pwr_evt_t      [NUM_PORTS-1:0]                                pwr_evt;
  ck_link_pwr_t     [NUM_LINKS-1:0]                                link_pwr;
  ck_link_pwr_ctl_t [NUM_LINKS-1:0]                                link_pwr_ctl;
  logic             [NUM_PORTS-1:0]                                port_clk_en;
  logic                                                            alloc_clk_en;
  logic             [NUM_PORTS-1:0]                                out_demand;
  logic             [NUM_PORTS-1:0]                                in_empty;

  // ROUTER PORTS
  logic             [NUM_PORTS-1:0]                                in_free_valid;
  ck_vc_t           [NUM_PORTS-1:0]                                in_free_vc;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][       OCC_W-1:0] in_occupancy;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit;
  logic             [NUM_PORTS-1:0]                                out_restart;
  logic             [NUM_PORTS-1:0]                                out_load;
  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][       OCC_W-1:0] out_load_count;
  ck_link_evt_t     [NUM_LINKS-1:0]                                link_evt;
  ck_router_evt_t   [NUM_PORTS-1:0]                                router_evt;

  // PWR_IDLE at its reset value of zero keeps every port out of low power, as in the load runs
  // of the full node.
  assign pwr_cfg = '0;

  ck_pwr u_pwr (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .cfg         (pwr_cfg),
      .out_demand  (out_demand),
      .in_empty    (in_empty),
      .port_clk_en (port_clk_en),
      .alloc_clk_en(alloc_clk_en),
      .link_pwr    (link_pwr),
      .link_pwr_ctl(link_pwr_ctl),
      .inject_idle (1'b0),
      .eject_idle  (1'b0),
      .state       (pwr_state),
      .evt         (pwr_evt)
  );

  // LINKS
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    ck_link u_link (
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

  // HOST PORTS
  assign in_valid[PORT_H1:PORT_H0]       = inj_valid;
  assign in_flit[PORT_H1:PORT_H0]        = inj_flit;
  assign inj_free_valid                  = in_free_valid[PORT_H1:PORT_H0];
  assign inj_free_vc                     = in_free_vc[PORT_H1:PORT_H0];
  assign ej_valid                        = out_valid[PORT_H1:PORT_H0];
  assign ej_flit                         = out_flit[PORT_H1:PORT_H0];
  assign out_ready[PORT_H1:PORT_H0]      = ej_ready;
  assign out_credit[PORT_H1:PORT_H0]     = ej_credit;
  assign out_restart[PORT_H1:PORT_H0]    = '0;
  assign out_load[PORT_H1:PORT_H0]       = '0;
  assign out_load_count[PORT_H1:PORT_H0] = '0;

  // ROUTER
  ck_router u_router (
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

endmodule
