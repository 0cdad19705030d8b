// Rendezvous transfer table and the round-robin choice among transfers cleared to send DATA.
module ck_inject_xfer
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // ISSUE
    input  logic                            issue_fire,
    input  ck_msg_t                         issue_msg,
    // CTS ACCEPTED
    input  logic                            cts_valid,
    input  logic     [          XFER_W-1:0] cts_entry,
    input  logic     [       TRACKER_W-1:0] cts_tracker,
    // MESSAGE TABLE READ
    output logic     [          XFER_W-1:0] pick_entry,
    input  logic     [       MSG_SEQ_W-1:0] pick_seq,
    input  logic     [           GEN_W-1:0] pick_gen,
    input  logic     [       MSG_LEN_W-2:0] pick_last_byte,
    // CONNECTION RESET
    input  logic     [CFG.xfer_entries-1:0] stop,            // cut no further DATA
    output logic     [CFG.xfer_entries-1:0] active,          // cleared or at the head
    // NEXT DATA PACKET
    output logic                            data_valid,
    output ck_xfer_t                        data_head,
    input  logic                            data_busy,       // head packet's reads under way
    input  logic                            data_done,       // reads of the head's packet issued
    output logic                            idle
);

  localparam int unsigned ENTRIES = CFG.xfer_entries;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  if (ENTRIES != 2 ** ENTRY_W || ENTRIES > 2 ** XFER_W) begin : g_cfg_check
    $error("ck_inject_xfer: xfer_entries must be a power of two up to %0d", 2 ** XFER_W);
  end

  // TRANSFER TABLE
  // The entry index is the row itself, and the sequence number, generation and length are read
  // from the message table, which holds them for as long as the transfer lives.
  typedef struct packed {
    logic [TRACKER_W-1:0]   tracker;
    logic [CONN_W-1:0]      remote_conn;
    ck_xyz_t                dst;
    logic [PKT_IDX_W-1:0]   pkt_idx;      // next packet
    logic [LINE_ADDR_W-1:0] line;         // local line of the next packet
  } row_t;

  row_t   table_q    [ENTRIES];
  entry_t head_idx;
  logic   unused_msg;

  assign unused_msg = ^{issue_msg.host, issue_msg.imm, issue_msg.length, issue_msg.remote_addr,
      issue_msg.seq, issue_msg.gen, issue_msg.last_idx, issue_msg.last_beats,
      pick_last_byte[4:0]};

  assign head_idx = entry_t'(data_head.entry);

  // Each entry is written by one event at a time: issue finds it free, a CTS finds it waiting,
  // and DATA progress belongs to the head alone.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (issue_fire && issue_msg.rdv && issue_msg.entry == XFER_W'(e)) begin
        table_q[e].remote_conn <= issue_msg.remote_conn;
        table_q[e].dst         <= issue_msg.dst;
        table_q[e].pkt_idx     <= '0;
        table_q[e].line        <= issue_msg.local_addr;
      end
      if (cts_valid && cts_entry == XFER_W'(e)) table_q[e].tracker <= cts_tracker;
      if (data_done && head_idx == entry_t'(e)) begin
        table_q[e].pkt_idx <= data_head.pkt_idx + 1'b1;
        table_q[e].line    <= data_head.line + LINE_ADDR_W'(MAX_PAYLOAD);
      end
    end
  end

  // CLEARED TRANSFERS
  // A transfer whose packet was just cut is cleared again from the next cycle, and the pointer
  // has moved past it, so cleared transfers share the reads packet by packet.
  logic   [ENTRIES-1:0] cleared;
  logic   [ENTRIES-1:0] pick_req;
  logic   [ENTRIES-1:0] pick_grant;
  entry_t               pick_idx;
  logic                 pick_any;
  logic                 head_valid;
  logic                 head_stop_q;
  logic                 head_stop;
  logic                 head_drop;
  logic                 requeue;
  logic                 load;

  // A stopped head is dropped unless its reads have started, because an AR once offered must
  // stay until it is taken. Such a head finishes its packet and is not cleared again.
  assign head_stop = head_valid && (head_stop_q || stop[head_idx]);
  assign head_drop = head_stop && !data_busy;
  assign requeue   = data_done && data_head.pkt_idx != data_head.last_idx && !head_stop;
  assign pick_req  = cleared & ~stop;
  assign load      = (!head_valid || data_done || head_drop) && pick_any;

  ck_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .advance    (load),
      .grant      (pick_grant),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if ((cts_valid && cts_entry == XFER_W'(e)) || (requeue && head_idx == entry_t'(e))) begin
          cleared[e] <= 1'b1;
        end else if (stop[e] || (load && pick_grant[e])) begin
          cleared[e] <= 1'b0;
        end
      end
    end
  end

  // HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_stop_q <= 1'b0;
    end else if (load) begin
      head_valid  <= 1'b1;
      head_stop_q <= 1'b0;
    end else begin
      if (data_done || head_drop) head_valid <= 1'b0;
      if (head_stop) head_stop_q <= 1'b1;
    end
  end

  assign pick_entry = XFER_W'(pick_idx);

  always_ff @(posedge clk) begin
    if (load) begin
      data_head.entry       <= XFER_W'(pick_idx);
      data_head.tracker     <= table_q[pick_idx].tracker;
      data_head.seq         <= pick_seq;
      data_head.gen         <= pick_gen;
      data_head.remote_conn <= table_q[pick_idx].remote_conn;
      data_head.dst         <= table_q[pick_idx].dst;
      data_head.pkt_idx     <= table_q[pick_idx].pkt_idx;
      data_head.last_idx    <= pick_last_byte[PKT_IDX_W+7:8];
      data_head.last_beats  <= BEAT_CNT_W'(pick_last_byte[7:5]) + 1'b1;
      data_head.line        <= table_q[pick_idx].line;
    end
  end

  assign data_valid = head_valid && !head_drop;

  always_comb begin
    active = cleared;
    if (head_valid) active[head_idx] = 1'b1;
  end

  assign idle = cleared == '0 && !head_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) data_done |-> data_valid);
  a_cts_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cts_valid |-> !active[entry_t'(cts_entry)] && 32'(cts_entry) < ENTRIES);
  a_head_not_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> !cleared[head_idx]);
  a_busy_kept :
  assert property (@(posedge clk) disable iff (!rst_n) data_busy |-> head_valid);
`endif

endmodule
