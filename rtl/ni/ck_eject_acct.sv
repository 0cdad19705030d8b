// Accounting stage of request packets: write address, byte count and the DATA entry check.
module ck_eject_acct
  import ck_pkg::*;
#(
    localparam int unsigned BLOCK_W = MSG_LEN_W - 8  // 256-byte blocks of a message, 1 to 4096
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // HEADER DECISION
    input  logic                 load,
    input  logic                 load_write,
    input  logic                 load_alloc,
    input  logic                 load_data,
    input  logic                 load_head,       // packet of the connection's head entry
    input  logic [    LEN_W-1:0] load_len,
    input  logic [   ADDR_W-1:0] load_base,
    input  logic [MSG_LEN_W-1:0] load_total,
    input  logic [ OFFSET_W-1:0] load_offset,
    input  logic [    GEN_W-1:0] load_gen,
    input  logic [MSG_SEQ_W-1:0] load_seq,
    input  logic [   CONN_W-1:0] load_conn,
    input  logic [TRACKER_W-1:0] alloc_entry,
    input  logic [TRACKER_W-1:0] data_entry,
    input  logic [TRACKER_W-1:0] tail_entry,
    input  logic [MSG_LEN_W-1:0] tail_accounted,
    // TRACKER ENTRY READ IN THE HEADER CYCLE
    input  logic [   ADDR_W-1:0] ram_base,
    input  logic [MSG_LEN_W-1:0] ram_total,
    input  logic [   CONN_W-1:0] ram_conn,
    input  logic [    GEN_W-1:0] ram_gen,
    input  logic [MSG_SEQ_W-1:0] ram_seq,
    input  logic [  BLOCK_W-2:0] ram_last_block,
    input  logic [    LEN_W-1:0] ram_last_len,
    input  logic [  BLOCK_W-1:0] ram_left,
    // CONNECTION STATE
    input  logic                 expired,         // the stage's connection has a timed-out head
    // STAGE
    output logic                 valid,
    output logic                 write,
    output logic                 data,
    output logic [TRACKER_W-1:0] entry,
    output logic [   CONN_W-1:0] conn,
    output logic [MSG_LEN_W-1:0] accounted,
    output logic [   ADDR_W-1:0] addr,
    output logic [    LEN_W-1:0] len,
    output logic [    LEN_W-1:0] first_beats,
    output logic [          8:0] bytes,
    output logic                 last,
    output logic                 complete,
    output logic [          1:0] bursts,
    output logic                 data_ok,
    output logic                 late,            // dropped, its message has timed out
    output logic                 data_written,    // a DATA block count to write back
    output logic                 restart          // the head message's timer restarts
);

  logic                 h1_valid_q;
  logic                 h1_write_q;
  logic                 h1_first_q;
  logic                 h1_head_q;
  logic [TRACKER_W-1:0] h1_entry_q;
  logic [   CONN_W-1:0] h1_conn_q;
  logic [ OFFSET_W-1:0] h1_offset_q;
  logic [    LEN_W-1:0] h1_len_q;
  logic [   ADDR_W-1:0] h1_base_q;
  logic [MSG_LEN_W-1:0] h1_total_q;
  logic [MSG_LEN_W-1:0] h1_accounted_q;
  logic                 h1_data_q;
  logic [    GEN_W-1:0] h1_gen_q;
  logic [MSG_SEQ_W-1:0] h1_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid_q     <= 1'b0;
      h1_write_q     <= 1'b0;
      h1_first_q     <= 1'b0;
      h1_head_q      <= 1'b0;
      h1_entry_q     <= '0;
      h1_conn_q      <= '0;
      h1_offset_q    <= '0;
      h1_len_q       <= '0;
      h1_base_q      <= '0;
      h1_total_q     <= '0;
      h1_accounted_q <= '0;
      h1_data_q      <= 1'b0;
      h1_gen_q       <= '0;
      h1_seq_q       <= '0;
    end else begin
      h1_valid_q <= load;
      if (load) begin
        h1_write_q <= load_write;
        h1_first_q <= load_alloc;
        h1_head_q  <= load_head;
        h1_data_q  <= load_data;
        h1_conn_q  <= load_conn;
        h1_len_q   <= load_len;
        h1_base_q  <= load_base;
        h1_total_q <= load_total;
        h1_gen_q   <= load_gen;
        h1_seq_q   <= load_seq;
        if (load_alloc) begin
          h1_entry_q     <= alloc_entry;
          h1_offset_q    <= '0;
          h1_accounted_q <= '0;
        end else if (load_data) begin
          h1_entry_q     <= data_entry;
          h1_offset_q    <= load_offset;
          h1_accounted_q <= '0;
        end else begin
          h1_entry_q     <= tail_entry;
          h1_offset_q    <= load_offset;
          h1_accounted_q <= tail_accounted;
        end
      end
    end
  end

  // PACKET ACCOUNTING
  // Bases are 32-byte aligned, so address bits 4:0 are taken as zero. An RTS carries no payload,
  // so its accounting only writes the entry.
  logic [   ADDR_W-1:0] h1_base;
  logic [MSG_LEN_W-1:0] h1_remaining;
  logic [          8:0] h1_span;
  logic [          7:0] h1_to_boundary;
  logic [  BLOCK_W-2:0] h1_block;
  logic [MSG_LEN_W-1:0] total;
  logic                 unused_base;

  assign h1_base = h1_first_q ? h1_base_q : ram_base;
  assign total = h1_first_q ? h1_total_q : ram_total;
  assign addr = {h1_base[ADDR_W-1:5], 5'd0} + ADDR_W'(h1_offset_q);
  assign h1_remaining = total - MSG_LEN_W'(h1_offset_q);
  assign h1_span = {h1_len_q, 5'd0};
  assign last = h1_remaining <= MSG_LEN_W'(h1_span);
  assign bytes = last ? h1_remaining[8:0] : h1_span;
  assign h1_to_boundary = 8'd128 - {1'b0, addr[11:5]};
  assign first_beats = 8'(h1_len_q) <= h1_to_boundary ? h1_len_q : LEN_W'(h1_to_boundary);
  assign unused_base = ^h1_base[4:0];

  // DATA CHECK
  // The entry must still hold this connection's message of this generation and sequence, and
  // the packet must be one whole 256-byte block of it. Each block is then counted once, so the
  // byte count is kept as a count of blocks, and no adder sits between the RAM and its write.
  assign h1_block = h1_offset_q[OFFSET_W-1:8];
  assign data_ok = ram_conn == h1_conn_q && ram_gen == h1_gen_q
      && ram_seq == h1_seq_q && h1_offset_q[7:0] == '0
      && h1_block <= ram_last_block
      && h1_len_q == (h1_block == ram_last_block ? ram_last_len : LEN_W'(MAX_PAYLOAD));
  // A packet of a head that has timed out is dropped here, because the header checks do not
  // look at the timeout.
  assign late = h1_valid_q && h1_write_q && h1_head_q && !h1_first_q && expired;
  assign write = h1_write_q && (!h1_data_q || data_ok) && !late;
  assign complete = h1_data_q ? ram_left == BLOCK_W'(1) : last;
  assign data_written = h1_valid_q && h1_data_q && data_ok && !late;
  assign restart = h1_head_q && (data_written || (h1_valid_q && write && !h1_data_q && !h1_first_q));
  assign bursts = first_beats < h1_len_q ? 2'd2 : 2'd1;

  assign valid = h1_valid_q;
  assign data = h1_data_q;
  assign entry = h1_entry_q;
  assign conn = h1_conn_q;
  assign accounted = h1_accounted_q;
  assign len = h1_len_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !(load_alloc && load_data));
  a_data_writes_nothing_new :
  assert property (@(posedge clk) disable iff (!rst_n) h1_valid_q && h1_data_q |-> !h1_first_q);
  a_next_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    h1_valid_q && write && !h1_first_q |-> MSG_LEN_W'(h1_offset_q) < total);
`endif

endmodule
