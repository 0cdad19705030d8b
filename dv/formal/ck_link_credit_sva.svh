  // CREDITS HANDED ON ONCE
  // What has been handed on, modulo the counter width, follows the partner's cumulative count,
  // so no credit is lost or handed on twice however many regions carry it.
  ck_credit_cnt_t sva_handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_handed <= '0;
    end else if (region_valid && !region_block && region_base) begin
      sva_handed <= region_count;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) sva_handed[vc] <= sva_handed[vc] + tx_credit[vc];
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_sva_handed
    a_sva_handed_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_CNT_W'(sva_handed[vc] + tx_credit[vc]) == partner_count[vc]);
  end
