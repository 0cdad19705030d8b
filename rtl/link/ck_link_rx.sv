// Link receiver: sideword check, go-back-N receive state and packet framing to the router.
module ck_link_rx
  import ck_pkg::*;
  import ck_link_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         active,          // link enabled
    input  logic         link_up,
    input  logic         partner_reset,   // in the cycle its TRAIN word is decided
    input  logic         retrain,         // in the cycle the link leaves UP
    // PHY
    input  logic         phy_valid,
    input  ck_phy_word_t phy_word,
    // CHECKED WORD
    output ck_rx_sync_t  sync,            // word decided this cycle
    output logic         region_valid,    // its link region, for the credits
    output ck_credit_cnt_t region_credit,
    output ck_rx_info_t  info,            // link region and NAK, one cycle later
    // TRANSMITTER
    output ck_seq_t      expected,        // ACK to send
    output logic         nak_request,
    input  logic         nak_sent,
    output logic         ack_request,     // replay marker seen, send the ACK again
    output logic         idle,            // no packet open, no replay awaited
    // ROUTER
    output logic         rx_valid,
    output ck_flit_t     rx_flit,
    // EVENTS
    output logic         evt_crc_error,
    output logic         evt_seq_error,
    output logic         evt_lost_packet
);

  // INPUT REGISTER
  logic             in_valid;
  logic [PHY_W-1:0] in_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= active && phy_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_valid) in_word <= phy_word;
  end

  // SIDEWORD CHECK
  logic        [FLIT_W-1:0] in_data;
  ck_side_t                 in_side;
  ck_side_t                 data_term;
  ck_side_t                 rest_term;
  ck_side_t                 seq_rest;
  ck_side_t                 poison_rest;
  ck_seq_t                  seq_plain;
  ck_seq_t                  seq_poison;
  ck_rx_word_t              check_next;

  assign in_data = in_word[FLIT_W-1:0];
  assign in_side = in_word[PHY_W-1:FLIT_W];

  ck_link_crc u_crc (
      .data(in_data),
      .term(data_term)
  );

  // A word is good when what is left after the data term is the term of some sequence number
  // with kind 0 or 1, or the control term. Decoding the number rather than comparing against the
  // expected one tells a corrupted word from a good word out of order.
  assign rest_term   = in_side ^ data_term;
  assign seq_rest    = rest_term ^ KIND_TERMS[WK_SEQ];
  assign poison_rest = rest_term ^ KIND_TERMS[WK_POISON];
  assign seq_plain   = seq_decode(seq_rest);
  assign seq_poison  = seq_decode(poison_rest);

  always_comb begin
    check_next        = '0;
    check_next.valid  = in_valid;
    check_next.data   = in_data;
    check_next.ctl_ok = rest_term == KIND_TERMS[WK_CTRL];
    if (!check_next.ctl_ok && seq_term(seq_plain) == seq_rest) begin
      check_next.seq_ok = 1'b1;
      check_next.seq    = seq_plain;
    end else if (!check_next.ctl_ok && seq_term(seq_poison) == poison_rest) begin
      check_next.seq_ok = 1'b1;
      check_next.poison = 1'b1;
      check_next.seq    = seq_poison;
    end
  end

  logic        check_valid;
  ck_rx_word_t check_body;
  ck_rx_word_t check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= in_valid && active;
    end
  end

  always_ff @(posedge clk) begin
    check_body <= check_next;
  end

  always_comb begin
    check       = check_body;
    check.valid = check_valid;
  end

  // WORD DECISION
  ck_hdr_flit_t                    header;
  ck_ctl_word_t                    ctl_word;
  logic                            word_bad;
  logic                            word_ctl;
  logic                            word_seq;
  logic                            marker;
  logic                            marker_ok;
  ck_seq_t                         marker_gap;
  logic                            accept;
  logic                            duplicate;
  logic                            out_of_order;
  logic                            enter_wait;
  logic                            nak_repeat;
  logic                            waiting;
  logic         [ NAK_TIMER_W-1:0] nak_timer;
  logic         [REPLAY_CNT_W-1:0] drop_count;
  ck_seq_t                         drop_seq;

  assign header       = ck_hdr_flit_t'(check.data);
  assign ctl_word     = ck_ctl_word_t'(check.data);
  assign word_bad     = check.valid && !check.ctl_ok && !check.seq_ok;
  assign word_ctl     = check.valid && check.ctl_ok;
  assign word_seq     = check.valid && check.seq_ok && link_up;

  assign marker       = word_ctl && link_up && ctl_word.ctl == CTL_REPLAY;
  assign marker_gap   = expected - ctl_word.arg;
  assign marker_ok    = marker && marker_gap <= ck_seq_t'(REPLAY_DEPTH);
  assign duplicate    = word_seq && drop_count != '0 && check.seq == drop_seq;
  assign accept       = word_seq && drop_count == '0 && check.seq == expected;
  assign out_of_order = word_seq && !accept && !duplicate;
  assign enter_wait   = link_up && !waiting && (word_bad || out_of_order);
  assign nak_repeat   = waiting && nak_timer == NAK_TIMER_W'(NAK_TIMEOUT - 1);

  // GO-BACK-N STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected    <= '0;
      waiting     <= 1'b0;
      nak_request <= 1'b0;
      nak_timer   <= '0;
      drop_count  <= '0;
      drop_seq    <= '0;
      ack_request <= 1'b0;
    end else begin
      ack_request <= marker_ok;
      if (partner_reset) expected <= '0;
      else if (accept) expected <= expected + 1'b1;

      if (partner_reset || retrain || !active) begin
        waiting     <= 1'b0;
        nak_request <= 1'b0;
        nak_timer   <= '0;
        drop_count  <= '0;
      end else begin
        if (duplicate) begin
          drop_count <= drop_count - 1'b1;
          drop_seq   <= drop_seq + 1'b1;
        end else if (marker_ok) begin
          drop_count <= REPLAY_CNT_W'(marker_gap);
          drop_seq   <= ctl_word.arg;
        end else if (word_bad || out_of_order) begin
          drop_count <= '0;
        end

        // A good marker ends the wait as well, because the replay behind it resends the expected
        // word if the partner still holds it, and a wait with nothing left to resend would
        // otherwise repeat its NAK for ever.
        if (accept || marker_ok) waiting <= 1'b0;
        else if (enter_wait) waiting <= 1'b1;

        if (enter_wait || nak_repeat) nak_timer <= '0;
        else if (waiting) nak_timer <= nak_timer + 1'b1;

        if (enter_wait || nak_repeat) nak_request <= 1'b1;
        else if (nak_sent || accept || marker_ok) nak_request <= 1'b0;
      end
    end
  end

  // PACKET FRAMING
  logic               in_packet;
  logic               filling;  // partner reset, completing the packet with filler
  logic   [LEN_W-1:0] remaining;
  ck_vc_t             packet_vc;
  logic               is_header;

  assign is_header = !in_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet       <= 1'b0;
      filling         <= 1'b0;
      remaining       <= '0;
      packet_vc       <= '0;
      rx_valid        <= 1'b0;
      evt_lost_packet <= 1'b0;
    end else begin
      rx_valid        <= 1'b0;
      evt_lost_packet <= 1'b0;
      if (partner_reset) begin
        filling         <= in_packet;
        evt_lost_packet <= in_packet;
      end else if (filling) begin
        rx_valid  <= 1'b1;
        remaining <= remaining - 1'b1;
        if (remaining == LEN_W'(1)) begin
          in_packet <= 1'b0;
          filling   <= 1'b0;
        end
      end else if (accept) begin
        rx_valid <= 1'b1;
        if (is_header) begin
          packet_vc <= header.link.vc;
          remaining <= header.hdr.route.len;
          in_packet <= header.hdr.route.len != '0;
        end else begin
          remaining <= remaining - 1'b1;
          if (remaining == LEN_W'(1)) in_packet <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (partner_reset || filling) begin
      rx_flit.head   <= 1'b0;
      rx_flit.tail   <= remaining == LEN_W'(1);
      rx_flit.poison <= 1'b1;
      rx_flit.vc     <= packet_vc;
      rx_flit.data   <= '0;
    end else if (accept) begin
      rx_flit.head   <= is_header;
      rx_flit.tail   <= is_header ? header.hdr.route.len == '0 : remaining == LEN_W'(1);
      rx_flit.poison <= check.poison;
      rx_flit.vc     <= is_header ? header.link.vc : packet_vc;
      rx_flit.data   <= check.data;
    end
  end

  // INFO TO THE LINK
  logic           region_valid_q;
  logic           nak_valid_q;
  logic           ctl_valid_q;
  logic           seq_valid_q;
  ck_seq_t        ack_q;
  ck_seq_t        nak_seq_q;
  ck_ctl_e        ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_valid_q <= 1'b0;
      nak_valid_q    <= 1'b0;
      ctl_valid_q    <= 1'b0;
      seq_valid_q    <= 1'b0;
    end else begin
      region_valid_q <= region_valid;
      nak_valid_q    <= word_ctl && ctl_word.ctl == CTL_NAK;
      ctl_valid_q    <= word_ctl;
      seq_valid_q    <= word_seq;
    end
  end

  always_ff @(posedge clk) begin
    ack_q     <= ctl_word.link.ack;
    nak_seq_q <= ctl_word.arg;
    ctl_q     <= ctl_word.ctl;
  end

  always_comb begin
    info.region_valid = region_valid_q;
    info.ack          = ack_q;
    info.nak_valid    = nak_valid_q;
    info.nak_seq      = nak_seq_q;
    info.ctl_valid    = ctl_valid_q;
    info.ctl          = ctl_q;
    info.seq_valid    = seq_valid_q;

    sync.valid        = check.valid;
    sync.good         = check.valid && (check.ctl_ok || check.seq_ok);
    sync.train        = word_ctl && ctl_word.ctl == CTL_TRAIN;
    sync.fresh        = ctl_word.fresh;
    sync.seen         = ctl_word.arg[TRAIN_SEEN_BIT];
    sync.echo         = ctl_word.arg[TRAIN_ECHO_BIT];
    sync.occupancy    = ctl_word.occupancy;
  end

  assign region_valid  = word_ctl || (accept && is_header);
  assign region_credit = ctl_word.link.credit;

  assign idle = !in_packet && !filling && !waiting && !nak_request;

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_crc_error <= 1'b0;
      evt_seq_error <= 1'b0;
    end else begin
      evt_crc_error <= word_bad;
      evt_seq_error <= out_of_order;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    check.valid |-> !(check.ctl_ok && check.seq_ok));
  a_drop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count <= REPLAY_CNT_W'(REPLAY_DEPTH));
  a_no_accept_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) filling |-> !accept);
  a_len_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && is_header |-> header.hdr.route.len <= LEN_W'(CFG.max_payload));
  a_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && is_header |-> header.link.vc < ck_vc_t'(NUM_VCS));
  a_tail_closes :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_flit.tail |-> !in_packet);
  a_head_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_valid && rx_flit.head && !rx_flit.tail |-> in_packet);
  a_ctl_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_ctl |-> ctl_word.rsvd == '0 && ctl_word.link.rsvd == '0 && ctl_word.link.vc == '0);
  a_ctl_train_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_ctl && ctl_word.ctl != CTL_TRAIN |-> !ctl_word.fresh && ctl_word.occupancy == '0);
  a_train_arg :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_ctl && ctl_word.ctl == CTL_TRAIN |-> ctl_word.arg[LINK_SEQ_W-1:TRAIN_ECHO_BIT+1] == '0);
  a_wait_not_up :
  assert property (@(posedge clk) disable iff (!rst_n) !active |=> !waiting);
`endif

endmodule
