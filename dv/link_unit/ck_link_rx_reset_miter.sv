// Two copies of ck_link_rx on shared inputs, the second given another reset value by nak_reset.sby.
module ck_link_rx_reset_miter
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         active,
    input logic         link_up,
    input logic         partner_reset,
    input logic         retrain,
    input logic         phy_valid,
    input ck_phy_word_t phy_word,
    input logic         nak_sent
);

  ck_rx_sync_t       gold_sync;
  ck_rx_sync_t       gate_sync;
  ck_rx_info_t       gold_info;
  ck_rx_info_t       gate_info;
  logic              gold_region_valid;
  logic              gate_region_valid;
  ck_credit_cnt_t    gold_region_credit;
  ck_credit_cnt_t    gate_region_credit;
  ck_seq_t           gold_expected;
  ck_seq_t           gate_expected;
  logic              gold_nak_request;
  logic              gate_nak_request;
  logic              gold_ack_request;
  logic              gate_ack_request;
  logic              gold_idle;
  logic              gate_idle;
  logic              gold_rx_valid;
  logic              gate_rx_valid;
  ck_flit_t          gold_rx_flit;
  ck_flit_t          gate_rx_flit;
  logic        [2:0] gold_evt;
  logic        [2:0] gate_evt;

  ck_link_rx u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .link_up        (link_up),
      .partner_reset  (partner_reset),
      .retrain        (retrain),
      .phy_valid      (phy_valid),
      .phy_word       (phy_word),
      .sync           (gold_sync),
      .region_valid   (gold_region_valid),
      .region_credit  (gold_region_credit),
      .info           (gold_info),
      .expected       (gold_expected),
      .nak_request    (gold_nak_request),
      .nak_sent       (nak_sent),
      .ack_request    (gold_ack_request),
      .idle           (gold_idle),
      .rx_valid       (gold_rx_valid),
      .rx_flit        (gold_rx_flit),
      .evt_crc_error  (gold_evt[0]),
      .evt_seq_error  (gold_evt[1]),
      .evt_lost_packet(gold_evt[2])
  );

  ck_link_rx u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .link_up        (link_up),
      .partner_reset  (partner_reset),
      .retrain        (retrain),
      .phy_valid      (phy_valid),
      .phy_word       (phy_word),
      .sync           (gate_sync),
      .region_valid   (gate_region_valid),
      .region_credit  (gate_region_credit),
      .info           (gate_info),
      .expected       (gate_expected),
      .nak_request    (gate_nak_request),
      .nak_sent       (nak_sent),
      .ack_request    (gate_ack_request),
      .idle           (gate_idle),
      .rx_valid       (gate_rx_valid),
      .rx_flit        (gate_rx_flit),
      .evt_crc_error  (gate_evt[0]),
      .evt_seq_error  (gate_evt[1]),
      .evt_lost_packet(gate_evt[2])
  );

  // RESET WINDOW
  // In ck_link the link is down from reset until the quiet time has passed, so active and
  // link_up are low in the cycle after reset.
  logic first_cycle = 1'b1;
  logic reset_seen = 1'b0;
  logic reset_window;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    reset_seen  <= !rst_n;
  end

  assign reset_window = !rst_n || reset_seen;

  always_comb begin
    if (reset_window) assume (!active && !link_up);
  end

  // SAME START
  always_comb begin
    if (first_cycle) begin
      assume (u_gold.in_valid == u_gate.in_valid);
      assume (u_gold.in_word == u_gate.in_word);
      assume (u_gold.check_valid == u_gate.check_valid);
      assume (u_gold.check_body == u_gate.check_body);
      assume (u_gold.expected == u_gate.expected);
      assume (u_gold.waiting == u_gate.waiting);
      assume (u_gold.nak_request == u_gate.nak_request);
      assume (u_gold.nak_timer == u_gate.nak_timer);
      assume (u_gold.drop_count == u_gate.drop_count);
      assume (u_gold.drop_seq == u_gate.drop_seq);
      assume (u_gold.ack_request == u_gate.ack_request);
      assume (u_gold.in_packet == u_gate.in_packet);
      assume (u_gold.filling == u_gate.filling);
      assume (u_gold.remaining == u_gate.remaining);
      assume (u_gold.packet_vc == u_gate.packet_vc);
      assume (u_gold.rx_valid == u_gate.rx_valid);
      assume (u_gold.evt_lost_packet == u_gate.evt_lost_packet);
      assume (u_gold.rx_flit == u_gate.rx_flit);
      assume (u_gold.region_valid_q == u_gate.region_valid_q);
      assume (u_gold.nak_valid_q == u_gate.nak_valid_q);
      assume (u_gold.ctl_valid_q == u_gate.ctl_valid_q);
      assume (u_gold.seq_valid_q == u_gate.seq_valid_q);
      assume (u_gold.ack_q == u_gate.ack_q);
      assume (u_gold.nak_seq_q == u_gate.nak_seq_q);
      assume (u_gold.ctl_q == u_gate.ctl_q);
      assume (u_gold.evt_crc_error == u_gate.evt_crc_error);
      assume (u_gold.evt_seq_error == u_gate.evt_seq_error);
    end
  end

  // STATE
  // Every register is equal in both copies, except nak_request inside the reset window.
  always_comb begin
    assert (u_gold.in_valid == u_gate.in_valid);
    assert (u_gold.in_word == u_gate.in_word);
    assert (u_gold.check_valid == u_gate.check_valid);
    assert (u_gold.check_body == u_gate.check_body);
    assert (u_gold.expected == u_gate.expected);
    assert (u_gold.waiting == u_gate.waiting);
    assert (u_gold.nak_request == u_gate.nak_request || reset_window);
    assert (u_gold.nak_timer == u_gate.nak_timer);
    assert (u_gold.drop_count == u_gate.drop_count);
    assert (u_gold.drop_seq == u_gate.drop_seq);
    assert (u_gold.ack_request == u_gate.ack_request);
    assert (u_gold.in_packet == u_gate.in_packet);
    assert (u_gold.filling == u_gate.filling);
    assert (u_gold.remaining == u_gate.remaining);
    assert (u_gold.packet_vc == u_gate.packet_vc);
    assert (u_gold.rx_valid == u_gate.rx_valid);
    assert (u_gold.evt_lost_packet == u_gate.evt_lost_packet);
    assert (u_gold.rx_flit == u_gate.rx_flit);
    assert (u_gold.region_valid_q == u_gate.region_valid_q);
    assert (u_gold.nak_valid_q == u_gate.nak_valid_q);
    assert (u_gold.ctl_valid_q == u_gate.ctl_valid_q);
    assert (u_gold.seq_valid_q == u_gate.seq_valid_q);
    assert (u_gold.ack_q == u_gate.ack_q);
    assert (u_gold.nak_seq_q == u_gate.nak_seq_q);
    assert (u_gold.ctl_q == u_gate.ctl_q);
    assert (u_gold.evt_crc_error == u_gate.evt_crc_error);
    assert (u_gold.evt_seq_error == u_gate.evt_seq_error);
  end

  // OUTPUTS
  // nak_request and idle may differ only inside the reset window, where ck_link reads neither.
  always_comb begin
    assert (gold_sync == gate_sync);
    assert (gold_info == gate_info);
    assert (gold_region_valid == gate_region_valid);
    assert (gold_region_credit == gate_region_credit);
    assert (gold_expected == gate_expected);
    assert (gold_ack_request == gate_ack_request);
    assert (gold_rx_valid == gate_rx_valid);
    assert (gold_rx_flit == gate_rx_flit);
    assert (gold_evt == gate_evt);
    assert (gold_nak_request == gate_nak_request || reset_window);
    assert (gold_idle == gate_idle || reset_window);
  end

  // The copies differ at all: the other reset value is seen after a reset.
  always_comb begin
    cover (gold_nak_request != gate_nak_request);
  end

endmodule
