// Link transmitter and receiver joined by a channel that drops and corrupts words.
module ck_link_formal
  import ck_pkg::*;
  import ck_link_pkg::*;
#(
    localparam int unsigned COUNT_W = 8,  // words numbered in one run
    localparam int unsigned DATA_W  = 64   // free data bits, the rest is zero
) (
    input logic                          clk,
    // SOURCE
    input logic                          src_valid,
    input logic        [     DATA_W-1:0] src_data,
    input logic                          src_poison,
    input logic        [      LEN_W-1:0] src_len,
    input ck_vc_t                        src_vc,
    // CHANNEL
    input logic                          drop,
    input logic                          corrupt,
    input logic        [            8:0] corrupt_bit,
    // RETURN PATH
    input logic                          nak_go,
    input logic                          ack_stamp,
    input logic                          return_go,
    // CREDITS FREED AT THE SENDING END
    input logic                          free_valid,
    input ck_vc_t                        free_vc,
    // WATCHED WORD
    input logic        [COUNT_W-1:0]     watch_index
);

  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned REGION_DELAY = 5;  // free to the returned total, through one word
  localparam int unsigned RECOVER_LIMIT = 7;  // NAK taken to the replayed word accepted

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // SOURCE PACKETS
  logic                 src_in_packet;
  logic [    LEN_W-1:0] src_remaining;
  ck_vc_t               src_packet_vc;
  logic                 tx_valid;
  ck_flit_t             tx_flit;
  logic                 tx_ready;
  ck_hdr_flit_t         src_header;

  always_comb begin
    src_header           = ck_hdr_flit_t'(FLIT_W'(src_data));
    src_header.hdr.route.len = src_len;

    tx_valid             = src_valid;
    tx_flit.head         = !src_in_packet;
    tx_flit.tail         = src_in_packet ? src_remaining == LEN_W'(1) : src_len == '0;
    tx_flit.poison       = src_poison;
    tx_flit.vc           = src_in_packet ? src_packet_vc : src_vc;
    tx_flit.data         = src_in_packet ? FLIT_W'(src_data) : FLIT_W'(src_header);
  end

  always_comb begin
    assume (src_len <= LEN_W'(MAX_PAYLOAD));
    assume (src_vc < ck_vc_t'(NUM_VCS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_in_packet <= 1'b0;
      src_remaining <= '0;
      src_packet_vc <= '0;
    end else if (tx_valid && tx_ready) begin
      if (!src_in_packet) begin
        src_in_packet <= src_len != '0;
        src_remaining <= src_len;
        src_packet_vc <= src_vc;
      end else begin
        src_remaining <= src_remaining - 1'b1;
        src_in_packet <= src_remaining != LEN_W'(1);
      end
    end
  end

  // SENDING END
  ck_credit_cnt_t local_count;
  ck_credit_cnt_t unused_tx_credit;
  ck_phy_tx_t     phy_tx;
  logic           ack_in_valid;
  ck_seq_t        ack_in;
  logic           nak_in_valid;
  ck_seq_t        nak_in;
  logic           unused_tx;

  ck_link_credit u_credit_send (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_valid  (free_valid),
      .free_vc     (free_vc),
      .local_count (local_count),
      .region_valid(1'b0),
      .region_count('0),
      .region_base (1'b0),
      .region_block(1'b0),
      .tx_credit   (unused_tx_credit)
  );

  logic lp_sent;
  logic tx_idle;
  logic tx_empty;
  logic region_due;
  logic nak_sent_local;
  logic evt_replay;
  logic evt_flit_tx;
  logic evt_lost_word;
  logic evt_lost_packet;

  ck_link_tx u_tx (
      .clk            (clk),
      .free_clk       (clk),
      .clk_on         (1'b1),
      .rst_n          (rst_n),
      .state          (LINK_UP),
      .fresh          (1'b0),
      .seen           (1'b1),
      .echo           (1'b1),
      .partner_reset  (1'b0),
      .enter_up       (1'b0),
      .carrier_request(1'b0),
      .lp_send        (1'b0),
      .lp_ctl         (CTL_CARRIER),
      .lp_arg         ('0),
      .lp_sent        (lp_sent),
      .hold           (1'b0),
      .quiet          (1'b0),
      .enter_low      (1'b0),
      .lp_req         (1'b0),
      .ram_sleep      (1'b0),
      .idle           (tx_idle),
      .empty          (tx_empty),
      .region_due     (region_due),
      .ack_in_valid   (ack_in_valid),
      .ack_in         (ack_in),
      .nak_in_valid   (nak_in_valid),
      .nak_in         (nak_in),
      .ack_value      ('0),
      .nak_request    (1'b0),
      .nak_sent       (nak_sent_local),
      .ack_request    (1'b0),
      .credit_free    (free_valid),
      .credit_count   (local_count),
      .occupancy      ('0),
      .tx_valid       (tx_valid),
      .tx_flit        (tx_flit),
      .tx_ready       (tx_ready),
      .phy_tx         (phy_tx),
      .evt_replay     (evt_replay),
      .evt_flit_tx    (evt_flit_tx),
      .evt_lost_word  (evt_lost_word),
      .evt_lost_packet(evt_lost_packet)
  );

  // CHANNEL
  // A corrupted word has one sideword bit flipped. The proof runs with the data term of the CRC
  // held at zero, because a solver cannot close the parity of two CRC trees over 256 free bits.
  // CRC-32 detects every error of up to three bits in a word of this length, and the
  // crc_distance test checks exhaustively that none of them makes another kind or sequence
  // number match, so an error anywhere in the word is seen as the same bad word as here.
  logic         rx_phy_valid;
  ck_phy_word_t rx_phy_word;

  always_comb begin
    assume (corrupt_bit >= 9'(FLIT_W) && corrupt_bit < 9'(PHY_W));
    rx_phy_valid = phy_tx.valid && !drop;
    rx_phy_word  = phy_tx.word;
    if (corrupt) rx_phy_word = rx_phy_word ^ (PHY_W'(1) << corrupt_bit);
  end

  // RECEIVING END
  ck_rx_sync_t    sync;
  ck_rx_info_t    info;
  logic           region_valid;
  ck_credit_cnt_t region_credit;
  ck_seq_t        expected;
  logic           nak_request;
  logic           nak_sent;
  logic           ack_request;
  logic           rx_idle;
  logic           rx_valid;
  ck_flit_t       rx_flit;
  logic           evt_crc_error;
  logic           evt_seq_error;
  logic           evt_rx_lost;
  ck_credit_cnt_t receive_local;
  ck_credit_cnt_t tx_credit;

  assign nak_sent = nak_request && nak_go;

  ck_link_rx u_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (1'b1),
      .link_up        (1'b1),
      .partner_reset  (1'b0),
      .retrain        (1'b0),
      .phy_valid      (rx_phy_valid),
      .phy_word       (rx_phy_word),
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
      .evt_crc_error  (evt_crc_error),
      .evt_seq_error  (evt_seq_error),
      .evt_lost_packet(evt_rx_lost)
  );

  ck_link_credit u_credit_receive (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_valid  (1'b0),
      .free_vc     ('0),
      .local_count (receive_local),
      .region_valid(region_valid),
      .region_count(region_credit),
      .region_base (1'b0),
      .region_block(1'b0),
      .tx_credit   (tx_credit)
  );

  // RETURN PATH
  // One word in flight back to the sender. A newer ACK or NAK overwrites it, which is a loss of
  // the older one, so the sender sees a subsequence of what the receiver sent, in order.
  logic    return_valid;
  logic    return_nak;
  ck_seq_t return_seq;

  assign ack_in_valid = return_valid && return_go;
  assign ack_in       = return_seq;
  assign nak_in_valid = ack_in_valid && return_nak;
  assign nak_in       = return_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
      return_nak   <= 1'b0;
      return_seq   <= '0;
    end else if (nak_sent || ack_stamp) begin
      return_valid <= 1'b1;
      return_nak   <= nak_sent;
      return_seq   <= expected;
    end else if (return_go) begin
      return_valid <= 1'b0;
    end
  end

  // SEQUENCED WORDS
  // Every word taken is numbered. The watched word, any one of them, is kept and must come out
  // once, at its own place in the delivered order.
  logic [COUNT_W-1:0] sent_count;
  logic [COUNT_W-1:0] delivered_count;
  logic               watch_taken;
  ck_flit_t           watch_flit;
  logic [COUNT_W-1:0] watch_hold;
  logic               watch_out;

  always_ff @(posedge clk) watch_hold <= watch_index;

  always_comb begin
    if (rst_n) assume (watch_index == watch_hold);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count      <= '0;
      delivered_count <= '0;
      watch_taken     <= 1'b0;
      watch_out       <= 1'b0;
    end else begin
      if (tx_valid && tx_ready) sent_count <= sent_count + 1'b1;
      if (rx_valid) delivered_count <= delivered_count + 1'b1;
      if (tx_valid && tx_ready && sent_count == watch_index) watch_taken <= 1'b1;
      if (rx_valid && delivered_count == watch_index) watch_out <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_valid && tx_ready && sent_count == watch_index) watch_flit <= tx_flit;
  end

  always_comb begin
    if (rst_n) begin
      assume (sent_count != '1);
      if (rx_valid) assert (delivered_count < sent_count);
      if (rx_valid && delivered_count == watch_index) begin
        assert (watch_taken);
        assert (rx_flit.head == watch_flit.head);
        assert (rx_flit.tail == watch_flit.tail);
        assert (rx_flit.poison == watch_flit.poison);
        assert (rx_flit.vc == watch_flit.vc);
        assert (rx_flit.data[LINK_REGION_LSB-1:0] == watch_flit.data[LINK_REGION_LSB-1:0]);
        if (!watch_flit.head) assert (rx_flit.data == watch_flit.data);
      end
      assert (!(rx_valid && watch_out && delivered_count == watch_index));
    end
  end

  // RECOVERY
  // A NAK taken by the transmitter for a word it still holds is answered by a replay that the
  // receiver accepts within RECOVER_LIMIT cycles, as long as the channel stays clean and
  // nothing more comes back meanwhile.
  logic                   recover_active;
  ck_seq_t                recover_seq;
  logic [3:0]             recover_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_active <= 1'b0;
      recover_seq    <= '0;
      recover_age    <= '0;
    end else if (nak_in_valid && u_tx.start_replay && u_tx.next_seq != nak_in) begin
      recover_active <= 1'b1;
      recover_seq    <= nak_in;
      recover_age    <= '0;
    end else if (recover_active) begin
      if (ack_in_valid || (phy_tx.valid && (drop || corrupt)) || expected != recover_seq) begin
        recover_active <= 1'b0;
      end
      recover_age <= recover_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && recover_active) assert (recover_age < 4'(RECOVER_LIMIT));
  end

  // CREDITS
  // Totals of packets freed at the sending end and of credits handed out at the receiving end.
  // The partner never has more than VC_MAX_OUTSTANDING packets of a VC out, so no more are freed.
  logic [NUM_VCS-1:0][TOTAL_W-1:0] freed_total;
  logic [NUM_VCS-1:0][TOTAL_W-1:0] returned_total;
  logic [REGION_DELAY-1:0][NUM_VCS-1:0][TOTAL_W-1:0] freed_history;
  logic [1:0] region_seen;

  always_comb begin
    if (free_valid) begin
      assume (free_vc < ck_vc_t'(NUM_VCS));
      assume (TOTAL_W'(freed_total[free_vc] - returned_total[free_vc])
              < TOTAL_W'(VC_MAX_OUTSTANDING));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_total    <= '0;
      returned_total <= '0;
      freed_history  <= '0;
      region_seen    <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        freed_total[vc] <= freed_total[vc] + TOTAL_W'(free_valid && free_vc == ck_vc_t'(vc));
        returned_total[vc] <= returned_total[vc] + TOTAL_W'(tx_credit[vc]);
      end
      freed_history <= {freed_history[REGION_DELAY-2:0], freed_total};
      region_seen   <= {region_seen[0], region_valid};
    end
  end

  // No credit is handed out twice or before its packet was freed, and every good link region
  // brings the total up to what had been freed when the word was built.
  always_comb begin
    if (rst_n) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        assert (TOTAL_W'(freed_total[vc] - returned_total[vc])
                <= TOTAL_W'(VC_MAX_OUTSTANDING));
        if (region_seen[1]) assert (returned_total[vc] == freed_history[REGION_DELAY-1][vc]);
      end
    end
  end

  // REACHABILITY
  logic corrupted_seen;
  logic replay_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrupted_seen <= 1'b0;
      replay_seen    <= 1'b0;
    end else begin
      if (corrupt && phy_tx.valid && !drop) corrupted_seen <= 1'b1;
      if (evt_replay) replay_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (replay_seen && corrupted_seen && rx_valid && delivered_count == 8'd3);
      cover (region_seen[1] && returned_total[3] == 8'd2);
    end
  end

endmodule
