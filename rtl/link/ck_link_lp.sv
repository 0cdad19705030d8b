// Low-power handshake of one link end: entry words, PHY sideband, wake and wake probe.
module ck_link_lp
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  ck_link_state_e   link_state,
    input  logic             link_idle,   // nothing owed, nothing open, nothing offered
    input  logic             region_due,  // ACK or credit change not yet sent
    // POWER MANAGER
    input  ck_link_pwr_ctl_t pwr_ctl,
    output ck_link_pwr_t     pwr,
    output logic             ram_sleep,
    // PHY SIDEBAND
    input  logic             lock,
    input  logic             lp_ack,
    input  logic             wake_det,
    output logic             lp_req,
    // RECEIVER, aligned with the link region of the word
    input  logic             ctl_valid,   // good link-control word
    input  ck_ctl_e          ctl,
    input  ck_seq_t          arg,
    input  logic             seq_valid,   // good sequenced word while up
    // TRANSMITTER
    output logic             send_valid,  // LP word to send
    output ck_ctl_e          send_ctl,
    output ck_seq_t          send_arg,
    input  logic             send_taken,
    output logic             tx_hold,     // take no flit from the router
    output logic             tx_quiet,    // choose no word
    input  logic             tx_empty,    // no word chosen or leaving
    // BRING-UP
    output logic             train_hold,  // lock loss belongs to the handshake
    output logic             enter_low,   // UP to LOW at the next edge
    output logic             keep_low,    // lp_req held, the link may not go down
    output logic             exit_low,    // LOW to TRAIN at the next edge
    output logic             asleep       // in low power with no cause to wake
);

  // Kept in its binary code, so the power flow can match the state register to simulation.
  (* fsm_encoding = "none" *) ck_lp_state_e state;
  logic         [LP_TIMER_W-1:0] timer;
  logic                          link_up;
  logic                          wake_seen;
  logic                          refuse_block;
  logic                          wake_error_sent;
  logic                          refused;
  logic                          wake_error;
  logic                          word_sent;  // own LP_REQ or LP_ACK of this handshake has left
  logic                          answered;  // LP_ACK given in this handshake

  assign link_up = link_state == LINK_UP;

  // WORDS RECEIVED
  // The word is acted on one cycle after its link region, so an LP_REQ's ACK has already freed
  // the replay entries when the responder checks that it is idle.
  // Every LP_REQ carries a new request number, and LP_ACK and LP_NAK echo the number they
  // answer, so an answer to an abandoned request is never taken for the current one.
  logic    got_request;
  logic    got_ack;
  logic    got_nak;
  logic    got_cancel;
  logic    got_link_nak;
  logic    got_replay;
  logic    got_end;
  ck_seq_t got_arg;
  ck_seq_t request_number;
  ck_seq_t answer_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_request  <= 1'b0;
      got_ack      <= 1'b0;
      got_nak      <= 1'b0;
      got_cancel   <= 1'b0;
      got_link_nak <= 1'b0;
      got_replay   <= 1'b0;
      got_end      <= 1'b0;
    end else begin
      got_request  <= ctl_valid && ctl == CTL_LP_REQ;
      got_ack      <= ctl_valid && ctl == CTL_LP_ACK;
      got_nak      <= ctl_valid && ctl == CTL_LP_NAK;
      got_cancel   <= ctl_valid && ctl == CTL_LP_CANCEL;
      got_link_nak <= ctl_valid && ctl == CTL_NAK;
      got_replay   <= ctl_valid && ctl == CTL_REPLAY;
      got_end      <= seq_valid || (ctl_valid && ctl == CTL_TRAIN);
    end
  end

  always_ff @(posedge clk) begin
    got_arg <= arg;
  end

  // A side that has sent LP_ACK may be followed into low power at any time, so only a word the
  // partner sends outside a handshake (got_end), or the partner withdrawing the request that was
  // answered, ends its wait. A NAK or REPLAY may only answer a bit error.
  logic withdrawn;
  logic requester_out;

  assign withdrawn     = got_cancel && got_arg == answer_number;
  assign requester_out = got_end || got_replay || got_link_nak;

  // The number advances when an LP_REQ leaves, so a request given up before it left uses none.
  // LP_CANCEL names the request it withdraws.
  always_comb begin
    unique case (send_ctl)
      CTL_LP_REQ:    send_arg = request_number + 1'b1;
      CTL_LP_CANCEL: send_arg = request_number;
      default:       send_arg = answer_number;
    endcase
  end

  // HANDSHAKE
  logic start_request;
  logic answer;
  logic wake_now;
  logic waking_timeout;

  assign start_request = link_up && !got_request && pwr_ctl.request && !pwr_ctl.wake
                      && link_idle && !refuse_block && !send_valid;
  assign answer = link_up && got_request;
  assign wake_now = pwr_ctl.wake || wake_seen || wake_det || region_due || !enable;
  assign waking_timeout = timer == LP_TIMER_W'(WAKE_LIMIT - 1);

  // The timer counts only in the states that read it, so it is still in low power and in normal
  // operation.
  logic timer_running;

  assign timer_running = state inside {LP_ASK, LP_HOLD, LP_ENTER, LP_WAKE, LP_RETRAIN};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= LP_OFF;
      timer           <= '0;
      send_valid      <= 1'b0;
      send_ctl        <= CTL_LP_REQ;
      request_number  <= '0;
      answer_number   <= '0;
      wake_seen       <= 1'b0;
      refuse_block    <= 1'b0;
      wake_error_sent <= 1'b0;
      refused         <= 1'b0;
      wake_error      <= 1'b0;
      word_sent       <= 1'b0;
      answered        <= 1'b0;
    end else begin
      refused    <= 1'b0;
      wake_error <= 1'b0;
      if (send_taken) begin
        send_valid <= 1'b0;
        word_sent  <= 1'b1;
      end
      if (!pwr_ctl.request) refuse_block <= 1'b0;
      if (timer_running && timer != '1) timer <= timer + 1'b1;

      if (got_request) answer_number <= got_arg;
      if (send_taken && send_ctl == CTL_LP_REQ) request_number <= send_arg;

      // A cleared enable is kept too, so one that is set again before lp_ack still wakes.
      if (state inside {LP_ASK, LP_HOLD, LP_COMMIT, LP_ENTER, LP_SLEEP}
          && (wake_det || !enable)) begin
        wake_seen <= 1'b1;
      end

      if (link_state == LINK_DOWN) begin
        state      <= LP_OFF;
        send_valid <= 1'b0;
        wake_seen  <= 1'b0;
      end else begin
        unique case (state)
          LP_OFF: begin
            wake_seen <= 1'b0;
            if (answer) begin
              send_valid <= 1'b1;
              if (link_idle && !pwr_ctl.wake) begin
                send_ctl  <= CTL_LP_ACK;
                state     <= LP_HOLD;
                timer     <= '0;
                word_sent <= 1'b0;
                answered  <= 1'b1;
              end else begin
                send_ctl <= CTL_LP_NAK;
              end
            end else if (start_request) begin
              send_valid <= 1'b1;
              send_ctl   <= CTL_LP_REQ;
              word_sent  <= 1'b0;
              answered   <= 1'b0;
              state      <= LP_ASK;
            end
          end

          // The answer wait starts when LP_REQ leaves, because a REPLAY or NAK may go first. Lock
          // lost before LP_REQ has left cannot be the partner's entry, so it ends the handshake
          // and retrains.
          LP_ASK: begin
            if (send_taken) timer <= '0;
            if (!link_up || (!lock && !word_sent)) begin
              state      <= LP_OFF;
              send_valid <= 1'b0;
            end else if (word_sent && ((got_ack && got_arg == request_number) || !lock)) begin
              state <= LP_COMMIT;
            end else if (got_request) begin
              // Both asked: answer the partner, and become its responder if the own LP_REQ has
              // not left yet. An LP_ACK before the own LP_REQ left answers an earlier request.
              // With demand, refuse instead, and give up the own LP_REQ if it has not left.
              send_valid <= 1'b1;
              if (pwr_ctl.wake && !answered) begin
                send_ctl <= CTL_LP_NAK;
                if (!word_sent && !send_taken) state <= LP_OFF;
              end else begin
                send_ctl <= CTL_LP_ACK;
                answered <= 1'b1;
                if (!word_sent && !send_taken) begin
                  state <= LP_HOLD;
                  timer <= '0;
                end
              end
            end else if (pwr_ctl.wake && !answered && (!send_valid || send_ctl == CTL_LP_REQ)) begin
              // Demand withdraws the request. The partner enters only on lock falling and this
              // PHY stays on, so LP_CANCEL ends its wait, and its late LP_ACK is ignored here.
              state      <= LP_OFF;
              send_valid <= word_sent || send_taken;
              send_ctl   <= CTL_LP_CANCEL;
            end else if (answered && withdrawn) begin
              answered <= 1'b0;
            end else if (answered && got_nak && got_arg == request_number) begin
              // The own request is refused, but the partner may still enter on this side's
              // LP_ACK, so only the responder's wait goes on.
              state <= LP_HOLD;
            end else if ((answered ? got_end : requester_out)
                         || (got_nak && got_arg == request_number)
                         || (word_sent && timer == LP_TIMER_W'(LP_ANSWER_TIMEOUT - 1))) begin
              state        <= LP_OFF;
              send_valid   <= 1'b0;
              refused      <= 1'b1;
              refuse_block <= 1'b1;
            end
          end

          LP_HOLD: begin
            if (!link_up || (!lock && !word_sent)) begin
              state      <= LP_OFF;
              send_valid <= 1'b0;
            end else if (!lock) begin
              state <= LP_COMMIT;
            end else if (got_request) begin
              send_valid <= 1'b1;
              send_ctl   <= CTL_LP_ACK;
              timer      <= '0;
            end else if (got_end || withdrawn || timer == LP_TIMER_W'(LP_HOLD_TIMEOUT - 1)) begin
              state      <= LP_OFF;
              send_valid <= 1'b0;
            end
          end

          LP_COMMIT: begin
            send_valid <= 1'b0;
            if (!link_up) begin
              state <= LP_OFF;
            end else if (enter_low) begin
              state <= LP_ENTER;
              timer <= '0;
            end
          end

          LP_ENTER: begin
            if (lp_ack) begin
              state <= LP_SLEEP;
            end else if (timer == LP_TIMER_W'(LP_ENTRY_LIMIT - 1)) begin
              state           <= LP_WAKE;
              timer           <= '0;
              wake_error      <= 1'b1;
              wake_error_sent <= 1'b0;
            end
          end

          LP_SLEEP: begin
            if (wake_now || !lp_ack) begin
              state           <= LP_WAKE;
              timer           <= '0;
              wake_error_sent <= 1'b0;
            end
          end

          LP_WAKE: begin
            if (exit_low) state <= LP_RETRAIN;
          end

          LP_RETRAIN: begin
            if (link_up) begin
              state <= LP_OFF;
            end else if (waking_timeout && !wake_error_sent) begin
              wake_error      <= 1'b1;
              wake_error_sent <= 1'b1;
            end
          end

          default: state <= LP_OFF;
        endcase
      end
    end
  end

  // WAKE PROBE
  // A partner left in low power keeps this side's lock low. Taking the own PHY through low power
  // and back shows the partner wake_det, which wakes it. TRAIN words stop first, because lp_req
  // may rise only while phy_tx is idle.
  // The count starts again in every cycle of wake_det, because a partner still entering when this
  // side began to train drops lp_req up to the PHY's entry limit later and wakes from there.
  ck_probe_state_e               probe_state;
  logic            [PROBE_W-1:0] probe_count;
  logic                          probe_allowed;
  logic                          probe_quiet;

  assign probe_allowed = enable && link_state == LINK_TRAIN && !lock && !wake_det
                      && (state == LP_OFF || state == LP_RETRAIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_state <= PROBE_COUNT;
      probe_count <= '0;
    end else begin
      unique case (probe_state)
        PROBE_COUNT: begin
          if (!probe_allowed) begin
            probe_count <= '0;
          end else if (probe_count == PROBE_W'(PROBE_LOCK_LOW - 1)) begin
            probe_state <= PROBE_QUIET;
            probe_count <= '0;
          end else begin
            probe_count <= probe_count + 1'b1;
          end
        end

        PROBE_QUIET: begin
          if (!probe_allowed) probe_state <= PROBE_COUNT;
          else if (tx_empty) probe_state <= PROBE_ASK;
        end

        PROBE_ASK: begin
          if (lp_ack || probe_count == PROBE_W'(LP_ENTRY_LIMIT - 1)) begin
            probe_state <= PROBE_WAKE;
            probe_count <= '0;
          end else begin
            probe_count <= probe_count + 1'b1;
          end
        end

        PROBE_WAKE: begin
          if (!lp_ack) probe_state <= PROBE_COUNT;
        end

        default: probe_state <= PROBE_COUNT;
      endcase
    end
  end

  assign probe_quiet = probe_state != PROBE_COUNT;

  // OUTPUTS
  // The link state follows in the same edge as the handshake, so no word is chosen once lp_req
  // is high. A cleared enable stops an entry that has not raised lp_req, and one that has waits
  // in LOW for lp_ack, because lp_req may not fall before it.
  assign enter_low   = state == LP_COMMIT && link_up && tx_empty && enable;
  assign keep_low    = state == LP_ENTER;
  assign exit_low    = state == LP_WAKE && !lp_ack && link_state == LINK_LOW;
  assign lp_req      = state == LP_ENTER || state == LP_SLEEP || probe_state == PROBE_ASK;
  assign tx_hold     = state inside {LP_ASK, LP_HOLD, LP_COMMIT};
  assign tx_quiet    = state == LP_COMMIT || probe_quiet;
  assign train_hold  = state inside {LP_ASK, LP_HOLD, LP_COMMIT};
  assign ram_sleep   = pwr_ctl.ram_sleep && state == LP_SLEEP;
  assign asleep      = state == LP_SLEEP && lp_ack && !wake_now;

  always_comb begin
    pwr            = '0;
    pwr.idle       = link_up && state == LP_OFF && link_idle;
    pwr.refused    = refused;
    pwr.wake_error = wake_error;
    unique case (state)
      LP_OFF:                               pwr.state = PWR_ON;
      LP_ASK, LP_HOLD, LP_COMMIT, LP_ENTER: pwr.state = PWR_ENTRY;
      LP_SLEEP:                             pwr.state = PWR_LOW;
      default:                              pwr.state = PWR_WAKE;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({state, lp_req, send_valid}));
  a_low_in_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {LP_ENTER, LP_SLEEP, LP_WAKE} |-> link_state inside {LINK_LOW, LINK_DOWN});
  a_req_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == LP_ENTER && !lp_ack && timer < LP_TIMER_W'(LP_ENTRY_LIMIT - 1) |=> lp_req);
  a_disable_wakes :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == LP_SLEEP && !enable |=> state == LP_WAKE && !lp_req);
  a_enter_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) enter_low |-> tx_quiet && tx_empty);
  a_send_in_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_valid |-> state inside {LP_OFF, LP_ASK, LP_HOLD});
  a_hold_answered :
  assert property (@(posedge clk) disable iff (!rst_n) state == LP_HOLD |-> answered);
  a_probe_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_state == PROBE_QUIET && tx_empty && probe_allowed |=> lp_req && tx_quiet);
`endif

endmodule
