// Link layer constants, sideword tables and internal types.
package ck_link_pkg;

  import ck_pkg::*;

  // PROTOCOL NUMBERS
  localparam int unsigned TRAIN_GOOD = 16;  // good TRAIN words in a row to finish training
  localparam int unsigned BAD_LIMIT = 8;  // bad words in a row that mean loss of sync
  localparam int unsigned ACK_TIMEOUT = 256;  // cycles without ACK progress before a replay
  localparam int unsigned NAK_TIMEOUT = 128;  // cycles in wait before the NAK is repeated
  localparam int unsigned KEEPALIVE = 256;  // idle cycles in UP before a CARRIER is sent
  localparam int unsigned SILENCE = 1024;  // cycles without a received word that drop the partner
  localparam int unsigned QUIET = 1280;  // cycles after reset with nothing sent or received
  // An ACK or credit change waits for a header until it is CARRIER_FORCE cycles old. The ACK
  // loop of the replay buffer allows 14 cycles from the change to the word that carries it.
  localparam int unsigned CARRIER_FORCE = 13;
  localparam int unsigned REPLAY_DEPTH = 64;
  localparam int unsigned TRAIN_SEEN_BIT = 0;  // TRAIN argument bits
  localparam int unsigned TRAIN_ECHO_BIT = 1;
  localparam int unsigned VC_MAX_OUTSTANDING = 10;  // packets of one VC a sender can have out
  localparam int unsigned LP_ANSWER_TIMEOUT = 512;  // answer trip plus the PHY entry limit, with margin
  localparam int unsigned LP_HOLD_TIMEOUT = 512;  // answer trip plus the PHY entry limit, with margin
  localparam int unsigned LP_ENTRY_LIMIT = 256;  // cycles the PHY may take to report low power
  localparam int unsigned WAKE_LIMIT = 4096;  // cycles from the wake to UP before a wake error
  localparam int unsigned PROBE_LOCK_LOW = 1024;  // lock low in training, after wake_det, to probe

  localparam int unsigned REPLAY_ADDR_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned REPLAY_CNT_W = REPLAY_ADDR_W + 1;
  localparam int unsigned TRAIN_CNT_W = $clog2(TRAIN_GOOD + 1);
  localparam int unsigned BAD_CNT_W = $clog2(BAD_LIMIT + 1);
  localparam int unsigned ACK_TIMER_W = $clog2(ACK_TIMEOUT + 1);
  localparam int unsigned NAK_TIMER_W = $clog2(NAK_TIMEOUT + 1);
  localparam int unsigned KEEPALIVE_W = $clog2(KEEPALIVE + 1);
  localparam int unsigned SILENCE_W = $clog2(SILENCE + 1);
  localparam int unsigned QUIET_W = $clog2(QUIET + 1);
  localparam int unsigned CARRIER_AGE_W = $clog2(CARRIER_FORCE + 1);
  localparam int unsigned LP_TIMER_W = $clog2(WAKE_LIMIT + 1);
  localparam int unsigned PROBE_W = $clog2(PROBE_LOCK_LOW + 1);

  typedef logic [LINK_SEQ_W-1:0] ck_seq_t;
  typedef logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] ck_credit_cnt_t;
  typedef logic [NUM_VCS-1:0][OCC_W-1:0] ck_occupancy_t;

  // SIDEWORD TABLES
  // The sideword is affine in data, sequence and kind, so it splits into a data term, a sequence
  // term and a kind term that already holds the constant part.
  typedef logic [SIDE_W-1:0] ck_side_t;

  function automatic logic [FLIT_W-1:0][SIDE_W-1:0] data_columns();
    logic [FLIT_W-1:0][SIDE_W-1:0] columns;
    ck_side_t base;
    base = ck_sideword('0, '0, WK_SEQ);
    for (int bit_index = 0; bit_index < FLIT_W; bit_index++) begin
      columns[bit_index] = ck_sideword(FLIT_W'(1) << bit_index, '0, WK_SEQ) ^ base;
    end
    return columns;
  endfunction

  function automatic logic [LINK_SEQ_W-1:0][SIDE_W-1:0] seq_columns();
    logic [LINK_SEQ_W-1:0][SIDE_W-1:0] columns;
    ck_side_t base;
    base = ck_sideword('0, '0, WK_SEQ);
    for (int bit_index = 0; bit_index < LINK_SEQ_W; bit_index++) begin
      columns[bit_index] = ck_sideword('0, LINK_SEQ_W'(1) << bit_index, WK_SEQ) ^ base;
    end
    return columns;
  endfunction

  function automatic logic [2:0][SIDE_W-1:0] kind_terms();
    logic [2:0][SIDE_W-1:0] terms;
    terms[0] = ck_sideword('0, '0, WK_SEQ);
    terms[1] = ck_sideword('0, '0, WK_POISON);
    terms[2] = ck_sideword('0, '0, WK_CTRL);
    return terms;
  endfunction

  localparam logic [FLIT_W-1:0][SIDE_W-1:0] DATA_COLUMNS = data_columns();
  localparam logic [LINK_SEQ_W-1:0][SIDE_W-1:0] SEQ_COLUMNS = seq_columns();
  localparam logic [2:0][SIDE_W-1:0] KIND_TERMS = kind_terms();

  // Left inverse of the sequence term by elimination over GF(2). Row b of the result masks the
  // sideword bits whose parity gives bit b of the sequence number.
  function automatic logic [LINK_SEQ_W-1:0][SIDE_W-1:0] seq_inverse();
    logic [SIDE_W-1:0][LINK_SEQ_W-1:0] rows;
    logic [SIDE_W-1:0][SIDE_W-1:0] combos;
    logic [SIDE_W-1:0] used;
    logic [LINK_SEQ_W-1:0][SIDE_W-1:0] inverse;
    int pivot;
    for (int row = 0; row < SIDE_W; row++) begin
      for (int col = 0; col < LINK_SEQ_W; col++) rows[row][col] = SEQ_COLUMNS[col][row];
      combos[row] = SIDE_W'(1) << row;
    end
    used = '0;
    inverse = '0;
    for (int col = 0; col < LINK_SEQ_W; col++) begin
      pivot = -1;
      for (int row = 0; row < SIDE_W; row++) begin
        if (pivot < 0 && !used[row] && rows[row][col]) pivot = row;
      end
      if (pivot >= 0) begin
        used[pivot] = 1'b1;
        for (int row = 0; row < SIDE_W; row++) begin
          if (row != pivot && rows[row][col]) begin
            rows[row]   = rows[row] ^ rows[pivot];
            combos[row] = combos[row] ^ combos[pivot];
          end
        end
      end
    end
    for (int row = 0; row < SIDE_W; row++) begin
      for (int col = 0; col < LINK_SEQ_W; col++) begin
        if (used[row] && rows[row] == LINK_SEQ_W'(1) << col) inverse[col] = combos[row];
      end
    end
    return inverse;
  endfunction

  localparam logic [LINK_SEQ_W-1:0][SIDE_W-1:0] SEQ_INVERSE = seq_inverse();

  function automatic ck_side_t seq_term(input ck_seq_t seq);
    ck_side_t term;
    term = '0;
    for (int bit_index = 0; bit_index < LINK_SEQ_W; bit_index++) begin
      if (seq[bit_index]) term = term ^ SEQ_COLUMNS[bit_index];
    end
    return term;
  endfunction

  function automatic ck_seq_t seq_decode(input ck_side_t term);
    ck_seq_t seq;
    for (int bit_index = 0; bit_index < LINK_SEQ_W; bit_index++) begin
      seq[bit_index] = ^(term & SEQ_INVERSE[bit_index]);
    end
    return seq;
  endfunction

  // INTERNAL TYPES
  // Low-power handshake of one link end.
  typedef enum logic [2:0] {
    LP_OFF     = 3'd0,  // normal operation
    LP_ASK     = 3'd1,  // LP_REQ sent, waiting for the answer
    LP_HOLD    = 3'd2,  // LP_ACK sent, waiting for the partner's PHY to go low
    LP_COMMIT  = 3'd3,  // agreed, letting the last word leave
    LP_ENTER   = 3'd4,  // lp_req high, waiting for lp_ack
    LP_SLEEP   = 3'd5,  // PHY in low power
    LP_WAKE    = 3'd6,  // lp_req low, waiting for lp_ack to fall
    LP_RETRAIN = 3'd7   // training after the wake
  } ck_lp_state_e;

  // Wake probe of a link that trains without lock.
  typedef enum logic [1:0] {
    PROBE_COUNT = 2'd0,  // counting cycles of lock low
    PROBE_QUIET = 2'd1,  // no word chosen, waiting for the last one to leave
    PROBE_ASK   = 2'd2,  // lp_req high until lp_ack or the entry limit
    PROBE_WAKE  = 2'd3   // lp_req low, waiting for lp_ack to fall
  } ck_probe_state_e;

  // A received word after the sideword check, one cycle after the data term was registered.
  typedef struct packed {
    logic              valid;
    logic              ctl_ok;  // link-control word
    logic              seq_ok;  // sequenced word
    logic              poison;  // sequenced word of kind 1
    ck_seq_t           seq;     // decoded sequence number
    logic [FLIT_W-1:0] data;
  } ck_rx_word_t;

  // Fields of the word decided this cycle that bring-up needs.
  typedef struct packed {
    logic          valid;
    logic          good;       // a sideword matched
    logic          train;      // good TRAIN word
    logic          fresh;
    logic          seen;
    logic          echo;       // sender has acted on the receiver's reset
    ck_occupancy_t occupancy;
  } ck_rx_sync_t;

  // Link region and control contents handed from the receiver to the rest of the link.
  typedef struct packed {
    logic           region_valid;  // good word with a link region
    ck_seq_t        ack;
    logic           nak_valid;     // good NAK word
    ck_seq_t        nak_seq;
    logic           ctl_valid;     // good link-control word
    ck_ctl_e        ctl;
    logic           seq_valid;     // good sequenced word while up
  } ck_rx_info_t;

endpackage
