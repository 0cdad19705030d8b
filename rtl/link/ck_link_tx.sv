// Link transmitter: word scheduling, replay buffer, stamping and sideword.
module ck_link_tx
  import ck_pkg::*;
  import ck_link_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic           clk,
    input  logic           free_clk,         // ungated, for the RAM gate
    input  logic           clk_on,           // enable of the gate of clk
    input  logic           rst_n,
    // LINK STATE
    input  ck_link_state_e state,
    input  logic           fresh,
    input  logic           seen,
    input  logic           echo,
    input  logic           partner_reset,    // aligned with the ACK and NAK inputs
    input  logic           enter_up,
    input  logic           carrier_request,
    // LOW POWER
    input  logic           lp_send,          // LP word waiting to be sent
    input  ck_ctl_e        lp_ctl,
    input  ck_seq_t        lp_arg,
    output logic           lp_sent,
    input  logic           hold,             // take no flit
    input  logic           quiet,            // choose no word
    input  logic           enter_low,        // UP to LOW at the next edge
    input  logic           lp_req,
    input  logic           ram_sleep,
    output logic           idle,             // everything acknowledged, no replay, no packet open
    output logic           empty,            // no word chosen or leaving
    output logic           region_due,       // ACK or credit change not yet sent
    // RECEIVER
    input  logic           ack_in_valid,
    input  ck_seq_t        ack_in,
    input  logic           nak_in_valid,
    input  ck_seq_t        nak_in,
    input  ck_seq_t        ack_value,
    input  logic           nak_request,
    output logic           nak_sent,
    input  logic           ack_request,
    // STAMPS
    input  logic           credit_free,      // credit_count rises at the next edge
    input  ck_credit_cnt_t credit_count,
    input  ck_occupancy_t  occupancy,
    // ROUTER
    input  logic           tx_valid,
    input  ck_flit_t       tx_flit,
    output logic           tx_ready,
    // PHY
    output ck_phy_tx_t     phy_tx,
    // EVENTS
    output logic           evt_replay,
    output logic           evt_flit_tx,
    output logic           evt_lost_word,
    output logic           evt_lost_packet
);

  typedef enum logic [1:0] {
    SLOT_NONE   = 2'd0,
    SLOT_NEW    = 2'd1,
    SLOT_REPLAY = 2'd2,
    SLOT_CTRL   = 2'd3
  } ck_slot_e;

  localparam int unsigned LOST_W = 8;

  logic link_up;
  logic link_train;

  assign link_up    = state == LINK_UP;
  assign link_train = state == LINK_TRAIN;

  // SEQUENCE AND REPLAY STATE
  ck_seq_t                   next_seq;
  ck_seq_t                   acked;
  ck_seq_t                   unacked;
  ck_seq_t                   replay_ptr;
  ck_seq_t                   marker_seq;
  logic                      replaying;
  logic                      replay_active;
  logic                      marker_pending;
  logic                      full;
  logic    [ACK_TIMER_W-1:0] ack_timer;

  assign unacked       = next_seq - acked;
  assign full          = unacked >= ck_seq_t'(REPLAY_DEPTH);
  assign replay_active = replaying && replay_ptr != next_seq;

  // ACK AND NAK
  logic    ack_valid;
  logic    nak_valid;
  ck_seq_t acked_next;
  logic    timeout;
  logic    returning;
  logic    resume;
  logic    start_replay;
  ck_seq_t start_seq;

  assign ack_valid = ack_in_valid && ck_seq_t'(ack_in - acked) <= unacked;
  assign nak_valid = link_up && nak_in_valid && ck_seq_t'(nak_in - acked) <= unacked;

  always_comb begin
    acked_next = acked;
    if (nak_valid) acked_next = nak_in;
    else if (ack_valid) acked_next = ack_in;
  end

  assign timeout      = link_up && ack_timer == ACK_TIMER_W'(ACK_TIMEOUT - 1);
  assign resume       = enter_up && returning;
  assign start_replay = !partner_reset && (nak_valid || resume || timeout);
  assign start_seq    = nak_valid ? nak_in : acked;

  // CARRIER DUE
  ck_slot_e                           slot_kind;
  ck_ctl_e                            slot_ctl;
  ck_seq_t                            slot_arg;
  logic                               slot_head;
  ck_seq_t                            sent_ack;
  ck_credit_cnt_t                     sent_credit;
  logic                               carrier_flag;
  logic           [CARRIER_AGE_W-1:0] due_age;
  logic                               stamp_now;
  logic                               due;
  logic           [  KEEPALIVE_W-1:0] idle_count;
  logic                               keepalive;
  logic                               force_carrier;

  assign stamp_now = slot_kind == SLOT_CTRL || (slot_kind != SLOT_NONE && slot_head);
  assign due = !stamp_now && (ack_value != sent_ack || credit_count != sent_credit || carrier_flag);
  assign force_carrier = due && due_age >= CARRIER_AGE_W'(CARRIER_FORCE);

  // EARLY CREDITS
  // A credit change leaves in a CARRIER in the first cycle with no other word, without waiting
  // for a header. A free seen now is counted at the next edge, when the CARRIER is built, so the
  // counter flop does not delay it. ACK-only changes keep the deadline, because a packet moves
  // the ACK in each of its cycles. The entry handshake keeps its own rules.
  logic credit_owed;
  logic early_carrier;

  assign credit_owed   = credit_free || (credit_count != sent_credit && !stamp_now);
  assign early_carrier = credit_owed && !hold;

  // SCHEDULE
  // The slot chosen in one cycle is built and registered into phy_tx in the next.
  logic     urgent;
  logic     ready_new;
  logic     accept;
  logic     take;
  logic     in_packet;
  logic     in_packet_next;
  logic     discard;
  ck_slot_e slot_next;
  ck_ctl_e  ctl_next;
  ck_seq_t  arg_next;

  assign urgent = marker_pending || nak_request || lp_send || force_carrier;
  assign ready_new = link_up && !enter_up && !discard && !urgent && !replay_active && !full
                  && !hold && !quiet;
  assign tx_ready = ready_new || (discard && in_packet);
  assign accept = ready_new && tx_valid;
  assign take = tx_valid && tx_ready;

  always_comb begin
    slot_next = SLOT_NONE;
    ctl_next  = CTL_CARRIER;
    arg_next  = '0;
    if (!link_up) begin
      if (link_train && !quiet) begin
        slot_next = SLOT_CTRL;
        ctl_next = CTL_TRAIN;
        arg_next = '0;
        arg_next[TRAIN_SEEN_BIT] = seen;
        arg_next[TRAIN_ECHO_BIT] = echo;
      end
    end else if (quiet) begin
      slot_next = SLOT_NONE;
    end else if (urgent) begin
      slot_next = SLOT_CTRL;
      if (marker_pending) begin
        ctl_next = CTL_REPLAY;
        arg_next = marker_seq;
      end else if (nak_request) begin
        ctl_next = CTL_NAK;
      end else if (lp_send) begin
        ctl_next = lp_ctl;
        arg_next = lp_arg;
      end
    end else if (replay_active && !enter_up) begin
      // A replay cut off by the retrain waits for the REPLAY marker of the resume.
      slot_next = SLOT_REPLAY;
    end else if (accept) begin
      slot_next = SLOT_NEW;
    end else if (early_carrier) begin
      slot_next = SLOT_CTRL;
    end
  end

  assign nak_sent = link_up && !quiet && !marker_pending && nak_request;
  assign lp_sent  = link_up && !quiet && !marker_pending && !nak_request && lp_send;

  always_comb begin
    in_packet_next = in_packet;
    if (take) in_packet_next = !tx_flit.tail;
  end

  // REPLAY BUFFER
  logic            [ REPLAY_DEPTH-1:0] entry_head;
  logic            [ REPLAY_DEPTH-1:0] entry_poison;
  logic                                ram_enable;
  logic            [REPLAY_ADDR_W-1:0] ram_addr;
  logic            [       FLIT_W-1:0] ram_wdata;
  logic            [       FLIT_W-1:0] ram_rdata;
  ck_link_region_t                     stored_region;

  // Headers are stored with only the VC in the link region, because ACK and credits are
  // stamped again each time the word is sent.
  always_comb begin
    stored_region    = '0;
    stored_region.vc = tx_flit.vc;
    ram_wdata        = tx_flit.data;
    if (tx_flit.head) ram_wdata[FLIT_W-1:LINK_REGION_LSB] = stored_region;
  end

  assign ram_enable = accept || slot_next == SLOT_REPLAY;
  assign ram_addr   = accept ? next_seq[REPLAY_ADDR_W-1:0] : replay_ptr[REPLAY_ADDR_W-1:0];

  ck_ram_1rw #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(FLIT_W)
  ) u_replay_ram (
      .clk   (free_clk),
      .clk_on(clk_on),
      .sleep (ram_sleep),
      .enable(ram_enable),
      .write (accept),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (accept) begin
      entry_head[next_seq[REPLAY_ADDR_W-1:0]]   <= tx_flit.head;
      entry_poison[next_seq[REPLAY_ADDR_W-1:0]] <= tx_flit.poison;
    end
  end

  // Every return from training, after a loss of sync or a wake, resumes with a REPLAY marker even
  // with nothing to resend. Only the first bring-up after reset leaves it out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) returning <= 1'b0;
    else if (enter_up) returning <= 1'b1;
  end

  // SEQUENCE STATE UPDATE
  logic [LOST_W-1:0] lost_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq        <= '0;
      acked           <= '0;
      replaying       <= 1'b0;
      replay_ptr      <= '0;
      marker_pending  <= 1'b0;
      marker_seq      <= '0;
      ack_timer       <= '0;
      in_packet       <= 1'b0;
      discard         <= 1'b0;
      lost_pending    <= '0;
      evt_replay      <= 1'b0;
      evt_lost_packet <= 1'b0;
    end else begin
      in_packet <= in_packet_next;
      if (take && tx_flit.tail) discard <= 1'b0;

      lost_pending <= lost_pending - LOST_W'(lost_pending != '0)
                    + LOST_W'(discard && take) + (partner_reset ? LOST_W'(unacked) : '0);
      evt_lost_packet <= partner_reset && in_packet_next;
      evt_replay <= start_replay;

      if (partner_reset) begin
        next_seq       <= '0;
        acked          <= '0;
        replaying      <= 1'b0;
        marker_pending <= 1'b0;
        ack_timer      <= '0;
        discard        <= in_packet_next;
      end else begin
        if (accept) next_seq <= next_seq + 1'b1;
        acked <= acked_next;

        // A NAK acted on in the cycle of entry starts a replay that is dropped at once, or it
        // would stay due through the whole low-power period.
        if (start_replay) begin
          replaying      <= !enter_low;
          replay_ptr     <= start_seq;
          marker_pending <= !enter_low;
          marker_seq     <= start_seq;
        end else if (enter_low) begin
          // A REPLAY not sent before entry answers a NAK of a control word and has nothing to
          // resend, so it is dropped.
          replaying      <= 1'b0;
          marker_pending <= 1'b0;
        end else begin
          if (slot_next == SLOT_CTRL && ctl_next == CTL_REPLAY) marker_pending <= 1'b0;
          if (slot_next == SLOT_REPLAY) replay_ptr <= replay_ptr + 1'b1;
          if (replaying && !replay_active && !marker_pending) replaying <= 1'b0;
        end

        if (!link_up || unacked == '0 || acked_next != acked || start_replay) ack_timer <= '0;
        else ack_timer <= ack_timer + 1'b1;
      end
    end
  end

  // SLOT REGISTERS
  logic    [FLIT_W-1:0] new_data;
  logic                 new_poison;
  ck_seq_t              new_seq;
  ck_seq_t              replay_seq;
  logic                 replay_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_kind <= SLOT_NONE;
    end else begin
      slot_kind <= slot_next;
    end
  end

  always_ff @(posedge clk) begin
    slot_ctl <= ctl_next;
    slot_arg <= arg_next;
    if (accept) begin
      new_data   <= ram_wdata;
      new_poison <= tx_flit.poison;
      new_seq    <= next_seq;
    end
    if (slot_next == SLOT_REPLAY) begin
      replay_seq    <= replay_ptr;
      replay_poison <= entry_poison[replay_ptr[REPLAY_ADDR_W-1:0]];
    end
    slot_head <= slot_next == SLOT_NEW ? tx_flit.head
               : slot_next == SLOT_REPLAY ? entry_head[replay_ptr[REPLAY_ADDR_W-1:0]] : 1'b0;
  end

  // WORD BUILD
  logic            [FLIT_W-1:0] word_data;
  ck_seq_t                      word_seq;
  ck_word_kind_e                word_kind;
  ck_ctl_word_t                 ctl_word;
  ck_link_region_t              stamp;
  ck_side_t                     data_term;

  always_comb begin
    stamp        = '0;
    stamp.ack    = ack_value;
    stamp.credit = credit_count;

    ctl_word     = '0;
    ctl_word.ctl = slot_ctl;
    ctl_word.arg = slot_ctl == CTL_NAK ? ack_value : slot_arg;
    if (slot_ctl == CTL_TRAIN) begin
      ctl_word.fresh     = fresh;
      ctl_word.occupancy = occupancy;
    end
    ctl_word.link = stamp;

    word_data = '0;
    word_seq = '0;
    word_kind = WK_CTRL;
    unique case (slot_kind)
      SLOT_NEW: begin
        word_data = new_data;
        word_seq  = new_seq;
        word_kind = new_poison ? WK_POISON : WK_SEQ;
      end
      SLOT_REPLAY: begin
        word_data = ram_rdata;
        word_seq  = replay_seq;
        word_kind = replay_poison ? WK_POISON : WK_SEQ;
      end
      SLOT_CTRL: word_data = ctl_word;
      default:   ;
    endcase
    if (slot_kind != SLOT_CTRL && slot_head) begin
      stamp.vc = word_data[LINK_REGION_LSB+:VC_W];
      word_data[FLIT_W-1:LINK_REGION_LSB] = stamp;
    end
  end

  ck_link_crc u_crc (
      .data(word_data),
      .term(data_term)
  );

  // PHY REGISTER
  logic         phy_valid;
  ck_phy_word_t phy_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_valid   <= 1'b0;
      evt_flit_tx <= 1'b0;
    end else begin
      phy_valid   <= slot_kind != SLOT_NONE;
      evt_flit_tx <= slot_kind == SLOT_NEW || slot_kind == SLOT_REPLAY;
    end
  end

  always_ff @(posedge clk) begin
    phy_word.data <= word_data;
    phy_word.side <= data_term ^ seq_term(word_seq) ^ KIND_TERMS[word_kind];
  end

  assign phy_tx.valid  = phy_valid;
  assign phy_tx.word   = phy_word;
  assign phy_tx.lp_req = lp_req;

  // POWER STATUS
  assign idle          = unacked == '0 && !replaying && !marker_pending && !in_packet && !discard;
  assign empty         = slot_kind == SLOT_NONE && !phy_valid;
  assign region_due    = ack_value != sent_ack || credit_count != sent_credit;

  if (CFG.replay_depth != REPLAY_DEPTH) begin : g_depth_check
    $error("ck_link_tx: replay depth is fixed at %0d", REPLAY_DEPTH);
  end

  // CARRIER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ack     <= '0;
      sent_credit  <= '0;
      carrier_flag <= 1'b0;
      due_age      <= '0;
      idle_count   <= '0;
    end else begin
      if (stamp_now) begin
        sent_ack    <= ack_value;
        sent_credit <= credit_count;
      end
      if (!link_up || slot_kind != SLOT_NONE || keepalive) idle_count <= '0;
      else idle_count <= idle_count + 1'b1;

      if (carrier_request || ack_request || keepalive) carrier_flag <= 1'b1;
      else if (stamp_now) carrier_flag <= 1'b0;
      if (!due) due_age <= '0;
      else if (due_age != '1) due_age <= due_age + 1'b1;
    end
  end

  // A CARRIER after KEEPALIVE idle cycles, so a lost carrier cannot strand ACKs or credits.
  assign keepalive = link_up && slot_kind == SLOT_NONE && idle_count == KEEPALIVE_W'(KEEPALIVE - 1);

  assign evt_lost_word = lost_pending != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= ck_seq_t'(REPLAY_DEPTH));
  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !full);
  a_no_write_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> !replay_active && !marker_pending);
  a_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    replaying |-> ck_seq_t'(next_seq - replay_ptr) <= ck_seq_t'(REPLAY_DEPTH));
  a_head_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) take && tx_flit.head |-> !in_packet);
  a_payload_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) take && !tx_flit.head |-> in_packet);
  a_flit_known :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !$isunknown(
      {tx_flit.head, tx_flit.tail, tx_flit.poison, tx_flit.vc}
  ));
  a_ready_only_when_up :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ready && !discard |-> link_up);
  a_phy_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(phy_valid));
  a_carrier_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_up && force_carrier && !quiet |=> stamp_now);
  a_sleep_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_sleep |-> unacked == '0 && !ram_enable);
  a_quiet_before_low :
  assert property (@(posedge clk) disable iff (!rst_n) lp_req |-> !phy_valid);
  a_entry_nothing_to_resend :
  assert property (@(posedge clk) disable iff (!rst_n) enter_low |-> unacked == '0);
  a_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_next == SLOT_REPLAY |-> !marker_pending);
`endif

endmodule
