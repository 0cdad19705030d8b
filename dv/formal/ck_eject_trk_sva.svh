  // ENTRY RELEASED ONCE
  // An entry is freed only while allocated, at its release or once a held entry's writes are
  // back, so every allocation is released exactly once.
  logic [ENTRIES-1:0] sva_allocated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_allocated <= '0;
    end else begin
      if (free_valid) sva_allocated[free_entry] <= 1'b0;
      if (drain_valid) sva_allocated[drain_entry_q] <= 1'b0;
      if (alloc_valid) sva_allocated[free_idx] <= 1'b1;
    end
  end

  a_sva_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> sva_allocated[free_entry]);
  a_sva_drain_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> sva_allocated[drain_entry_q] && !(free_valid && free_entry == drain_entry_q));
  a_sva_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !sva_allocated[free_idx]);
  a_sva_map_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) sva_allocated == ~free_q);
