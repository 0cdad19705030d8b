// Link bring-up, loss of sync and partner reset detection.
module ck_link_train
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  logic           lock,
    input  ck_rx_sync_t    word,             // word decided by the receiver this cycle
    // LOW POWER
    input  logic           lp_hold,          // lock loss belongs to the entry handshake
    input  logic           lp_enter,         // UP to LOW
    input  logic           lp_exit,          // LOW to TRAIN, state kept
    input  logic           lp_keep,          // stay in LOW while lp_req waits for lp_ack
    // STATE
    output ck_link_state_e state,
    output logic           fresh,            // no bring-up completed since reset
    output logic           seen,             // run of good TRAIN words received
    output logic           partner_fresh,    // partner reset acted on, partner not yet up
    output logic           partner_lost,     // the same, acted on while this end survived
    // PULSES
    output logic           partner_reset,    // same cycle as the TRAIN word
    output logic           retrain,          // same cycle as the word or lock loss
    output logic           restart_q,        // one cycle later
    output logic           enter_up_q,       // first cycle in UP
    output logic           carrier_request,
    // CREDIT BASELINE, for the word decided this cycle
    output logic           region_base,      // take the counters as the new baseline
    output logic           region_block,     // ignore the counters
    output logic           load_q,
    output ck_occupancy_t  load_count_q
);

  logic word_bad;
  logic word_train;
  logic word_other;
  logic word_fresh;
  logic word_seen;
  logic word_echo;
  logic load_word;
  logic loaded;
  logic partner_ready;
  logic sync_lost;
  logic finish;
  logic restart_hold;
  logic [TRAIN_CNT_W-1:0] good_count;
  logic [BAD_CNT_W-1:0] bad_count;
  logic [QUIET_W-1:0] quiet_count;
  logic [SILENCE_W-1:0] silence_count;
  logic active;
  logic silent;
  logic survived;

  // QUIET AND SILENCE
  // After reset the link sends nothing and ignores its input for QUIET cycles. A partner that
  // hears nothing for SILENCE cycles forgets that it acted on this end's reset, so every life of
  // an end is told apart by the gap before it, and words of an earlier life are never read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count   <= QUIET_W'(QUIET);
      silence_count <= '0;
    end else begin
      if (quiet_count != '0) quiet_count <= quiet_count - 1'b1;
      if (!active || word.valid || silent || state == LINK_LOW) silence_count <= '0;
      else silence_count <= silence_count + 1'b1;
    end
  end

  assign active = enable && quiet_count == '0;
  assign silent = active && !word.valid && silence_count == SILENCE_W'(SILENCE - 1);

  assign word_bad = word.valid && !word.good;
  assign word_train = word.train;
  assign word_other = word.good && !word.train;
  assign word_fresh = word_train && word.fresh;
  assign word_seen = word_train && word.seen;
  assign word_echo = word_train && word.echo;

  // A fresh TRAIN word restarts the partner only once. The flag is cleared by the first good word
  // that shows the partner no longer fresh, so fresh words still in flight after its bring-up
  // do not count twice.
  assign partner_reset = state != LINK_DOWN && word_fresh && !partner_fresh;

  // A fresh end loads only from a word whose sender has acted on its reset, because an earlier
  // word may have been sampled before that sender took packets from this end's previous life.
  assign load_word = state != LINK_DOWN && fresh && !loaded && word_echo;

  assign sync_lost = (!lock && !lp_hold) || (word_bad && bad_count == BAD_CNT_W'(BAD_LIMIT - 1));
  assign retrain   = active && state == LINK_UP && !lp_enter
                  && (sync_lost || silent || (word_train && !word_seen) || partner_reset);
  assign finish    = state == LINK_TRAIN && seen && (!fresh || loaded)
                  && (partner_ready || word_seen || word_other);

  // LINK STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= LINK_DOWN;
      fresh         <= 1'b1;
      seen          <= 1'b0;
      good_count    <= '0;
      bad_count     <= '0;
      partner_ready <= 1'b0;
      enter_up_q    <= 1'b0;
    end else begin
      enter_up_q <= 1'b0;
      if (!active && !lp_keep) begin
        state         <= LINK_DOWN;
        seen          <= 1'b0;
        good_count    <= '0;
        bad_count     <= '0;
        partner_ready <= 1'b0;
      end else begin
        if (word_bad)
          bad_count <= bad_count == BAD_CNT_W'(BAD_LIMIT) ? bad_count : bad_count + 1'b1;
        else if (word.good) bad_count <= '0;

        unique case (state)
          LINK_DOWN: begin
            state <= LINK_TRAIN;
          end
          LINK_TRAIN: begin
            // A restarted partner is counted afresh, so training ends on its words only.
            if (partner_reset) begin
              good_count    <= TRAIN_CNT_W'(1);
              seen          <= 1'b0;
              partner_ready <= 1'b0;
            end else begin
              if (!lock || word_bad) good_count <= '0;
              else if (word_train && good_count != TRAIN_CNT_W'(TRAIN_GOOD)) begin
                good_count <= good_count + 1'b1;
              end
              if (word_train && good_count == TRAIN_CNT_W'(TRAIN_GOOD - 1) && lock) seen <= 1'b1;
              if (word_seen || word_other) partner_ready <= 1'b1;
            end
            if (finish && !partner_reset) begin
              state      <= LINK_UP;
              fresh      <= 1'b0;
              enter_up_q <= 1'b1;
            end
          end
          LINK_UP: begin
            if (lp_enter) begin
              state <= LINK_LOW;
              seen  <= 1'b0;
            end else if (retrain) begin
              state         <= LINK_TRAIN;
              seen          <= 1'b0;
              good_count    <= partner_reset ? TRAIN_CNT_W'(1) : '0;
              bad_count     <= '0;
              partner_ready <= 1'b0;
            end
          end
          LINK_LOW: begin
            if (lp_exit) begin
              state         <= LINK_TRAIN;
              seen          <= 1'b0;
              good_count    <= '0;
              bad_count     <= '0;
              partner_ready <= 1'b0;
            end
          end
          default: state <= LINK_DOWN;
        endcase
      end
    end
  end

  // PARTNER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_fresh   <= 1'b0;
      survived        <= 1'b0;
      loaded          <= 1'b0;
      restart_q       <= 1'b0;
      restart_hold    <= 1'b0;
      load_q          <= 1'b0;
      carrier_request <= 1'b0;
    end else begin
      if (partner_reset) partner_fresh <= 1'b1;
      else if ((word_train && !word_fresh) || word_other || silent) partner_fresh <= 1'b0;

      // Both ends act on each other's fresh words in a first bring-up, which sets the echo that
      // each needs to load. Only an end that has been up since its own reset reports the loss.
      if (partner_reset) survived <= !fresh;

      restart_q    <= partner_reset;

      // The load follows the restart by one cycle when one word brings both, so the router
      // applies the restart first.
      restart_hold <= load_word;
      load_q       <= restart_hold;
      if (load_word) loaded <= 1'b1;

      carrier_request <= enter_up_q || (state == LINK_UP && word_seen);
    end
  end

  always_ff @(posedge clk) begin
    if (load_word) load_count_q <= word.occupancy;
  end

  assign partner_lost = partner_fresh && survived;

  assign region_base  = load_word || partner_reset;
  assign region_block = fresh && !loaded && !load_word;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic load_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_seen <= 1'b0;
    else if (load_q) load_seen <= 1'b1;
  end

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(state));
  a_fresh_only_before_up :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_UP |-> !fresh);
  a_loaded_before_up :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_UP |-> loaded);
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> !load_seen);
  a_restart_not_up :
  assert property (@(posedge clk) disable iff (!rst_n) partner_reset |=> state != LINK_UP);
  a_seen_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen |-> state == LINK_TRAIN || state == LINK_UP);
`endif

endmodule
