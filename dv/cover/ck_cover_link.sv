module ck_cover_link
  import ck_pkg::*;  // not ck_link_pkg, which benches without a link do not compile
(
    input logic             clk,
    input logic             rst_n,
    input logic             train_valid,  // good TRAIN word
    input logic             ctl_valid,  // other good link-control word
    input ck_ctl_e          ctl,
    input ck_link_pwr_ctl_t pwr_ctl,
    input ck_link_pwr_t     pwr,
    input ck_link_evt_t     evt,
    input logic             partner_lost,  // partner_fresh of LINK_STATUS
    input logic             region_due,
    input logic             lp_req,
    input logic             wake_det
);

  localparam int unsigned WAKE_WINDOW = 128;  // two ACK loops after the link is up again
  localparam int unsigned WAKE_DET_SLACK = 24;  // partner's wake_det after an ordinary wake

  logic [$clog2(WAKE_WINDOW+1)-1:0] since_wake;
  logic                             waking;
  logic [7:0]                       ctl_seen;

  // The words sent first after a wake are those a replay resends, so the wake counts until they
  // have had two ACK loops to be acknowledged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_wake <= '1;
    else if (pwr.state == PWR_WAKE) since_wake <= '0;
    else if (since_wake != '1) since_wake <= since_wake + 1'b1;
  end

  assign waking = pwr.state == PWR_WAKE || since_wake < WAKE_WINDOW;

  // LINK-CONTROL WORDS RECEIVED
  always_comb begin
    ctl_seen = '0;
    if (ctl_valid) ctl_seen[ctl] = 1'b1;
    if (train_valid) ctl_seen[CTL_TRAIN] = 1'b1;
  end

  c_carrier: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_CARRIER]);
  c_nak: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_NAK]);
  c_replay: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_REPLAY]);
  c_train: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_TRAIN]);
  c_lp_req: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_LP_REQ]);
  c_lp_ack: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_LP_ACK]);
  c_lp_nak: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_LP_NAK]);
  c_lp_cancel: cover property (@(posedge clk) disable iff (!rst_n) ctl_seen[CTL_LP_CANCEL]);

  // PARTNER RESET
  c_partner_lost: cover property (@(posedge clk) disable iff (!rst_n) $rose(partner_lost));

  // LOW POWER
  c_replay_during_wake: cover property (@(posedge clk) disable iff (!rst_n)
      evt.replay && waking);

  // The partner's PHY starts to wake long after this side's, as when it was still entering
  logic [$clog2(WAKE_DET_SLACK+1)-1:0] since_lp_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_lp_req <= '0;
    else if (lp_req || pwr.state != PWR_WAKE) since_lp_req <= '0;
    else if (since_lp_req != '1) since_lp_req <= since_lp_req + 1'b1;
  end

  c_partner_wakes_late: cover property (@(posedge clk) disable iff (!rst_n)
      $rose(wake_det) && since_lp_req > WAKE_DET_SLACK);

  // A due region makes the link withdraw or refuse entry, so the point is the request itself
  c_request_with_region_due: cover property (@(posedge clk) disable iff (!rst_n)
      pwr_ctl.request && !pwr_ctl.wake && region_due);

endmodule
