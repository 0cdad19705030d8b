// Cumulative credit counters of both link directions.
module ck_link_credit
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // LOCAL INPUT BUFFER
    input  logic           free_valid,
    input  ck_vc_t         free_vc,
    output ck_credit_cnt_t local_count,   // sent in every link region
    // PARTNER COUNTERS
    input  logic           region_valid,
    input  ck_credit_cnt_t region_count,
    input  logic           region_base,   // take as baseline, return nothing
    input  logic           region_block,  // not yet loaded, ignore
    output ck_credit_cnt_t tx_credit
);

  ck_credit_cnt_t partner_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_count   <= '0;
      partner_count <= '0;
      tx_credit     <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (free_valid && free_vc == ck_vc_t'(vc)) local_count[vc] <= local_count[vc] + 1'b1;
      end

      tx_credit <= '0;
      if (region_valid && !region_block) begin
        partner_count <= region_count;
        if (!region_base) begin
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            tx_credit[vc] <= region_count[vc] - partner_count[vc];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_free_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_vc < ck_vc_t'(NUM_VCS));
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_check
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_credit[vc] <= CREDIT_CNT_W'(VC_MAX_OUTSTANDING));
  end
`endif

endmodule
