  // COUNTS AGREE
  // Between restarts and loads, each count is the packets taken less the credits returned,
  // modulo the counter width, so a count never drifts from the input buffer it mirrors.
  logic [NUM_VCS-1:0][OCC_W-1:0] sva_taken;
  logic [NUM_VCS-1:0][OCC_W-1:0] sva_returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_taken    <= '0;
      sva_returned <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (restart || load) begin
          sva_taken[vc]    <= count_next[vc];
          sva_returned[vc] <= '0;
        end else begin
          sva_taken[vc]    <= sva_taken[vc] + OCC_W'(take_hit[vc]);
          sva_returned[vc] <= sva_returned[vc] + OCC_W'(credit[vc]);
        end
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_sva_count
    a_sva_count_agrees :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[vc] == OCC_W'(sva_taken[vc] - sva_returned[vc]));
  end

  // NO TAKE WITHOUT A CREDIT
  // A take finds its VC under the reservation, or the pool with room, or for escape a free
  // reserved credit.
  a_sva_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> count[take_vc] < RESERVE[take_vc] || (!ESCAPE[take_vc] && pool_used < POOL_W'(POOL)));
