bind ck_router ck_cover_router u_cover_router (
    .clk         (clk),
    .rst_n       (rst_n),
    .route_cfg   (route_cfg),
    .in_valid    (in_valid),
    .in_flit     (in_flit),
    .out_valid   (out_valid),
    .out_flit    (out_flit),
    .out_ready   (out_ready),
    .take        (take),
    .bid         (bid),
    .credit_state(credit_state)
);

bind ck_link ck_cover_link u_cover_link (
    .clk       (clk),
    .rst_n     (rst_n),
    .train_valid(sync.valid && sync.train),
    .ctl_valid (info.ctl_valid),
    .ctl       (info.ctl),
    .pwr_ctl   (pwr_ctl),
    .pwr       (pwr),
    .evt       (evt),
    .partner_lost(status.partner_fresh),
    .region_due(region_due),
    .lp_req    (phy_tx.lp_req),
    .wake_det  (phy_rx.wake_det)
);

bind ck_link_rx ck_cover_link_rx u_cover_link_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .in_packet    (in_packet),
    .evt_crc_error(evt_crc_error)
);

bind ck_pwr ck_cover_pwr u_cover_pwr (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state)
);

bind ck_inject ck_cover_inject u_cover_inject (
    .clk          (clk),
    .rst_n        (rst_n),
    .axi_req      (axi_req),
    .axi_rsp      (axi_rsp),
    .inj_valid    (inj_valid),
    .inj_flit     (inj_flit),
    .sconn_reset  (sconn_reset),
    .sconn_reset_idx(sconn_reset_idx),
    .cmd_req      (cmd_req),
    .cmd_rsp      (cmd_rsp),
    .rx_resp_valid(rx_resp_valid),
    .rx_resp      (rx_resp),
    .resp_drop    (resp_drop)
);

bind ck_eject ck_cover_eject u_cover_eject (
    .clk     (clk),
    .rst_n   (rst_n),
    .axi_req (axi_req),
    .axi_rsp (axi_rsp),
    .evt     (evt),
    .ej_valid(ej_valid),
    .ej_ready(ej_ready),
    .ej_flit (ej_flit),
    .rconn_reset(rconn_reset),
    .rconn_reset_idx(rconn_reset_idx)
);

bind ck_eject_trk ck_cover_tracker #(
    .ENTRIES(ENTRIES),
    .CNT_W  (CNT_W)
) u_cover_tracker (
    .clk        (clk),
    .rst_n      (rst_n),
    .free_count (free_count),
    .close_valid(close_valid),
    .close_conn (close_conn),
    .listed     (~free_q & ~held_q),
    .complete   (all_acc_q),
    .entry_conn (conn_q)
);

bind ck_csr ck_cover_csr u_cover_csr (
    .clk    (clk),
    .rst_n  (rst_n),
    .apb_req(apb_req),
    .apb_rsp(apb_rsp)
);
