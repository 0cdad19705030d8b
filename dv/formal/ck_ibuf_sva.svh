  // FLITS READ ONCE
  // Every flit of a slot is read once after it was written, and a slot is freed only after
  // its whole packet was read, so no flit is lost or duplicated.
  logic [MAX_PKT_FLITS-1:0] sva_read[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) sva_read[slot] <= '0;
    end else begin
      if (rd_fire) sva_read[jn_slot][jn_idx] <= 1'b1;
      if (wr_head) sva_read[alloc_slot] <= '0;
    end
  end

  a_sva_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !sva_read[jn_slot][jn_idx]);
  a_sva_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_fire && jn_idx != '0 |-> sva_read[jn_slot][jn_idx-1'b1]);

  // SLOT OWNERSHIP
  // A slot is taken only from the free map, and the slot freed is the one being read.
  a_sva_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_head |-> free_mask[alloc_slot]);
  a_sva_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tail |-> !free_mask[jn_slot]);
  a_sva_grant_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> !free_mask[grant_slot]);

  // PER-VC ORDER
  // A grant takes the head of its VC, or the second packet, which is the one linked behind it.
  a_sva_second_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid && grant.second |-> vc_count[grant.in_vc] > count_t'(1)
        && vc_second[grant.in_vc] == slot_next[vc_head[grant.in_vc]]);

  // RESERVATIONS
  // While the sender keeps to its credits, the free slots cover every reservation not in use.
  int unsigned sva_unused_reserve;

  always_comb begin
    sva_unused_reserve = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      int unsigned reserve;
      reserve = ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? CFG.esc_reserve : CFG.vc_reserve;
      if (32'(vc_occ[vc]) < reserve) sva_unused_reserve = sva_unused_reserve + reserve
          - 32'(vc_occ[vc]);
    end
  end

  a_sva_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'($countones(free_mask)) >= sva_unused_reserve);
