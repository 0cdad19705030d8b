// Link layer of one torus port: framing, CRC, sequence, credits, bring-up and low power.
module ck_link
  import ck_pkg::*;
  import ck_link_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    output ck_link_status_t status,
    // PHY
    output ck_phy_tx_t phy_tx,
    input ck_phy_rx_t phy_rx,
    // ROUTER OUTPUT SIDE
    input logic tx_valid,
    input ck_flit_t tx_flit,
    output logic tx_ready,
    output logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] tx_credit,  // packets freed by the partner
    output logic tx_restart,  // partner came back fresh
    output logic tx_load,  // this side is fresh
    output logic [NUM_VCS-1:0][OCC_W-1:0] tx_load_count,
    // ROUTER INPUT SIDE
    output logic rx_valid,
    output ck_flit_t rx_flit,
    input logic rx_free_valid,
    input ck_vc_t rx_free_vc,
    input logic [NUM_VCS-1:0][OCC_W-1:0] rx_occupancy,
    // POWER
    input ck_link_pwr_ctl_t pwr_ctl,
    output ck_link_pwr_t pwr,
    // EVENTS
    output ck_link_evt_t evt
);

  // LINK CLOCK
  // The whole link, its power control included, runs on a clock that stops in low power. The
  // stop waits until the PHY has been in low power for three cycles, so the pulses of the last
  // words have ended. Every cause of a wake, a free from the input buffer, a cleared enable and
  // a pulse still high open the gate in the cycle they appear, so the edge that acts on them is
  // never lost.
  localparam int unsigned SETTLE_W = 2;

  logic                core_clk;
  logic                core_clk_en;
  logic                lp_asleep;
  logic                parked;
  logic [SETTLE_W-1:0] low_age;
  logic                output_pending;

  always_ff @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) low_age <= '0;
    else if (pwr.state != PWR_LOW) low_age <= '0;
    else if (low_age != '1) low_age <= low_age + 1'b1;
  end

  assign parked         = lp_asleep && low_age == '1;
  assign output_pending = evt != '0 || tx_credit != '0;
  assign core_clk_en    = !parked || !enable || rx_free_valid || output_pending;

  ck_clock_gate u_core_gate (
      .clk        (clk),
      .enable     (core_clk_en),
      .test_enable(1'b0),
      .gated_clk  (core_clk)
  );

  // RECEIVER
  ck_link_state_e state;
  logic           fresh;
  logic           seen;
  logic           partner_fresh;
  logic           partner_lost;
  logic           partner_reset;
  logic           retrain;
  logic           restart_q;
  logic           enter_up_q;
  logic           carrier_request;
  logic           region_base;
  logic           region_block;
  ck_rx_sync_t    sync;
  ck_rx_info_t    info;
  logic           region_valid;
  ck_credit_cnt_t region_credit;
  ck_seq_t        expected;
  logic           nak_request;
  logic           nak_sent;
  logic           ack_request;
  logic           rx_crc_error;
  logic           rx_seq_error;
  logic           rx_lost_packet;
  logic           rx_idle;
  logic           lp_enter;
  logic           lp_exit;
  logic           lp_train_hold;
  logic           lp_keep;

  ck_link_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk            (core_clk),
      .rst_n          (rst_n),
      .active         (state == LINK_TRAIN || state == LINK_UP),
      .link_up        (state == LINK_UP),
      .partner_reset  (partner_reset),
      .retrain        (retrain || lp_enter),
      .phy_valid      (phy_rx.valid),
      .phy_word       (phy_rx.word),
      .sync           (sync),
      .region_valid   (region_valid),
      .region_credit  (region_credit),
      .info           (info),
      .expected       (expected),
      .nak_request    (nak_request),
      .nak_sent       (nak_sent),
      .ack_request    (ack_request),
      .idle           (rx_idle),
      .rx_valid       (rx_valid),
      .rx_flit        (rx_flit),
      .evt_crc_error  (rx_crc_error),
      .evt_seq_error  (rx_seq_error),
      .evt_lost_packet(rx_lost_packet)
  );

  // BRING-UP
  ck_link_train u_train (
      .clk            (core_clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .lock           (phy_rx.lock),
      .word           (sync),
      .lp_hold        (lp_train_hold),
      .lp_enter       (lp_enter),
      .lp_exit        (lp_exit),
      .lp_keep        (lp_keep),
      .state          (state),
      .fresh          (fresh),
      .seen           (seen),
      .partner_fresh  (partner_fresh),
      .partner_lost   (partner_lost),
      .partner_reset  (partner_reset),
      .retrain        (retrain),
      .restart_q      (restart_q),
      .enter_up_q     (enter_up_q),
      .carrier_request(carrier_request),
      .region_base    (region_base),
      .region_block   (region_block),
      .load_q         (tx_load),
      .load_count_q   (tx_load_count)
  );

  assign tx_restart = restart_q;

  // CREDITS
  ck_credit_cnt_t local_count;

  ck_link_credit u_credit (
      .clk         (core_clk),
      .rst_n       (rst_n),
      .free_valid  (rx_free_valid),
      .free_vc     (rx_free_vc),
      .local_count (local_count),
      .region_valid(region_valid),
      .region_count(region_credit),
      .region_base (region_base),
      .region_block(region_block),
      .tx_credit   (tx_credit)
  );

  // TRANSMITTER
  logic    tx_replay;
  logic    tx_flit_sent;
  logic    tx_lost_word;
  logic    tx_lost_packet;
  logic    tx_idle;
  logic    tx_empty;
  logic    region_due;
  logic    lp_send;
  ck_ctl_e lp_ctl;
  ck_seq_t lp_arg;
  logic    lp_sent;
  logic    lp_hold;
  logic    lp_quiet;
  logic    lp_req;
  logic    ram_sleep;

  ck_link_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk            (core_clk),
      .free_clk       (clk),
      .clk_on         (core_clk_en),
      .rst_n          (rst_n),
      .state          (state),
      .fresh          (fresh),
      .seen           (seen),
      .echo           (partner_fresh),
      .partner_reset  (restart_q),
      .enter_up       (enter_up_q),
      .carrier_request(carrier_request),
      .lp_send        (lp_send),
      .lp_ctl         (lp_ctl),
      .lp_arg         (lp_arg),
      .lp_sent        (lp_sent),
      .hold           (lp_hold),
      .quiet          (lp_quiet),
      .enter_low      (lp_enter),
      .lp_req         (lp_req),
      .ram_sleep      (ram_sleep),
      .idle           (tx_idle),
      .empty          (tx_empty),
      .region_due     (region_due),
      .ack_in_valid   (info.region_valid),
      .ack_in         (info.ack),
      .nak_in_valid   (info.nak_valid),
      .nak_in         (info.nak_seq),
      .ack_value      (expected),
      .nak_request    (nak_request),
      .nak_sent       (nak_sent),
      .ack_request    (ack_request),
      .credit_free    (rx_free_valid),
      .credit_count   (local_count),
      .occupancy      (rx_occupancy),
      .tx_valid       (tx_valid),
      .tx_flit        (tx_flit),
      .tx_ready       (tx_ready),
      .phy_tx         (phy_tx),
      .evt_replay     (tx_replay),
      .evt_flit_tx    (tx_flit_sent),
      .evt_lost_word  (tx_lost_word),
      .evt_lost_packet(tx_lost_packet)
  );

  // LOW POWER
  logic link_idle;

  assign link_idle = tx_idle && rx_idle && !tx_valid && !rx_free_valid;

  ck_link_lp u_lp (
      .clk       (core_clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .link_state(state),
      .link_idle (link_idle),
      .region_due(region_due),
      .pwr_ctl   (pwr_ctl),
      .pwr       (pwr),
      .ram_sleep (ram_sleep),
      .lock      (phy_rx.lock),
      .lp_ack    (phy_rx.lp_ack),
      .wake_det  (phy_rx.wake_det),
      .lp_req    (lp_req),
      .ctl_valid (info.ctl_valid),
      .ctl       (info.ctl),
      .arg       (info.nak_seq),
      .seq_valid (info.seq_valid),
      .send_valid(lp_send),
      .send_ctl  (lp_ctl),
      .send_arg  (lp_arg),
      .send_taken(lp_sent),
      .tx_hold   (lp_hold),
      .tx_quiet  (lp_quiet),
      .tx_empty  (tx_empty),
      .train_hold(lp_train_hold),
      .enter_low (lp_enter),
      .keep_low  (lp_keep),
      .exit_low  (lp_exit),
      .asleep    (lp_asleep)
  );

  // STATUS AND EVENTS
  logic [1:0] lost_packet_pending;
  logic       retrain_q;
  logic       partner_reset_q;

  always_ff @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_packet_pending <= '0;
      retrain_q           <= 1'b0;
      partner_reset_q     <= 1'b0;
    end else begin
      lost_packet_pending <= lost_packet_pending - 2'(lost_packet_pending != '0)
                           + 2'(rx_lost_packet) + 2'(tx_lost_packet);
      retrain_q <= retrain;
      partner_reset_q <= partner_reset;
    end
  end

  always_comb begin
    status               = '0;
    status.state         = state;
    status.partner_fresh = partner_lost;

    evt                  = '0;
    evt.crc_error        = rx_crc_error;
    evt.seq_error        = rx_seq_error;
    evt.replay           = tx_replay;
    evt.retrain          = retrain_q;
    evt.lost_word        = tx_lost_word;
    evt.partner_reset    = partner_reset_q;
    evt.lost_packet      = lost_packet_pending != '0;
    evt.flit_tx          = tx_flit_sent;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Packets delivered and not yet freed, per VC, as the input buffer must see them.
  logic [NUM_VCS-1:0][OCC_W-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        held[vc] <= held[vc] + OCC_W'(rx_valid && rx_flit.head && rx_flit.vc == ck_vc_t'(vc))
                  - OCC_W'(rx_free_valid && rx_free_vc == ck_vc_t'(vc));
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_held
    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held[vc] <= OCC_W'(VC_MAX_OUTSTANDING));
    a_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_free_valid && rx_free_vc == ck_vc_t'(vc) |-> held[vc] != '0);
  end

  logic [31:0] held_total;

  always_comb begin
    held_total = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) held_total = held_total + 32'(held[vc]);
  end

  a_held_total :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= CFG.ibuf_credits);
  a_rx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_valid, tx_ready, phy_tx.valid, tx_restart, tx_load}
  ));
  a_bring_up_reports_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) fresh |-> !status.partner_fresh);
  a_restart_load_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_restart && tx_load));
  a_power_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {phy_rx.lp_ack, phy_rx.wake_det, pwr_ctl}
  ));

  // Nothing may be owed to the partner while the PHY is in low power.
  a_low_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwr.state == PWR_LOW |-> tx_idle && rx_idle && u_tx.ack_value == u_tx.sent_ack);
  a_low_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwr.state == PWR_LOW |-> !rx_valid && !phy_tx.valid && !info.region_valid && !info.ctl_valid);
  a_low_not_up :
  assert property (@(posedge clk) disable iff (!rst_n) pwr.state == PWR_LOW |-> state == LINK_LOW);

  // A stopped core drives nothing that a reader could take as a new word, flit or credit.
  a_parked_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !core_clk_en |-> !rx_valid && !tx_ready && !tx_restart && !tx_load && !phy_tx.valid
        && !info.region_valid && !info.ctl_valid && !info.seq_valid && !sync.valid && !nak_request);
`endif

endmodule
