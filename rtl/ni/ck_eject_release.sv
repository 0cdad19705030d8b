// Release of tracker entries in sequence per connection, with their completions and ACKs.
module ck_eject_release
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    // CONNECTION STATE
    input logic [CFG.recv_conns-1:0] check,
    input logic [CFG.recv_conns-1:0] nonempty,
    input logic [CFG.recv_conns-1:0] timeout,
    input logic [CFG.recv_conns-1:0] late,  // a write response of the head came after its timeout
    input logic [CFG.recv_conns-1:0][TRACKER_W-1:0] head,
    input logic hold_off,  // a connection reset waits
    // HEADER STAGES
    input logic h0_valid,
    input logic [CONN_W-1:0] h0_conn,
    input logic h1_valid,
    input logic [CONN_W-1:0] h1_conn,
    input logic ram_busy,
    // TRACKER LOOKUP
    output logic [TRACKER_W-1:0] look_entry,
    input logic look_done,
    input logic look_gap,
    input logic look_read_err,
    input logic look_write_err,
    input logic look_closed,  // incomplete at a reset of its connection
    // TRACKER RAM
    output logic read_valid,
    output logic [TRACKER_W-1:0] read_entry,
    input logic [MSG_SEQ_W-1:0] ram_seq,
    input logic [GEN_W-1:0] ram_gen,
    input ck_xyz_t ram_src,
    input logic [CONN_W-1:0] ram_remote_conn,
    input logic [MSG_SEQ_W-1:0] ram_gap_seq,
    input logic [MSG_LEN_W-1:0] ram_total,
    input logic [IMM_W-1:0] ram_imm,
    // DECISION
    output logic pick_none,  // nothing to release
    output logic [CONN_W-1:0] pick_conn,
    // COMMIT
    output logic commit_valid,
    output logic [CONN_W-1:0] commit_conn,
    output logic [TRACKER_W-1:0] commit_entry,
    output logic commit_remove,
    output logic commit_gap,
    output logic commit_done,
    output logic commit_timeout,
    // ACK
    output logic ack_valid,
    output ck_resp_t ack,
    input logic ack_space,
    // RECEIVE COMPLETIONS
    output logic rcpl_valid,
    input logic rcpl_ready,
    output ck_cpl_t rcpl,
    output logic rcpl_empty
);

  localparam int unsigned NCONN = CFG.recv_conns;
  localparam int unsigned CPL_DEPTH = 2;

  typedef logic [TRACKER_W-1:0] idx_t;
  typedef logic [CONN_W-1:0] conn_t;

  typedef enum logic [2:0] {
    REL_NONE    = 3'd0,
    REL_WAIT    = 3'd1,
    REL_GAP     = 3'd2,
    REL_DONE    = 3'd3,
    REL_TIMEOUT = 3'd4,
    REL_FLUSH   = 3'd5
  } release_e;

  logic                  r1_valid_q;
  (* fsm_encoding = "none" *)
  release_e              r1_kind_q;
  conn_t                 r1_conn_q;
  idx_t                  r1_entry_q;

  logic                  rcpl_push;
  logic     [       1:0] rcpl_count;
  ck_cpl_t               rcpl_in;
  logic                  rcpl_in_ready;

  // RELEASE PICK
  // The round-robin choice among connections to check is registered, so the release decision
  // starts from flops. One release is in flight at a time: a decision in one cycle, its commit in
  // the next. A connection waiting for completion or response space keeps its check bit and is
  // passed over until there is room, so it never holds up headers or other connections. A
  // closed or timed-out head leaves without waiting for its writes, and the tracker holds its
  // entry until they are back.
  logic     [ NCONN-1:0] arb_grant;
  logic     [CONN_W-1:0] arb_conn;
  logic                  arb_any;
  logic                  pick_load;
  logic                  pick_any;
  logic                  r0_en;
  release_e              r0_kind;
  logic                  r0_busy;
  logic                  r0_ram_free;
  logic                  r0_cpl_space;
  logic                  r0_resp_space;
  idx_t                  r0_entry;

  assign r0_en = !r1_valid_q && !hold_off && pick_any;
  assign pick_load = !pick_any || r0_en;

  ck_rr_arb #(
      .N(NCONN)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (check),
      .advance    (pick_load),
      .grant      (arb_grant),
      .grant_idx  (arb_conn),
      .grant_valid(arb_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_any  <= 1'b0;
      pick_conn <= '0;
    end else if (pick_load) begin
      pick_any  <= arb_any;
      pick_conn <= arb_conn;
    end
  end

  assign r0_entry = head[pick_conn];
  assign r0_busy = (h0_valid && h0_conn == pick_conn) || (h1_valid && h1_conn == pick_conn);
  assign r0_ram_free = !ram_busy;
  assign r0_cpl_space = rcpl_in_ready;
  assign r0_resp_space = ack_space;
  assign look_entry = r1_valid_q ? r1_entry_q : r0_entry;

  always_comb begin
    r0_kind = REL_NONE;
    if (!nonempty[pick_conn]) begin
      r0_kind = REL_NONE;
    end else if (look_gap) begin
      r0_kind = r0_cpl_space && r0_ram_free ? REL_GAP : REL_WAIT;
    end else if (look_closed) begin
      r0_kind = r0_busy ? REL_WAIT : REL_FLUSH;
    end else if (look_done && !late[pick_conn]) begin
      r0_kind = r0_cpl_space && r0_resp_space && r0_ram_free ? REL_DONE : REL_WAIT;
    end else if (timeout[pick_conn]) begin
      if (r0_busy || !r0_cpl_space || !r0_ram_free) r0_kind = REL_WAIT;
      else r0_kind = REL_TIMEOUT;
    end
  end

  assign pick_none  = r0_en && r0_kind == REL_NONE;
  assign read_valid = r0_en && r0_kind inside {REL_GAP, REL_DONE, REL_TIMEOUT};
  assign read_entry = r0_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_kind_q  <= REL_NONE;
      r1_conn_q  <= '0;
      r1_entry_q <= '0;
    end else begin
      r1_valid_q <= r0_en && !(r0_kind inside {REL_NONE, REL_WAIT});
      if (r0_en) begin
        r1_kind_q  <= r0_kind;
        r1_conn_q  <= pick_conn;
        r1_entry_q <= r0_entry;
      end
    end
  end

  // RELEASE COMMIT
  ck_status_e r1_status;

  assign commit_valid   = r1_valid_q;
  assign commit_conn    = r1_conn_q;
  assign commit_entry   = r1_entry_q;
  assign commit_remove  = r1_valid_q && r1_kind_q inside {REL_DONE, REL_TIMEOUT, REL_FLUSH};
  assign commit_gap     = r1_valid_q && r1_kind_q == REL_GAP;
  assign commit_done    = r1_valid_q && r1_kind_q == REL_DONE;
  assign commit_timeout = r1_valid_q && r1_kind_q == REL_TIMEOUT;

  always_comb begin
    if (look_write_err) r1_status = ST_WRITE_ERR;
    else if (look_read_err) r1_status = ST_READ_ERR;
    else r1_status = ST_OK;
  end

  always_comb begin
    rcpl_push      = r1_valid_q && r1_kind_q inside {REL_GAP, REL_DONE, REL_TIMEOUT};
    rcpl_in        = '0;
    rcpl_in.recv   = 1'b1;
    rcpl_in.conn   = r1_conn_q;
    rcpl_in.seq    = ram_seq;
    rcpl_in.length = ram_total;
    rcpl_in.imm    = ram_imm;
    unique case (r1_kind_q)
      REL_GAP: begin
        rcpl_in.status = ST_SEQ_GAP;
        rcpl_in.seq    = ram_gap_seq;
        rcpl_in.length = '0;
        rcpl_in.imm    = '0;
      end
      REL_TIMEOUT: rcpl_in.status = ST_TIMEOUT;
      default:     rcpl_in.status = r1_status;
    endcase
  end

  // The ACK goes to the message's own sender with its own generation. After a connection reset
  // the table may already hold another sender or generation, and an old message's ACK must not
  // match a new message of the same number.
  always_comb begin
    ack        = '0;
    ack.ptype  = PT_ACK;
    ack.dst    = ram_src;
    ack.conn   = ram_remote_conn;
    ack.gen    = ram_gen;
    ack.seq    = ram_seq;
    ack.status = r1_status;
  end

  assign ack_valid = commit_done;

  ck_fifo #(
      .data_t(ck_cpl_t),
      .DEPTH (CPL_DEPTH)
  ) u_rcpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rcpl_push),
      .in_ready (rcpl_in_ready),
      .in_data  (rcpl_in),
      .out_valid(rcpl_valid),
      .out_ready(rcpl_ready),
      .out_data (rcpl),
      .count    (rcpl_count)
  );

  assign rcpl_empty = rcpl_count == '0;

  logic unused_bits;

  assign unused_bits = ^arb_grant;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rcpl_push :
  assert property (@(posedge clk) disable iff (!rst_n) rcpl_push |-> rcpl_in_ready);
  a_closed_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && r1_kind_q inside {REL_DONE, REL_TIMEOUT} |-> !look_closed);
  a_closed_no_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> !look_closed);
  a_release_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid_q |-> nonempty[r1_conn_q]);
  a_late_timed_out :
  assert property (@(posedge clk) disable iff (!rst_n) (late & ~timeout) == '0);
`endif

endmodule
