// Layout tops of the units past 40,000 cells, at reduced table sizes or one input port.

// CONFIGURATIONS
package ck_reduced_pkg;
  import ck_pkg::*;

  function automatic ck_cfg_t ck_reduced_cfg(input int unsigned send_conns,
                                             input int unsigned recv_conns,
                                             input int unsigned tracker_entries,
                                             input int unsigned xfer_entries,
                                             input int unsigned cmd_queue_depth,
                                             input int unsigned axi_max_writes);
    ck_cfg_t cfg;
    cfg                 = CK_CFG_DEFAULT;
    cfg.send_conns      = send_conns;
    cfg.recv_conns      = recv_conns;
    cfg.tracker_entries = tracker_entries;
    cfg.xfer_entries    = xfer_entries;
    cfg.cmd_queue_depth = cmd_queue_depth;
    cfg.axi_max_writes  = axi_max_writes;
    return cfg;
  endfunction

  // Configurations of the tops and of their unit benches
  localparam ck_cfg_t CK_INJECT_REDUCED_CFG = ck_reduced_cfg(
      .send_conns(4),
      .recv_conns(64),
      .tracker_entries(256),
      .xfer_entries(4),
      .cmd_queue_depth(2),
      .axi_max_writes(8)
  );
  localparam ck_cfg_t CK_EJECT_REDUCED_CFG = ck_reduced_cfg(
      .send_conns(64),
      .recv_conns(4),
      .tracker_entries(64),
      .xfer_entries(64),
      .cmd_queue_depth(8),
      .axi_max_writes(4)
  );
  localparam ck_cfg_t CK_CSR_REDUCED_CFG = ck_reduced_cfg(
      .send_conns(4),
      .recv_conns(4),
      .tracker_entries(256),
      .xfer_entries(64),
      .cmd_queue_depth(8),
      .axi_max_writes(8)
  );

endpackage

// INJECTION SIDE
// Send connections and the transfer table go from 64 to 4 and each command queue from 8 to 2
// descriptors. The read limit stays at 8, because the staging RAM must stay 64 x 256 to map to
// its macro.
module ck_inject_reduced
  import ck_pkg::*;
  import ck_reduced_pkg::*;
#(
    localparam ck_cfg_t CFG = CK_INJECT_REDUCED_CFG
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  ck_route_cfg_t                       route_cfg,
    input  ck_ni_cfg_t                          ni_cfg,
    input  ck_sconn_t      [CFG.send_conns-1:0] sconn,
    input  logic                                sconn_reset,
    input  logic           [        CONN_W-1:0] sconn_reset_idx,
    input  ck_cmd_req_t                         cmd_req,
    output ck_cmd_rsp_t                         cmd_rsp,
    output ck_axi_req_t                         axi_req,
    input  ck_axi_rsp_t                         axi_rsp,
    output logic           [     NUM_HOSTS-1:0] inj_valid,
    output ck_flit_t       [     NUM_HOSTS-1:0] inj_flit,
    input  logic           [     NUM_HOSTS-1:0] inj_free_valid,
    input  ck_vc_t         [     NUM_HOSTS-1:0] inj_free_vc,
    input  logic                                resp_valid,
    output logic                                resp_ready,
    input  ck_resp_t                            resp,
    input  logic                                rx_resp_valid,
    input  ck_resp_t                            rx_resp,
    output logic                                scpl_valid,
    input  logic                                scpl_ready,
    output ck_cpl_t                             scpl,
    output ck_inject_evt_t                      evt,
    output logic                                resp_drop,
    output logic                                idle
);

  ck_inject #(
      .CFG(CFG)
  ) u_inject (
      .clk            (clk),
      .free_clk       (clk),
      .clk_on         (1'b1),
      .rst_n          (rst_n),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .sconn          (sconn),
      .sconn_reset    (sconn_reset),
      .sconn_reset_idx(sconn_reset_idx),
      .cmd_req        (cmd_req),
      .cmd_rsp        (cmd_rsp),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .inj_valid      (inj_valid),
      .inj_flit       (inj_flit),
      .inj_free_valid (inj_free_valid),
      .inj_free_vc    (inj_free_vc),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl           (scpl),
      .evt            (evt),
      .resp_drop      (resp_drop),
      .idle           (idle)
  );

endmodule

// EJECTION SIDE
// The tracker goes from 256 to 64 entries, which maps its RAM to the 64 x 256 macro, and the
// receive connections from 64 to 4, and write bursts in flight from 8 to 4.
module ck_eject_reduced
  import ck_pkg::*;
  import ck_reduced_pkg::*;
#(
    localparam ck_cfg_t CFG = CK_EJECT_REDUCED_CFG
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  ck_route_cfg_t                                                    route_cfg,
    input  ck_ni_cfg_t                                                       ni_cfg,
    input  ck_rconn_t    [CFG.recv_conns-1:0]                                rconn,
    input  logic                                                             rconn_reset,
    input  logic         [        CONN_W-1:0]                                rconn_reset_idx,
    input  logic         [     NUM_HOSTS-1:0]                                ej_valid,
    input  ck_flit_t     [     NUM_HOSTS-1:0]                                ej_flit,
    output logic         [     NUM_HOSTS-1:0]                                ej_ready,
    output logic         [     NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit,
    output ck_axi_req_t                                                      axi_req,
    input  ck_axi_rsp_t                                                      axi_rsp,
    output logic                                                             resp_valid,
    input  logic                                                             resp_ready,
    output ck_resp_t                                                         resp,
    output logic                                                             rx_resp_valid,
    output ck_resp_t                                                         rx_resp,
    input  logic                                                             scpl_valid,
    output logic                                                             scpl_ready,
    input  ck_cpl_t                                                          scpl,
    output ck_cpl_req_t                                                      cpl_req,
    input  ck_cpl_rsp_t                                                      cpl_rsp,
    input  logic                                                             resp_drop,
    output ck_eject_evt_t                                                    evt,
    output logic                                                             idle
);

  ck_eject #(
      .CFG(CFG)
  ) u_eject (
      .clk            (clk),
      .free_clk       (clk),
      .clk_on         (1'b1),
      .rst_n          (rst_n),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .ej_valid       (ej_valid),
      .ej_flit        (ej_flit),
      .ej_ready       (ej_ready),
      .ej_credit      (ej_credit),
      .axi_req        (axi_req),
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
      .evt            (evt),
      .idle           (idle)
  );

endmodule

// REGISTERS
// Send and receive connection tables go from 64 to 4 entries each. The counters are fixed by
// the ports and links.
module ck_csr_reduced
  import ck_pkg::*;
  import ck_reduced_pkg::*;
#(
    localparam ck_cfg_t CFG = CK_CSR_REDUCED_CFG
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  ck_apb_req_t                          apb_req,
    output ck_apb_rsp_t                          apb_rsp,
    output ck_route_cfg_t                        route_cfg,
    output ck_ni_cfg_t                           ni_cfg,
    output logic            [     NUM_LINKS-1:0] link_enable,
    input  ck_link_status_t [     NUM_LINKS-1:0] link_status,
    output ck_sconn_t       [CFG.send_conns-1:0] sconn,
    output logic                                 sconn_reset,
    output logic            [        CONN_W-1:0] sconn_reset_idx,
    output ck_rconn_t       [CFG.recv_conns-1:0] rconn,
    output logic                                 rconn_reset,
    output logic            [        CONN_W-1:0] rconn_reset_idx,
    output logic                                 cfg_written,
    input  ck_link_evt_t    [     NUM_LINKS-1:0] link_evt,
    input  ck_router_evt_t  [     NUM_PORTS-1:0] router_evt,
    input  ck_inject_evt_t                       inject_evt,
    input  ck_eject_evt_t                        eject_evt,
    output ck_pwr_cfg_t                          pwr_cfg,
    input  ck_pwr_state_e   [     NUM_PORTS-1:0] pwr_state,
    input  ck_pwr_evt_t     [     NUM_PORTS-1:0] pwr_evt,
    output logic                                 irq
);

  ck_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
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

