  // GO-BACK-N REPLAY
  // A replay starts inside the unacknowledged window, at the word a NAK names, and resends
  // from there in order.
  a_sva_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_replay |-> ck_seq_t'(start_seq - acked) <= unacked);
  a_sva_replay_from_nak :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_replay && nak_valid |=> replay_ptr == $past(nak_in) && marker_seq == $past(nak_in));
  a_sva_replay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_next == SLOT_REPLAY && !start_replay && !partner_reset |=> replay_seq == $past(replay_ptr)
        && replay_ptr == ck_seq_t'($past(replay_ptr) + 1'b1));
  a_sva_ack_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    !partner_reset |=> ck_seq_t'(acked - $past(acked)) <= $past(unacked));

  // CREDITS UNDER THE CRC
  // Every stamp carries the current cumulative counts, so a lost word loses no credit.
  a_sva_stamp_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp_now |=> sent_credit == $past(credit_count) && sent_ack == $past(ack_value));
