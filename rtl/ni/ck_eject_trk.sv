// Receive tracker entry state: free map, list links, accounting, rendezvous and error flags.
module ck_eject_trk
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG     = CK_CFG_DEFAULT,
    localparam int unsigned ENTRIES = CFG.tracker_entries,
    localparam int unsigned IDX_W   = TRACKER_W,
    localparam int unsigned CNT_W   = IDX_W + 1
) (
    input  logic              clk,
    input  logic              rst_n,
    // ALLOCATION
    output logic              free_avail,
    output logic [ IDX_W-1:0] free_idx,
    input  logic              alloc_valid,
    input  logic              alloc_gap,
    input  logic              alloc_rdv,        // entry waits for DATA packets
    input  logic [CONN_W-1:0] alloc_conn,
    output logic [ CNT_W-1:0] free_count,
    // LIST LINKS
    input  logic              link_valid,
    input  logic [ IDX_W-1:0] link_from,
    input  logic [ IDX_W-1:0] link_to,
    // PACKET ACCOUNTING
    input  logic              acc_valid,
    input  logic [ IDX_W-1:0] acc_entry,
    input  logic              acc_last,
    input  logic [       1:0] acc_bursts,
    input  logic              poison_valid,
    input  logic [ IDX_W-1:0] poison_entry,
    input  logic              b_valid,
    input  logic [ IDX_W-1:0] b_entry,
    input  logic              b_error,
    // RELEASE
    input  logic              gap_clear,
    input  logic [ IDX_W-1:0] gap_clear_entry,
    input  logic              remove_valid,     // entry leaves its connection's list
    input  logic [ IDX_W-1:0] remove_entry,
    // CONNECTION RESET
    input  logic              close_valid,
    input  logic [CONN_W-1:0] close_conn,
    // LOOKUP
    input  logic [ IDX_W-1:0] look_entry,
    output logic              look_done,
    output logic              look_gap,
    output logic              look_read_err,
    output logic              look_write_err,
    output logic              look_closed,
    output logic [ IDX_W-1:0] look_next,
    input  logic [ IDX_W-1:0] data_entry,
    output logic              data_open
);

  localparam int unsigned OUT_W = 5;  // write bursts not yet answered

  logic [ENTRIES-1:0]             free_q;
  logic [ENTRIES-1:0][ IDX_W-1:0] next_q;
  logic [ENTRIES-1:0][ OUT_W-1:0] outstanding_q;
  logic [ENTRIES-1:0]             all_acc_q;
  logic [ENTRIES-1:0]             gap_q;
  logic [ENTRIES-1:0]             read_err_q;
  logic [ENTRIES-1:0]             write_err_q;
  logic [ENTRIES-1:0]             rdv_open_q;
  logic [ENTRIES-1:0][CONN_W-1:0] conn_q;
  logic [ENTRIES-1:0]             closed_q;  // incomplete at a reset of its connection
  logic [ENTRIES-1:0]             held_q;  // out of its list, waits for its write responses
  logic [ENTRIES-1:0]             done;

  // RELEASE AND DRAIN
  // An entry that leaves its list with writes still out is held, and freed one cycle after the
  // response that brings its count to zero. That response is remembered rather than searched
  // for, so the held entries cost no priority encoder. A removal in the cycle of such a response
  // reads the old count and holds the entry, and the remembered response frees it a cycle later.
  logic                           free_valid;
  logic [  IDX_W-1:0]             free_entry;
  logic                           hold_valid;
  logic                           drain_check_q;
  logic [  IDX_W-1:0]             drain_entry_q;
  logic                           drain_valid;

  assign free_valid = remove_valid && outstanding_q[remove_entry] == '0;
  assign free_entry = remove_entry;
  assign hold_valid = remove_valid && outstanding_q[remove_entry] != '0;
  assign drain_valid = drain_check_q && held_q[drain_entry_q] && outstanding_q[drain_entry_q] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_check_q <= 1'b0;
      drain_entry_q <= '0;
    end else begin
      drain_check_q <= b_valid;
      if (b_valid) drain_entry_q <= b_entry;
    end
  end

  // FREE MAP
  // The lowest free entry is found in groups of 16 and registered, so an allocation starts from
  // flops. The header stage never allocates in two consecutive cycles, so the registered choice
  // always reflects the previous allocation. A stale choice can only miss a freshly freed entry.
  localparam int unsigned GROUP = ENTRIES < 16 ? ENTRIES : 16;
  localparam int unsigned GROUPS = ENTRIES / GROUP;

  logic [GROUPS-1:0]            group_any;
  logic [GROUPS-1:0][IDX_W-1:0] group_low;
  logic [ IDX_W-1:0]            lowest_free;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = free_q[group*GROUP+:GROUP] != '0;
      group_low[group] = '0;
      for (int bit_index = GROUP - 1; bit_index >= 0; bit_index--) begin
        if (free_q[group*GROUP+bit_index]) group_low[group] = IDX_W'(group * GROUP + bit_index);
      end
    end
    lowest_free = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) lowest_free = group_low[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_idx   <= '0;
      free_avail <= 1'b1;
    end else begin
      free_idx   <= lowest_free;
      free_avail <= free_q != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= '1;
      free_count <= CNT_W'(ENTRIES);
    end else begin
      if (alloc_valid) free_q[free_idx] <= 1'b0;
      if (free_valid) free_q[free_entry] <= 1'b1;
      if (drain_valid) free_q[drain_entry_q] <= 1'b1;
      free_count <= free_count + CNT_W'(free_valid) + CNT_W'(drain_valid) - CNT_W'(alloc_valid);
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q        <= '0;
      outstanding_q <= '0;
      all_acc_q     <= '0;
      gap_q         <= '0;
      read_err_q    <= '0;
      write_err_q   <= '0;
      rdv_open_q    <= '0;
      conn_q        <= '0;
      closed_q      <= '0;
      held_q        <= '0;
    end else begin
      if (link_valid) next_q[link_from] <= link_to;

      if (alloc_valid) begin
        all_acc_q[free_idx]   <= 1'b0;
        gap_q[free_idx]       <= alloc_gap;
        read_err_q[free_idx]  <= 1'b0;
        write_err_q[free_idx] <= 1'b0;
        rdv_open_q[free_idx]  <= alloc_rdv;
        conn_q[free_idx]      <= alloc_conn;
        closed_q[free_idx]    <= 1'b0;
      end

      // An entry that has not taken all its blocks when its connection is reset is closed
      // and takes no more DATA, so it can never complete.
      if (close_valid) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (!free_q[entry] && !held_q[entry] && !all_acc_q[entry]
              && conn_q[entry] == close_conn) begin
            closed_q[entry]   <= 1'b1;
            rdv_open_q[entry] <= 1'b0;
          end
        end
      end

      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [OUT_W-1:0] count;
        count = outstanding_q[entry];
        if (acc_valid && acc_entry == IDX_W'(entry)) count = count + OUT_W'(acc_bursts);
        if (b_valid && b_entry == IDX_W'(entry)) count = count - 1'b1;
        outstanding_q[entry] <= count;
      end

      if (acc_valid && acc_last) begin
        all_acc_q[acc_entry]  <= 1'b1;
        rdv_open_q[acc_entry] <= 1'b0;
      end
      if (remove_valid) rdv_open_q[remove_entry] <= 1'b0;
      if (hold_valid) held_q[remove_entry] <= 1'b1;
      if (drain_valid) held_q[drain_entry_q] <= 1'b0;
      if (poison_valid) read_err_q[poison_entry] <= 1'b1;
      if (b_valid && b_error) write_err_q[b_entry] <= 1'b1;
      if (gap_clear) gap_q[gap_clear_entry] <= 1'b0;
    end
  end

  // LOOKUP
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_done
    assign done[entry] = all_acc_q[entry] && outstanding_q[entry] == '0;
  end

  assign look_done      = done[look_entry];
  assign look_gap       = gap_q[look_entry];
  assign look_read_err  = read_err_q[look_entry];
  assign look_write_err = write_err_q[look_entry];
  assign look_closed    = closed_q[look_entry];
  assign look_next      = next_q[look_entry];
  assign data_open      = 32'(data_entry) < ENTRIES && rdv_open_q[data_entry];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_q[free_idx]);
  a_alloc_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |=> !alloc_valid);
  a_groups_even :
  assert property (@(posedge clk) GROUPS * GROUP == ENTRIES);
  a_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !free_q[free_entry]);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) == $countones(
      free_q
  ) && free_count <= CNT_W'(ENTRIES));
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && free_valid |-> free_idx != free_entry);
  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> !free_q[drain_entry_q] && !(free_valid && free_entry == drain_entry_q)
        && !(alloc_valid && free_idx == drain_entry_q));
  a_remove_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    remove_valid |-> !free_q[remove_entry] && !held_q[remove_entry]);
  a_held_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !held_q[acc_entry]);
  a_held_used :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q & free_q) == '0);
  // A held entry whose writes are all back is freed in that same cycle.
  logic [ENTRIES-1:0] held_idle;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      held_idle[entry] = held_q[entry] && outstanding_q[entry] == '0;
    end
  end

  a_held_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_idle == '0 || (drain_valid && held_idle == ENTRIES'(1) << drain_entry_q));
  a_acc_used :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !free_q[acc_entry]);
  a_b_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> !free_q[b_entry] && outstanding_q[b_entry] != '0);
  a_poison_used :
  assert property (@(posedge clk) disable iff (!rst_n) poison_valid |-> !free_q[poison_entry]);
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> outstanding_q[free_entry] == '0);
  a_open_used :
  assert property (@(posedge clk) disable iff (!rst_n) (rdv_open_q & free_q) == '0);
  a_open_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) (rdv_open_q & all_acc_q) == '0);
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !alloc_valid && !acc_valid);
  a_closed_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !closed_q[acc_entry]);
  a_closed_never_done :
  assert property (@(posedge clk) disable iff (!rst_n) (closed_q & all_acc_q) == '0);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid |-> outstanding_q[acc_entry] < OUT_W'(2 ** OUT_W - 3));
`endif

endmodule