endmodule

// VC ALLOCATOR, ONE INPUT PORT
// The allocator has no table to scale, because its size is set by 8 ports of 10 VCs. The bids,
// grants and arrivals of input ports 1 to 7 are tied low, so synthesis keeps only the logic of
// input port 0 (its 20 bid choices, arrival choice, ages and requests) against the full output
// state. Note that each output state bit then drives one input's choices instead of eight.
module ck_vcalloc_reduced
  import ck_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  ck_bid_t          [  NUM_VCS-1:0][          1:0] bid,
    input  ck_credit_state_t [NUM_PORTS-1:0]                credit_state,
    input  logic             [NUM_PORTS-1:0]                out_busy,
    input  logic             [NUM_LINKS-1:0][NUM_LINKS-1:0] out_roomier,
    input  logic             [NUM_PORTS-1:0]                credit_spent,
    input  ck_grant_t                                       grant,
    input  ck_bid_t                                         arrive_bid,
    input  ck_vc_t                                          arrive_vc,
    input  logic             [  NUM_VCS-1:0][          3:0] arrive_place,
    output ck_vc_req_t       [  NUM_VCS-1:0][          1:0] req,
    output logic             [  NUM_VCS-1:0][NUM_PORTS-1:0] head_ports,
    output logic                                            stall
);

  ck_bid_t    [NUM_PORTS-1:0][  NUM_VCS-1:0][          1:0] all_bid;
  ck_grant_t  [NUM_PORTS-1:0]                               all_grant;
  ck_bid_t    [NUM_PORTS-1:0]                               all_arrive_bid;
  ck_vc_t     [NUM_PORTS-1:0]                               all_arrive_vc;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][          3:0] all_arrive_place;
  // Outputs of input ports 1 to 7 are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  ck_vc_req_t [NUM_PORTS-1:0][  NUM_VCS-1:0][          1:0] all_req;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] all_head_ports;
  logic       [NUM_PORTS-1:0]                               all_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT PORT 0 ONLY
  always_comb begin
    all_bid             = '0;
    all_grant           = '0;
    all_arrive_bid      = '0;
    all_arrive_vc       = '0;
    all_arrive_place    = '0;
    all_bid[0]          = bid;
    all_grant[0]        = grant;
    all_arrive_bid[0]   = arrive_bid;
    all_arrive_vc[0]    = arrive_vc;
    all_arrive_place[0] = arrive_place;
  end

  assign req        = all_req[0];
  assign head_ports = all_head_ports[0];
  assign stall      = all_stall[0];

  ck_vcalloc #(
      .CFG(CK_CFG_DEFAULT)
  ) u_vcalloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (all_bid),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .out_roomier (out_roomier),
      .credit_spent(credit_spent),
      .grant       (all_grant),
      .arrive_bid  (all_arrive_bid),
      .arrive_vc   (all_arrive_vc),
      .arrive_place(all_arrive_place),
      .req         (all_req),
      .head_ports  (all_head_ports),
      .stall       (all_stall)
  );

endmodule
