// Input unit: packet slots in two one-port SRAM banks, per-VC slot lists and the read side.
module ck_ibuf
  import ck_pkg::*;
#(
    parameter ck_cfg_t  CFG     = CK_CFG_DEFAULT,
    parameter ck_port_e IN_PORT = PORT_XP
) (
    input  logic                                     clk,
    input  logic                                     free_clk,      // ungated, for the RAM gates
    input  logic                                     clk_on,        // enable of the gate of clk
    input  logic                                     rst_n,
    input  ck_route_cfg_t                            route_cfg,
    // POWER
    input  logic                                     clk_en,        // port clock enable, for sleep
    output logic                                     empty,
    // ARRIVALS
    input  logic                                     in_valid,
    input  ck_flit_t                                 in_flit,
    // CREDIT RELEASE
    output logic                                     free_valid,
    output ck_vc_t                                   free_vc,
    output logic          [  NUM_VCS-1:0][OCC_W-1:0] occupancy,
    // ALLOCATION
    output ck_bid_t       [  NUM_VCS-1:0][      1:0] bid,
    output ck_bid_t                                  arrive_bid,    // header written now
    output ck_vc_t                                   arrive_vc,
    output logic          [  NUM_VCS-1:0][      3:0] arrive_place,  // its place, per grant case
    output logic                                     busy,
    output logic                                     last,
    input  ck_grant_t                                grant,
    input  logic          [NUM_PORTS-1:0]            accept,
    // CROSSBAR
    output logic                                     out_valid,
    output ck_port_e                                 out_port,
    output ck_flit_t                                 out_flit
);

  localparam int unsigned SLOTS = CFG.ibuf_credits;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned IDX_W = $clog2(MAX_PKT_FLITS);
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned ROW_W = $clog2(RAM_DEPTH);
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned NUM_SLICES = FLIT_W / SLICE_W;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (SLOTS * MAX_PKT_FLITS > RAM_DEPTH) begin : g_size_check
    $error("ck_ibuf: %0d packet slots do not fit one bank", SLOTS);
  end

  // Flit i of slot s sits at row 9s + i.
  function automatic row_t slot_row(input slot_t slot, input idx_t index);
    return row_t'(slot) * row_t'(MAX_PKT_FLITS) + row_t'(index);
  endfunction

  // SLOT STATE
  ck_route_t slot_route[SLOTS];
  logic [LEN_W-1:0] slot_len[SLOTS];
  ck_xyz_t slot_dst[SLOTS];
  logic slot_host[SLOTS];
  logic [MAX_PKT_FLITS-1:0] slot_bank[SLOTS];  // bank holding each flit
  logic [MAX_PKT_FLITS-1:0] slot_poison[SLOTS];
  slot_t slot_next[SLOTS];
  slot_t next_d[SLOTS];
  logic [SLOTS-1:0] free_mask;

  // VC LISTS
  slot_t vc_head[NUM_VCS];
  slot_t vc_tail[NUM_VCS];
  slot_t vc_second[NUM_VCS];
  count_t vc_count[NUM_VCS];
  slot_t tail_d[NUM_VCS];
  count_t count_d[NUM_VCS];
  ck_bid_t new_bid;
  logic [OCC_W-1:0] vc_occ[NUM_VCS];

  // ARRIVAL
  ck_route_hdr_t in_hdr;
  ck_route_t in_route;
  logic wr_head;
  slot_t alloc_slot;
  slot_t wr_slot;
  idx_t wr_idx;
  logic [LEN_W-1:0] wr_len;
  logic wr_bank;
  logic arr_active;
  slot_t arr_slot;
  idx_t arr_count;  // flits of arr_slot already written
  logic [LEN_W-1:0] arr_len;

  // READ SIDE
  logic jn_active;
  slot_t jn_slot;
  idx_t jn_idx;
  slot_t addr_slot;  // copy of jn_slot for the RAM address and bank lookup
  idx_t addr_idx;
  logic [LEN_W-1:0] jn_len;
  ck_port_e jn_out_port;
  logic [NUM_PORTS-1:0] jn_port_hot;
  logic jn_at_tail;
  ck_vc_t jn_out_vc;
  ck_vc_t jn_in_vc;
  logic flit_ready;
  logic rd_fire;
  logic rd_tail;
  logic rd_bank;
  ck_xyz_t next_node;
  ck_la_t rd_la;
  slot_t grant_slot;

  // READ DATA STAGE
  logic rdq_valid;
  logic [FLIT_W-1:0] rdq_data;
  logic rdq_head;
  logic rdq_tail;
  logic rdq_poison;
  logic rdq_rewrite;
  ck_port_e rdq_port;
  ck_vc_t rdq_vc;
  ck_la_t rdq_la;
  ck_hdr_flit_t rdq_hdr;

  // BANKS
  logic [NUM_BANKS-1:0] bank_enable;
  logic [NUM_BANKS-1:0] bank_write;
  row_t bank_addr[NUM_BANKS];
  logic [FLIT_W-1:0] bank_rdata[NUM_BANKS];
  logic bank_sleep;
  row_t write_row;
  row_t read_row;

  // FREE SLOT CHOICE
  always_comb begin
    alloc_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) alloc_slot = slot_t'(slot);
    end
  end

  // WRITE SIDE
  assign in_hdr = ck_route_hdr_t'(in_flit.data[ROUTE_REGION_W-1:0]);

  ck_route #(
      .CFG    (CFG),
      .IN_PORT(IN_PORT)
  ) u_route (
      .route_cfg(route_cfg),
      .in_vc    (in_flit.vc),
      .la_port  (in_hdr.la_port),
      .la_prod  (in_hdr.la_prod),
      .route    (in_route)
  );

  assign wr_head = in_valid && in_flit.head;
  assign wr_slot = wr_head ? alloc_slot : arr_slot;
  assign wr_idx  = wr_head ? '0 : arr_count;
  assign wr_len  = wr_head ? in_hdr.len : arr_len;
  assign wr_bank = rd_fire ? !rd_bank : 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_active <= 1'b0;
      arr_slot   <= '0;
      arr_count  <= '0;
      arr_len    <= '0;
    end else if (in_valid) begin
      arr_active <= !in_flit.tail;
      arr_slot   <= wr_slot;
      arr_count  <= wr_idx + 1'b1;
      arr_len    <= wr_len;
    end
  end

  // Slot contents are written before any list or read refers to them, so they need no reset.
  always_ff @(posedge clk) begin
    if (wr_head) begin
      slot_route[alloc_slot] <= in_route;
      slot_len[alloc_slot]   <= in_hdr.len;
      slot_dst[alloc_slot]   <= in_hdr.dst;
      slot_host[alloc_slot]  <= in_hdr.dst_host;
    end
    if (in_valid) begin
      slot_bank[wr_slot][wr_idx]   <= wr_bank;
      slot_poison[wr_slot][wr_idx] <= in_flit.poison;
    end
  end

  // READ SIDE
  // A flit of the packet still arriving may be read once its write cycle has passed.
  assign flit_ready = !(arr_active && arr_slot == jn_slot) || jn_idx < arr_count;
  assign rd_fire = jn_active && flit_ready && (accept & jn_port_hot) != '0;
  assign rd_tail = rd_fire && jn_at_tail;
  assign rd_bank = slot_bank[addr_slot][addr_idx];
  assign busy = jn_active;
  assign last = rd_tail;
  assign grant_slot = grant.second ? vc_second[grant.in_vc] : vc_head[grant.in_vc];

  assign next_node = ck_neighbour(route_cfg, route_cfg.here, jn_out_port);
  assign rd_la = ck_route_la(route_cfg, next_node, slot_dst[jn_slot], slot_host[jn_slot]);

  // The RAM address and the bank lookup read their own copy of the slot and flit index, which
  // splits the fanout of jn_slot. The keep attribute on both blocks stops synthesis from merging
  // the copy back into jn_slot and jn_idx.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_slot <= '0;
      addr_idx  <= '0;
    end else if (grant.valid) begin
      addr_slot <= grant_slot;
      addr_idx  <= '0;
    end else if (rd_fire) begin
      addr_idx <= addr_idx + 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jn_active   <= 1'b0;
      jn_slot     <= '0;
      jn_idx      <= '0;
      jn_len      <= '0;
      jn_out_port <= PORT_XP;
      jn_port_hot <= '0;
      jn_at_tail  <= 1'b0;
      jn_out_vc   <= '0;
      jn_in_vc    <= '0;
    end else if (grant.valid) begin
      jn_active   <= 1'b1;
      jn_slot     <= grant_slot;
      jn_idx      <= '0;
      jn_len      <= bid[grant.in_vc][grant.second].len;
      jn_out_port <= grant.out_port;
      jn_port_hot <= NUM_PORTS'(1) << grant.out_port;
      jn_at_tail  <= bid[grant.in_vc][grant.second].len == '0;
      jn_out_vc   <= grant.out_vc;
      jn_in_vc    <= grant.in_vc;
    end else if (rd_fire) begin
      jn_idx     <= jn_idx + 1'b1;
      jn_at_tail <= jn_idx + 1'b1 == idx_t'(jn_len);
      if (rd_tail) jn_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_valid <= 1'b0;
    end else begin
      rdq_valid <= rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      rdq_head    <= jn_idx == '0;
      rdq_tail    <= rd_tail;
      rdq_poison  <= slot_poison[jn_slot][jn_idx];
      rdq_rewrite <= jn_idx == '0 && ck_port_is_link(jn_out_port);
      rdq_port    <= jn_out_port;
      rdq_vc      <= jn_out_vc;
      rdq_la      <= rd_la;
    end
  end

  // BANK SELECT
  // Each 64 data bits get their own copy of the bank select, so that no one flop drives the
  // whole flit through a buffer chain. The keep attribute stops synthesis from merging the
  // copies back into one flop.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_bank_select
    logic bank_copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (rd_fire) bank_copy <= rd_bank;
    end

    assign rdq_data[slice*SLICE_W+:SLICE_W] = bank_copy ?
        bank_rdata[1][slice*SLICE_W+:SLICE_W] : bank_rdata[0][slice*SLICE_W+:SLICE_W];
  end

  // LOOKAHEAD REWRITE
  always_comb begin
    rdq_hdr = ck_hdr_flit_t'(rdq_data);
    if (rdq_rewrite) begin
      rdq_hdr.hdr.route.la_port = rdq_la.port;
      rdq_hdr.hdr.route.la_prod = rdq_la.prod;
    end
  end

  assign out_valid       = rdq_valid;
  assign out_port        = rdq_port;
  assign out_flit.head   = rdq_head;
  assign out_flit.tail   = rdq_tail;
  assign out_flit.poison = rdq_poison;
  assign out_flit.vc     = rdq_vc;
  assign out_flit.data   = rdq_hdr;

  // CREDIT RELEASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_vc    <= '0;
    end else begin
      free_valid <= rd_tail;
      if (rd_tail) free_vc <= jn_in_vc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_mask <= '1;
    end else begin
      if (wr_head) free_mask[alloc_slot] <= 1'b0;
      if (rd_tail) free_mask[jn_slot] <= 1'b1;
    end
  end

  // Occupancy drops in the cycle after the release pulse, the same cycle in which a cumulative
  // count of the pulses rises, so the link can sample both together in a training word.
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_occ
    logic gain;
    logic lose;

    assign gain = wr_head && in_flit.vc == ck_vc_t'(vc);
    assign lose = free_valid && free_vc == ck_vc_t'(vc);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) vc_occ[vc] <= '0;
      else vc_occ[vc] <= vc_occ[vc] + OCC_W'(gain) - OCC_W'(lose);
    end

    assign occupancy[vc] = vc_occ[vc];
  end

  // VC LIST UPDATE
  // A grant is registered and takes its packet off the list one cycle later, so the lists and
  // bids are updated from flops only. The allocator leaves the granted VC out for that cycle. A
  // header written in the same cycle is appended after the take. A cycle makes at most two
  // link writes, one that unlinks a second packet taken and one that appends a header.
  logic   taken_valid;  // grant of the cycle before, taken off the lists now
  ck_vc_t taken_vc;
  logic   taken_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid  <= 1'b0;
      taken_vc     <= '0;
      taken_second <= 1'b0;
    end else begin
      taken_valid  <= grant.valid;
      taken_vc     <= grant.in_vc;
      taken_second <= grant.second;
    end
  end

  logic [NUM_VCS-1:0] list_take;
  logic [NUM_VCS-1:0] list_take_second;
  logic [NUM_VCS-1:0] list_append;
  logic [NUM_VCS-1:0] second_is_tail;
  ck_vc_t append_vc;
  logic append_after_one;  // the appended VC holds one packet
  logic append_after_more;
  logic append_behind_head;  // its second, the tail, is taken, so it links after the head
  logic append_link;
  slot_t vc_third[NUM_VCS];  // slot after the second
  logic unlink;
  logic [SLOTS-1:0] unlink_hot;  // head slot of the granted VC
  slot_t unlink_next;  // slot after its second
  logic [SLOTS-1:0] append_tail_hot;
  logic [SLOTS-1:0] append_head_hot;
  logic [SLOTS-1:0] append_hot;

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      list_take[vc] = taken_valid && taken_vc == ck_vc_t'(vc);
      list_take_second[vc] = list_take[vc] && taken_second;
      list_append[vc] = wr_head && in_flit.vc == ck_vc_t'(vc);
      second_is_tail[vc] = vc_second[vc] == vc_tail[vc];
    end
  end

  // Link writes
  assign append_vc = in_flit.vc;
  assign append_after_one = vc_count[append_vc] == count_t'(1);
  assign append_after_more = vc_count[append_vc] > count_t'(1);
  assign append_behind_head = taken_second && taken_vc == append_vc && second_is_tail[append_vc];
  assign append_link = wr_head && (append_after_more
      || (append_after_one && !(taken_valid && taken_vc == append_vc)));

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) vc_third[vc] = slot_next[vc_second[vc]];
  end

  assign unlink      = taken_valid && taken_second;
  assign unlink_next = vc_third[taken_vc];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      unlink_hot[slot]      = vc_head[taken_vc] == slot_t'(slot);
      append_tail_hot[slot] = vc_tail[append_vc] == slot_t'(slot);
      append_head_hot[slot] = vc_head[append_vc] == slot_t'(slot);
    end
    append_hot = taken_valid && append_behind_head ? append_head_hot : append_tail_hot;
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_d[slot] = slot_next[slot];
      if (unlink && unlink_hot[slot]) next_d[slot] = unlink_next;
      if (append_link && append_hot[slot]) next_d[slot] = alloc_slot;
    end
  end

  // Tails and counts
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      count_t count_kept;
      count_kept  = vc_count[vc] + count_t'(list_append[vc]);
      count_d[vc] = list_take[vc] ? count_kept - 1'b1 : count_kept;
      tail_d[vc]  = vc_tail[vc];
      if (list_take_second[vc] && second_is_tail[vc]) tail_d[vc] = vc_head[vc];
      if (list_append[vc]) tail_d[vc] = alloc_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_next[slot] <= '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        vc_tail[vc]  <= '0;
        vc_count[vc] <= '0;
      end
    end else begin
      slot_next <= next_d;
      vc_tail   <= tail_d;
      vc_count  <= count_d;
    end
  end

  // BIDS
  // The head and second packet of every VC, with their bids, are kept in flops so that the
  // allocator starts from registers. The third packet is looked up ahead of the take.
  assign new_bid = '{valid: 1'b1, len: in_hdr.len, route: in_route};
  assign arrive_bid = new_bid;
  assign arrive_vc = in_flit.vc;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_bid
    ck_bid_t third_bid;
    logic    take_head;
    logic    take_second;
    logic    append;
    logic    count_zero;
    logic    count_one;
    logic    count_two;
    slot_t   head_slot_none;  // no grant
    ck_bid_t head_bid_none;
    slot_t   head_slot_shift;  // head granted
    ck_bid_t head_bid_shift;
    slot_t   head_slot_kept;  // second granted
    ck_bid_t head_bid_kept;
    slot_t   second_slot_none;
    ck_bid_t second_bid_none;
    slot_t   second_slot_taken;  // head or second granted
    ck_bid_t second_bid_taken;

    assign third_bid = '{
            valid: 1'b1,
            len: slot_len[vc_third[vc]],
            route: slot_route[vc_third[vc]]
        };

    assign take_head = taken_valid && taken_vc == ck_vc_t'(vc) && !taken_second;
    assign take_second = taken_valid && taken_vc == ck_vc_t'(vc) && taken_second;
    assign append = wr_head && in_flit.vc == ck_vc_t'(vc);
    assign count_zero = vc_count[vc] == '0;
    assign count_one = vc_count[vc] == count_t'(1);
    assign count_two = vc_count[vc] == count_t'(2);

    // Head without and with a grant, then second without and with a grant.
    assign arrive_place[vc] = {
      append && count_two, append && count_one, append && count_one, append && count_zero
    };

    // Next head and second per grant case
    always_comb begin
      head_slot_none  = vc_head[vc];
      head_bid_none   = bid[vc][0];
      head_slot_shift = vc_second[vc];
      head_bid_shift  = bid[vc][1];
      head_slot_kept  = vc_head[vc];
      head_bid_kept   = bid[vc][0];
      if (append && count_zero) begin
        head_slot_none = alloc_slot;
        head_bid_none  = new_bid;
      end
      if (append && count_one) begin
        head_slot_shift = alloc_slot;
        head_bid_shift  = new_bid;
        head_slot_kept  = alloc_slot;
        head_bid_kept   = new_bid;
      end
      if (count_zero && !append) head_bid_none = '0;
      if (count_one && !append) begin
        head_bid_shift = '0;
        head_bid_kept  = '0;
      end

      second_slot_none  = vc_second[vc];
      second_bid_none   = bid[vc][1];
      second_slot_taken = vc_third[vc];
      second_bid_taken  = third_bid;
      if (append && count_one) begin
        second_slot_none = alloc_slot;
        second_bid_none  = new_bid;
      end
      if (append && count_two) begin
        second_slot_taken = alloc_slot;
        second_bid_taken  = new_bid;
      end
      if (count_zero || (count_one && !append)) second_bid_none = '0;
      if (count_one || (count_two && !append)) second_bid_taken = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vc_head[vc]   <= '0;
        vc_second[vc] <= '0;
        bid[vc]       <= '0;
      end else begin
        if (take_head) begin
          vc_head[vc] <= head_slot_shift;
          bid[vc][0]  <= head_bid_shift;
        end else if (take_second) begin
          vc_head[vc] <= head_slot_kept;
          bid[vc][0]  <= head_bid_kept;
        end else begin
          vc_head[vc] <= head_slot_none;
          bid[vc][0]  <= head_bid_none;
        end
        if (take_head || take_second) begin
          vc_second[vc] <= second_slot_taken;
          bid[vc][1]    <= second_bid_taken;
        end else begin
          vc_second[vc] <= second_slot_none;
          bid[vc][1]    <= second_bid_none;
        end
      end
    end
  end

  // EMPTY AND SLEEP
  // The buffer counts as empty only once the last free pulse and read data have gone, so the
  // port clock can stop with nothing left to update.
  assign empty      = free_mask == '1 && !free_valid && !rdq_valid;
  assign bank_sleep = empty && !clk_en;

  // BANKS
  // The write takes the bank the read leaves idle. Either bank can hold every slot, so the
  // two never collide.
  assign write_row  = slot_row(wr_slot, wr_idx);
  assign read_row   = slot_row(addr_slot, addr_idx);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_read;

    assign bank_read = rd_fire && rd_bank == 1'(bank);
    assign bank_write[bank] = in_valid && wr_bank == 1'(bank);
    assign bank_enable[bank] = bank_read || bank_write[bank];
    assign bank_addr[bank] = bank_write[bank] ? write_row : read_row;

    ck_ram_1rw #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(FLIT_W)
    ) u_ram (
        .clk   (free_clk),
        .clk_on(clk_on),
        .sleep (bank_sleep),
        .enable(bank_enable[bank]),
        .write (bank_write[bank]),
        .addr  (bank_addr[bank]),
        .wdata (in_flit.data),
        .rdata (bank_rdata[bank])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [        SLOTS-1:0] check_seen;
  logic                     check_dup;
  logic [      COUNT_W+4:0] check_used;
  logic [MAX_PKT_FLITS-1:0] check_written  [SLOTS];
  logic                     check_occ_over;

  always_comb begin
    check_occ_over = 32'($countones(~free_mask)) > SLOTS;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (32'(vc_occ[vc]) > SLOTS) check_occ_over = 1'b1;
    end
  end

  // Walk every list so that a slot held twice, or lost, shows up at once.
  always_comb begin
    slot_t walk;
    check_seen = free_mask;
    check_dup  = 1'b0;
    check_used = '0;
    // A packet granted in the cycle before is still on its list.
    if (jn_active && !taken_valid) begin
      check_dup           = check_seen[jn_slot];
      check_seen[jn_slot] = 1'b1;
      check_used          = check_used + 1'b1;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      walk       = vc_head[vc];
      check_used = check_used + (COUNT_W + 5)'(vc_count[vc]);
      for (int step = 0; step < SLOTS; step++) begin
        if (step < 32'(vc_count[vc])) begin
          check_dup        = check_dup || check_seen[walk];
          check_seen[walk] = 1'b1;
          walk             = slot_next[walk];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) check_written[slot] <= '0;
    end else begin
      if (wr_head) check_written[alloc_slot] <= MAX_PKT_FLITS'(1);
      else if (in_valid) check_written[wr_slot][wr_idx] <= 1'b1;
    end
  end

  a_address_copy :
  assert property (@(posedge clk) disable iff (!rst_n) addr_slot == jn_slot && addr_idx == jn_idx);
  a_tail_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    jn_active |-> jn_at_tail == (jn_idx == idx_t'(jn_len)) && jn_port_hot[jn_out_port]);

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_check_second
    a_second_linked :
    assert property (@(posedge clk) disable iff (!rst_n)
      vc_count[vc] > count_t'(1) |-> vc_second[vc] == slot_next[vc_head[vc]]);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_head |-> free_mask != '0);
  a_list_integrity :
  assert property (@(posedge clk) disable iff (!rst_n) !check_dup && check_seen == '1);
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      free_mask
  )) + 32'(check_used) == SLOTS);
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> check_written[jn_slot][jn_idx]);
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, grant.valid, accept}
  ));
  a_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_flit.vc < ck_vc_t'(NUM_VCS));
  a_header_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_flit.head == !arr_active);
  a_tail_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_flit.tail == (wr_idx == idx_t'(wr_len)));
  a_header_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_head |-> !$isunknown(in_hdr));
  a_occupancy_max :
  assert property (@(posedge clk) disable iff (!rst_n) !check_occ_over);
  a_route_class :
  assert property (@(posedge clk) disable iff (!rst_n) wr_head |-> in_route.cls == ck_vc_class(
      in_flit.vc
  ));
  a_length_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_head |-> in_hdr.len <= LEN_W'(MAX_PAYLOAD));
  a_granted_vc_left_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid && taken_valid |-> grant.in_vc != taken_vc);
  a_grant_input_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> !jn_active || rd_tail);
  a_grant_has_bid :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid |-> grant.in_vc < ck_vc_t'(NUM_VCS) && bid[grant.in_vc][grant.second].valid);
  a_grant_class :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> ck_vc_class(
      grant.out_vc
  ) == ck_vc_class(
      grant.in_vc
  ));
  a_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid && grant.second |-> grant.out_port != bid[grant.in_vc][0].route.dor_port
        && !(ck_port_is_link(
      grant.out_port
  ) && bid[grant.in_vc][0].route.adapt_ports[grant.out_port[PORT_W-1:0]]));
  a_no_sleeping_access :
  assert property (@(posedge clk) disable iff (!rst_n) bank_sleep |-> bank_enable == '0);
  a_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(free_valid));
`endif

endmodule
