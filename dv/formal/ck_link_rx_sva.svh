  // GO-BACK-N DELIVERY
  // Only the expected word of a good sequenced word reaches the router, so words arrive once
  // each and in sequence order, and a duplicate after a marker is dropped without a NAK.
  a_sva_deliver_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> check.seq_ok && check.seq == expected && drop_count == '0);
  a_sva_expected_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    !partner_reset |=> expected == ck_seq_t'($past(expected) + ck_seq_t'($past(accept))));
  a_sva_duplicate_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    duplicate && !waiting && !nak_request |=> !nak_request);

  // CREDITS UNDER THE CRC
  a_sva_region_from_good_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_valid_q |-> $past(word_ctl || (accept && is_header)));
