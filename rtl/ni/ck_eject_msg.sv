// Request headers of the ejection side: connection checks, tracker lists, rendezvous, release.
module ck_eject_msg
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG    = CK_CFG_DEFAULT,
    localparam int unsigned HOLD_W = $clog2(CFG.eject_credits + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  ck_ni_cfg_t                                  ni_cfg,
    input  ck_rconn_t  [CFG.recv_conns-1:0]             rconn,
    input  logic                                        rconn_reset,
    input  logic       [        CONN_W-1:0]             rconn_reset_idx,
    // REQUEST HEADERS
    input  logic                                        hdr_valid,
    output logic                                        hdr_ready,
    input  ck_flit_t                                    hdr_flit,
    input  logic                                        hdr_host,
    output logic       [     NUM_HOSTS-1:0][HOLD_W-1:0] req_hold,
    // PACKETS TO THE WRITE PATH
    output logic                                        pkt_valid,
    input  logic                                        pkt_ready,
    output logic                                        pkt_write,
    output logic       [     TRACKER_W-1:0]             pkt_entry,
    output logic       [        CONN_W-1:0]             pkt_conn,
    output logic       [        ADDR_W-1:0]             pkt_addr,
    output logic       [         LEN_W-1:0]             pkt_len,
    output logic       [         LEN_W-1:0]             pkt_first_beats,
    output logic       [               8:0]             pkt_bytes,
    // WRITE PATH UPDATES
    input  logic                                        poison_valid,
    input  logic       [     TRACKER_W-1:0]             poison_entry,
    input  logic                                        b_valid,
    input  logic       [     TRACKER_W-1:0]             b_entry,
    input  logic       [        CONN_W-1:0]             b_conn,
    input  logic                                        b_error,
    // RESPONSES TO SEND
    output logic                                        resp_valid,
    input  logic                                        resp_ready,
    output ck_resp_t                                    resp,
    // RECEIVE COMPLETIONS
    output logic                                        rcpl_valid,
    input  logic                                        rcpl_ready,
    output ck_cpl_t                                     rcpl,
    // EVENTS
    output logic                                        evt_drop,
    output logic                                        evt_nack,
    output logic                                        evt_seq_gap,
    output logic                                        evt_timeout,
    output logic                                        evt_rts,
    output logic                                        evt_data_drop,
    output logic                                        idle
);

  localparam int unsigned NCONN = CFG.recv_conns;
  localparam int unsigned ENTRIES = CFG.tracker_entries;
  localparam int unsigned IDX_W = TRACKER_W;
  localparam int unsigned TIME_W = 25;  // one bit above the timeout register
  localparam int unsigned RAM_W = 256;
  localparam int unsigned ACK_SLOTS = 4;
  localparam int unsigned RESERVED = NUM_HOSTS * CFG.eject_credits;  // one per request credit
  localparam int unsigned RESP_DEPTH = RESERVED + ACK_SLOTS;
  localparam int unsigned RESP_CNT_W = $clog2(RESP_DEPTH + 1);
  localparam int unsigned ACK_CNT_W = $clog2(ACK_SLOTS + 1);
  localparam int unsigned CPL_DEPTH = 2;
  localparam int unsigned BLOCK_W = MSG_LEN_W - 8;  // 256-byte blocks of a message, 1 to 4096

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CONN_W-1:0] conn_t;

  // Message fields kept in the tracker RAM, written at allocation. A rendezvous entry also
  // counts down its blocks still to come, written back by each DATA packet accepted.
  typedef struct packed {
    logic [RAM_W-173:0]   rsvd;
    logic [BLOCK_W-1:0]   left;        // DATA blocks not yet received
    logic [BLOCK_W-2:0]   last_block;  // index of the message's last block
    logic [LEN_W-1:0]     last_len;    // payload flits of the last block
    logic [GEN_W-1:0]     gen;
    logic [CONN_W-1:0]    conn;
    logic [MSG_SEQ_W-1:0] gap_seq;     // first missing sequence number
    logic [IMM_W-1:0]     imm;
    logic [MSG_LEN_W-1:0] total;
    logic [ADDR_W-1:0]    base;
    logic [MSG_SEQ_W-1:0] seq;
  } ram_entry_t;

  // A CTS or NACK holds the request credit of the output its request came from until it leaves.
  typedef struct packed {
    logic     hold;
    logic     host;
    ck_resp_t resp;
  } resp_slot_t;

  typedef enum logic [2:0] {
    ACT_DROP  = 3'd0,
    ACT_ALLOC = 3'd1,
    ACT_NACK  = 3'd2,
    ACT_NEXT  = 3'd3,
    ACT_DATA  = 3'd4
  } action_e;

  typedef enum logic [2:0] {
    REL_NONE    = 3'd0,
    REL_WAIT    = 3'd1,
    REL_GAP     = 3'd2,
    REL_DONE    = 3'd3,
    REL_TIMEOUT = 3'd4,
    REL_FLUSH   = 3'd5
  } release_e;

  // CONNECTION STATE
  logic       [     NCONN-1:0][MSG_SEQ_W-1:0] expected_q;  // next message sequence number
  logic       [     NCONN-1:0]                open_q;  // newest message still takes packets
  logic       [     NCONN-1:0]                refused_q;  // newest message was answered by a NACK
  logic       [     NCONN-1:0][MSG_LEN_W-1:0] accounted_q;  // bytes of the newest message
  idx_t       [     NCONN-1:0]                head_q;
  idx_t       [     NCONN-1:0]                tail_q;
  logic       [     NCONN-1:0]                nonempty_q;
  logic       [     NCONN-1:0]                check_q;  // head may be ready for release
  logic       [     NCONN-1:0][   TIME_W-1:0] since_q;  // head start time
  logic       [     NCONN-1:0]                timeout_q;  // head timed out
  logic       [     NCONN-1:0]                flush_q;  // entries from before a reset remain
  idx_t       [     NCONN-1:0]                flush_tail_q;  // last of them

  logic       [    TIME_W-1:0]                now_q;

  // TRACKER
  logic                                       free_avail;
  idx_t                                       free_idx;
  logic       [       IDX_W:0]                free_count;
  logic                                       alloc_valid;
  logic                                       alloc_gap;
  logic                                       link_valid;
  idx_t                                       link_from;
  logic                                       acc_valid;
  idx_t                                       acc_entry;
  logic                                       acc_last;
  logic       [           1:0]                acc_bursts;
  logic                                       gap_clear;
  logic                                       free_valid;
  idx_t                                       free_entry;
  idx_t                                       look_entry;
  logic                                       look_done;
  logic                                       look_gap;
  logic                                       look_idle;
  logic                                       look_read_err;
  logic                                       look_write_err;
  idx_t                                       look_next;
  idx_t                                       scan_entry;
  logic                                       scan_done;
  idx_t                                       data_entry;
  logic                                       data_open;

  logic                                       ram_enable;
  logic                                       ram_write;
  idx_t                                       ram_addr;
  ram_entry_t                                 ram_wdata;
  ram_entry_t                                 ram_rdata;

  // HEADER STAGE
  // The header stage waits for the previous packet's accounting, because its checks read the
  // connection state and the DATA byte count that the accounting writes.
  logic                                       h0_valid_q;
  ck_hdr_t                                    h0_hdr_q;
  logic                                       h0_poison_q;
  logic                                       h0_host_q;
  logic                                       h0_go;
  action_e                                    h0_action;
  conn_t                                      h0_conn;
  logic                                       h0_conn_ok;
  logic                                       h0_len_ok;
  logic                                       h0_total_ok;
  logic       [ MSG_SEQ_W-1:0]                h0_seq_diff;
  logic                                       h0_gap;
  logic                                       h0_ram;
  ck_rconn_t                                  h0_rconn;
  logic                                       h0_first;
  logic                                       h0_rts;
  logic                                       h0_resp;
  logic       [ MSG_LEN_W-1:0]                h0_total_less_one;
  logic       [   BLOCK_W-2:0]                h0_last_block;

  logic                                       h1_valid_q;
  logic                                       h1_write_q;
  logic                                       h1_first_q;
  logic                                       h1_head_q;  // packet of the connection's head entry
  idx_t                                       h1_entry_q;
  conn_t                                      h1_conn_q;
  logic       [  OFFSET_W-1:0]                h1_offset_q;
  logic       [     LEN_W-1:0]                h1_len_q;
  logic       [    ADDR_W-1:0]                h1_base_q;
  logic       [ MSG_LEN_W-1:0]                h1_total_q;
  logic       [ MSG_LEN_W-1:0]                h1_accounted_q;
  logic                                       h1_data_q;
  logic       [     GEN_W-1:0]                h1_gen_q;
  logic       [ MSG_SEQ_W-1:0]                h1_seq_q;

  logic                                       r1_valid_q;
  release_e                                   r1_kind_q;
  conn_t                                      r1_conn_q;
  idx_t                                       r1_entry_q;

  logic                                       reset_pending_q;
  conn_t                                      reset_idx_q;
  logic                                       reset_apply;

  logic                                       resp_push;
  ck_resp_t                                   resp_in;
  logic                                       resp_in_ready;
  logic       [RESP_CNT_W-1:0]                resp_count;
  resp_slot_t                                 resp_slot_in;
  resp_slot_t                                 resp_slot_out;
  logic                                       resp_pop;
  logic       [ NUM_HOSTS-1:0][   HOLD_W-1:0] resp_held_q;  // CTS and NACK queued per output
  logic       [ ACK_CNT_W-1:0]                ack_count_q;
  logic                                       rcpl_push;
  logic       [           1:0]                rcpl_count;
  ck_cpl_t                                    rcpl_in;
  logic                                       rcpl_in_ready;

  assign h0_conn = h0_hdr_q.conn;
  assign h0_rconn = 32'(h0_conn) < NCONN ? rconn[h0_conn] : '0;

  assign h0_conn_ok = 32'(h0_conn) < NCONN && h0_rconn.enable && !h0_poison_q
      && h0_rconn.src == h0_hdr_q.route.src && h0_rconn.gen == h0_hdr_q.gen;
  assign h0_rts = h0_hdr_q.route.ptype == PT_RTS;
  assign h0_first = h0_hdr_q.route.ptype == PT_EAGER_FIRST || h0_rts;
  assign h0_len_ok = h0_rts ? h0_hdr_q.route.len == '0
      : h0_hdr_q.route.len != '0 && h0_hdr_q.route.len <= LEN_W'(MAX_PAYLOAD);
  assign data_entry = h0_hdr_q.msg.data.tracker;
  assign h0_total_less_one = h0_hdr_q.msg.first.total - 1'b1;
  assign h0_last_block = h0_total_less_one[MSG_LEN_W-2:8];
  assign h0_total_ok = h0_hdr_q.msg.first.total != '0
      && h0_hdr_q.msg.first.total <= MSG_LEN_W'(MAX_MSG_BYTES);
  assign h0_seq_diff = h0_hdr_q.seq - expected_q[h0_conn];
  assign h0_gap = h0_seq_diff != '0;

  always_comb begin
    h0_action = ACT_DROP;
    if (h0_conn_ok && h0_len_ok) begin
      if (h0_first) begin
        if (!h0_total_ok || h0_seq_diff[MSG_SEQ_W-1]) h0_action = ACT_DROP;
        else if (free_avail) h0_action = ACT_ALLOC;
        else h0_action = ACT_NACK;
      end else if (h0_hdr_q.route.ptype == PT_EAGER_NEXT) begin
        if (open_q[h0_conn] && h0_hdr_q.seq == expected_q[h0_conn] - 1'b1
            && {1'b0, h0_hdr_q.msg.data.offset} == accounted_q[h0_conn]) begin
          h0_action = ACT_NEXT;
        end
      end else if (h0_hdr_q.route.ptype == PT_DATA) begin
        if (data_open) h0_action = ACT_DATA;
      end
    end
  end

  // A NACK or CTS always finds room, because the response queue keeps a slot for every request
  // credit of the host outputs. The ACK of a release in its commit cycle takes the queue's
  // input, so the header waits that one cycle.
  assign h0_resp = h0_action == ACT_NACK || (h0_action == ACT_ALLOC && h0_rts);
  assign h0_go = h0_valid_q && !h1_valid_q && pkt_ready && !reset_pending_q
      && !(r1_valid_q && r1_conn_q == h0_conn)
      && !(h0_resp && r1_valid_q && r1_kind_q == REL_DONE);
  assign h0_ram = h0_go && (h0_action inside {ACT_ALLOC, ACT_NEXT, ACT_DATA});

  // A header is taken only into an empty stage, so the host outputs never wait on the checks
  // combinationally. The stage still takes one header every two cycles.
  assign hdr_ready = !h0_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h0_valid_q  <= 1'b0;
      h0_hdr_q    <= '0;
      h0_poison_q <= 1'b0;
      h0_host_q   <= 1'b0;
    end else if (hdr_ready) begin
      h0_valid_q <= hdr_valid;
      if (hdr_valid) begin
        h0_hdr_q    <= ck_hdr_t'(hdr_flit.data[$bits(ck_hdr_t)-1:0]);
        h0_poison_q <= hdr_flit.poison;
        h0_host_q   <= hdr_host;
      end
    end else if (h0_go) begin
      h0_valid_q <= 1'b0;
    end
  end

  assign alloc_valid = h0_go && h0_action == ACT_ALLOC;
  assign alloc_gap   = h0_gap;
  assign link_valid  = alloc_valid && nonempty_q[h0_conn];
  assign link_from   = tail_q[h0_conn];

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
      h1_valid_q <= h0_go;
      if (h0_go) begin
        h1_write_q <= h0_action inside {ACT_ALLOC, ACT_NEXT, ACT_DATA} && !h0_rts;
        h1_first_q <= h0_action == ACT_ALLOC;
        h1_head_q  <= nonempty_q[h0_conn]
            && head_q[h0_conn] == (h0_action == ACT_DATA ? data_entry : tail_q[h0_conn]);
        h1_data_q <= h0_action == ACT_DATA;
        h1_conn_q <= h0_conn;
        h1_len_q <= h0_hdr_q.route.len;
        h1_base_q <= h0_hdr_q.msg.first.addr;
        h1_total_q <= h0_hdr_q.msg.first.total;
        h1_gen_q <= h0_hdr_q.gen;
        h1_seq_q <= h0_hdr_q.seq;
        unique case (h0_action)
          ACT_ALLOC: begin
            h1_entry_q     <= free_idx;
            h1_offset_q    <= '0;
            h1_accounted_q <= '0;
          end
          ACT_DATA: begin
            h1_entry_q     <= data_entry;
            h1_offset_q    <= h0_hdr_q.msg.data.offset;
            h1_accounted_q <= '0;
          end
          default: begin
            h1_entry_q     <= tail_q[h0_conn];
            h1_offset_q    <= h0_hdr_q.msg.data.offset;
            h1_accounted_q <= accounted_q[h0_conn];
          end
        endcase
      end
    end
  end

  // PACKET ACCOUNTING
  // Bases are 32-byte aligned, so address bits 4:0 are taken as zero. An RTS carries no payload,
  // so its accounting only writes the entry.
  logic [   ADDR_W-1:0] h1_base;
  logic [MSG_LEN_W-1:0] h1_total;
  logic [   ADDR_W-1:0] h1_addr;
  logic [MSG_LEN_W-1:0] h1_remaining;
  logic [          8:0] h1_span;
  logic                 h1_last;
  logic [          8:0] h1_bytes;
  logic [          7:0] h1_to_boundary;
  logic [    LEN_W-1:0] h1_first_beats;
  logic                 h1_data_ok;
  logic [  BLOCK_W-2:0] h1_block;
  logic                 h1_complete;
  logic                 h1_write;
  logic                 h1_wb;
  logic                 h1_restart;

  assign h1_base = h1_first_q ? h1_base_q : ram_rdata.base;
  assign h1_total = h1_first_q ? h1_total_q : ram_rdata.total;
  assign h1_addr = {h1_base[ADDR_W-1:5], 5'd0} + ADDR_W'(h1_offset_q);
  assign h1_remaining = h1_total - MSG_LEN_W'(h1_offset_q);
  assign h1_span = {h1_len_q, 5'd0};
  assign h1_last = h1_remaining <= MSG_LEN_W'(h1_span);
  assign h1_bytes = h1_last ? h1_remaining[8:0] : h1_span;
  assign h1_to_boundary = 8'd128 - {1'b0, h1_addr[11:5]};
  assign h1_first_beats = 8'(h1_len_q) <= h1_to_boundary ? h1_len_q : LEN_W'(h1_to_boundary);

  // DATA CHECK
  // The entry must still hold this connection's message of this generation and sequence, and
  // the packet must be one whole 256-byte block of it. Each block is then counted once, so the
  // byte count is kept as a count of blocks, and no adder sits between the RAM and its write.
  assign h1_block = h1_offset_q[OFFSET_W-1:8];
  assign h1_data_ok = ram_rdata.conn == h1_conn_q && ram_rdata.gen == h1_gen_q
      && ram_rdata.seq == h1_seq_q && h1_offset_q[7:0] == '0
      && h1_block <= ram_rdata.last_block
      && h1_len_q == (h1_block == ram_rdata.last_block ? ram_rdata.last_len : LEN_W'(MAX_PAYLOAD));
  assign h1_write = h1_write_q && (!h1_data_q || h1_data_ok);
  assign h1_complete = h1_data_q ? ram_rdata.left == BLOCK_W'(1) : h1_last;
  assign h1_wb = h1_valid_q && h1_data_q && h1_data_ok;
  assign h1_restart = h1_head_q && (h1_wb || (acc_valid && !h1_data_q && !h1_first_q));

  assign pkt_valid = h1_valid_q;
  assign pkt_write = h1_write;
  assign pkt_entry = h1_entry_q;
  assign pkt_conn = h1_conn_q;
  assign pkt_addr = h1_addr;
  assign pkt_len = h1_len_q;
  assign pkt_first_beats = h1_first_beats;
  assign pkt_bytes = h1_bytes;

  assign acc_valid = h1_valid_q && h1_write;
  assign acc_entry = h1_entry_q;
  assign acc_last = h1_complete;
  assign acc_bursts = h1_first_beats < h1_len_q ? 2'd2 : 2'd1;

  // RELEASE PICK
  // The round-robin choice among connections to check is registered, so the release decision
  // starts from flops. One release is in flight at a time: a decision in one cycle, its commit in
  // the next. A connection waiting for completion or response space keeps its check bit and is
  // passed over until there is room, so it never holds up headers or other connections.
  logic     [ NCONN-1:0] arb_grant;
  logic     [CONN_W-1:0] arb_conn;
  logic                  arb_any;
  logic                  pick_load;
  logic                  pick_any;
  conn_t                 pick_conn;
  logic                  r0_en;
  release_e              r0_kind;
  logic                  r0_busy;
  logic                  r0_ram_free;
  logic                  r0_cpl_space;
  logic                  r0_resp_space;
  idx_t                  r0_entry;

  assign r0_en = !r1_valid_q && !reset_pending_q && pick_any;
  assign pick_load = !pick_any || r0_en;

  ck_rr_arb #(
      .N(NCONN)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (check_q),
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

  assign r0_entry = head_q[pick_conn];
  assign r0_busy = (h0_valid_q && h0_conn == pick_conn) || (h1_valid_q && h1_conn_q == pick_conn);
  assign r0_ram_free = !h0_ram && !h1_wb;
  assign r0_cpl_space = rcpl_in_ready;
  assign r0_resp_space = ack_count_q < ACK_CNT_W'(ACK_SLOTS);
  assign look_entry = r1_valid_q ? r1_entry_q : r0_entry;

  always_comb begin
    r0_kind = REL_NONE;
    if (!nonempty_q[pick_conn]) begin
      r0_kind = REL_NONE;
    end else if (look_gap) begin
      r0_kind = r0_cpl_space && r0_ram_free ? REL_GAP : REL_WAIT;
    end else if (look_done) begin
      r0_kind = r0_cpl_space && r0_resp_space && r0_ram_free ? REL_DONE : REL_WAIT;
    end else if (flush_q[pick_conn]) begin
      if (!look_idle) r0_kind = REL_NONE;
      else r0_kind = r0_busy ? REL_WAIT : REL_FLUSH;
    end else if (timeout_q[pick_conn]) begin
      if (!look_idle) r0_kind = REL_NONE;
      else if (r0_busy || !r0_cpl_space || !r0_ram_free) r0_kind = REL_WAIT;
      else r0_kind = REL_TIMEOUT;
    end
  end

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
  logic       r1_remove;
  logic       r1_last_entry;
  ck_status_e r1_status;
  ck_rconn_t  r1_rconn;

  assign r1_remove     = r1_valid_q && r1_kind_q inside {REL_DONE, REL_TIMEOUT, REL_FLUSH};
  assign r1_last_entry = tail_q[r1_conn_q] == r1_entry_q;
  assign r1_rconn      = 32'(r1_conn_q) < NCONN ? rconn[r1_conn_q] : '0;
  assign gap_clear     = r1_valid_q && r1_kind_q == REL_GAP;
  assign free_valid    = r1_remove;
  assign free_entry    = r1_entry_q;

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
    rcpl_in.seq    = ram_rdata.seq;
    rcpl_in.length = ram_rdata.total;
    rcpl_in.imm    = ram_rdata.imm;
    unique case (r1_kind_q)
      REL_GAP: begin
        rcpl_in.status = ST_SEQ_GAP;
        rcpl_in.seq    = ram_rdata.gap_seq;
        rcpl_in.length = '0;
        rcpl_in.imm    = '0;
      end
      REL_TIMEOUT: rcpl_in.status = ST_TIMEOUT;
      default:     rcpl_in.status = r1_status;
    endcase
  end

  // Responses: a NACK or CTS from the header stage or the ACK of a completed message.
  always_comb begin
    resp_in   = '0;
    resp_push = 1'b0;
    if (r1_valid_q && r1_kind_q == REL_DONE) begin
      resp_push      = 1'b1;
      resp_in.ptype  = PT_ACK;
      resp_in.dst    = r1_rconn.src;
      resp_in.conn   = r1_rconn.remote_conn;
      resp_in.gen    = r1_rconn.gen;
      resp_in.seq    = ram_rdata.seq;
      resp_in.status = r1_status;
    end else if (h0_go && h0_resp) begin
      resp_push       = 1'b1;
      resp_in.ptype   = h0_action == ACT_NACK ? PT_NACK : PT_CTS;
      resp_in.dst     = h0_rconn.src;
      resp_in.conn    = h0_rconn.remote_conn;
      resp_in.gen     = h0_hdr_q.gen;
      resp_in.seq     = h0_hdr_q.seq;
      resp_in.status  = h0_action == ACT_NACK ? ST_NACK : ST_OK;
      resp_in.tracker = h0_action == ACT_NACK ? '0 : free_idx;
      resp_in.xfer    = h0_hdr_q.msg.first.xfer;
    end
  end

  assign resp_slot_in.hold = !(r1_valid_q && r1_kind_q == REL_DONE);
  assign resp_slot_in.host = h0_host_q;
  assign resp_slot_in.resp = resp_in;

  ck_fifo #(
      .data_t(resp_slot_t),
      .DEPTH (RESP_DEPTH)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (resp_push),
      .in_ready (resp_in_ready),
      .in_data  (resp_slot_in),
      .out_valid(resp_valid),
      .out_ready(resp_ready),
      .out_data (resp_slot_out),
      .count    (resp_count)
  );

  assign resp = resp_slot_out.resp;
  assign resp_pop = resp_valid && resp_ready;

  // RESPONSE SPACE
  // ACKs may fill only the slots above the reserved ones, so a release waits for ACK room and
  // never takes a slot kept for a request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_held_q <= '0;
      ack_count_q <= '0;
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        resp_held_q[host] <= resp_held_q[host]
            + HOLD_W'(resp_push && resp_slot_in.hold && resp_slot_in.host == 1'(host))
            - HOLD_W'(resp_pop && resp_slot_out.hold && resp_slot_out.host == 1'(host));
      end
      ack_count_q <= ack_count_q + ACK_CNT_W'(resp_push && !resp_slot_in.hold)
          - ACK_CNT_W'(resp_pop && !resp_slot_out.hold);
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_hold
    assign req_hold[host] = resp_held_q[host] + HOLD_W'(h0_valid_q && h0_host_q == 1'(host));
  end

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

  // TIMEOUT SCAN
  // One connection is examined per cycle, so a head times out up to NCONN cycles late.
  conn_t              scan_q;
  logic               scan_hit;
  logic  [TIME_W-1:0] scan_age;

  assign scan_entry = head_q[scan_q];
  assign scan_age = now_q - since_q[scan_q];
  assign scan_hit   = ni_cfg.msg_timeout != '0 && nonempty_q[scan_q] && !timeout_q[scan_q]
      && !flush_q[scan_q] && !scan_done && scan_age >= TIME_W'(ni_cfg.msg_timeout)
      && !(h1_restart && h1_conn_q == scan_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
      now_q  <= '0;
    end else begin
      scan_q <= 32'(scan_q) == NCONN - 1 ? '0 : scan_q + 1'b1;
      now_q  <= now_q + 1'b1;
    end
  end

  // CONNECTION RESET
  // A reset waits until no header or release is between its two stages.
  assign reset_apply = reset_pending_q && !h1_valid_q && !r1_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_pending_q <= 1'b0;
      reset_idx_q     <= '0;
    end else begin
      if (rconn_reset) begin
        reset_pending_q <= 1'b1;
        reset_idx_q     <= rconn_reset_idx;
      end else if (reset_apply) begin
        reset_pending_q <= 1'b0;
      end
    end
  end

  // CONNECTION STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q   <= '0;
      open_q       <= '0;
      refused_q    <= '0;
      accounted_q  <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      nonempty_q   <= '0;
      check_q      <= '0;
      since_q      <= '0;
      timeout_q    <= '0;
      flush_q      <= '0;
      flush_tail_q <= '0;
    end else begin
      // release picks that found nothing
      if (r0_en && r0_kind == REL_NONE) check_q[pick_conn] <= 1'b0;

      // header stage
      if (h0_go && h0_conn_ok && h0_first) begin
        refused_q[h0_conn] <= h0_action == ACT_NACK;
      end
      if (h0_go) begin
        unique case (h0_action)
          ACT_ALLOC: begin
            expected_q[h0_conn] <= h0_hdr_q.seq + 1'b1;
            open_q[h0_conn]     <= !h0_rts;
            tail_q[h0_conn]     <= free_idx;
            check_q[h0_conn]    <= 1'b1;
            if (!nonempty_q[h0_conn]) begin
              head_q[h0_conn]     <= free_idx;
              nonempty_q[h0_conn] <= 1'b1;
              since_q[h0_conn]    <= now_q;
              timeout_q[h0_conn]  <= 1'b0;
            end
          end
          ACT_NACK: begin
            open_q[h0_conn] <= 1'b0;
            if (!h0_gap) expected_q[h0_conn] <= h0_hdr_q.seq + 1'b1;
          end
          default: ;
        endcase
      end

      if (acc_valid && !h1_data_q) begin
        accounted_q[h1_conn_q] <= h1_accounted_q + MSG_LEN_W'(h1_bytes);
        if (h1_last) open_q[h1_conn_q] <= 1'b0;
      end

      // a packet accepted for the head message restarts its timer
      if (h1_restart) since_q[h1_conn_q] <= now_q;

      if (b_valid) check_q[b_conn] <= 1'b1;

      if (scan_hit) begin
        timeout_q[scan_q] <= 1'b1;
        check_q[scan_q]   <= 1'b1;
      end

      // release commit
      if (r1_valid_q) check_q[r1_conn_q] <= 1'b1;
      if (r1_remove) begin
        timeout_q[r1_conn_q] <= 1'b0;
        since_q[r1_conn_q]   <= now_q;
        if (r1_last_entry) begin
          nonempty_q[r1_conn_q] <= 1'b0;
          open_q[r1_conn_q]     <= 1'b0;
        end else begin
          head_q[r1_conn_q] <= look_next;
        end
        if (flush_tail_q[r1_conn_q] == r1_entry_q) flush_q[r1_conn_q] <= 1'b0;
      end

      // software reset of a receive connection
      if (reset_apply) begin
        expected_q[reset_idx_q] <= '0;
        open_q[reset_idx_q]     <= 1'b0;
        refused_q[reset_idx_q]  <= 1'b0;
        check_q[reset_idx_q]    <= 1'b1;
        if (nonempty_q[reset_idx_q]) begin
          flush_q[reset_idx_q]      <= 1'b1;
          flush_tail_q[reset_idx_q] <= tail_q[reset_idx_q];
        end
      end
    end
  end

  // TRACKER STATE AND RAM
  ck_eject_trk #(
      .CFG(CFG)
  ) u_trk (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_avail     (free_avail),
      .free_idx       (free_idx),
      .alloc_valid    (alloc_valid),
      .alloc_gap      (alloc_gap),
      .alloc_rdv      (h0_rts),
      .free_count     (free_count),
      .link_valid     (link_valid),
      .link_from      (link_from),
      .link_to        (free_idx),
      .acc_valid      (acc_valid),
      .acc_entry      (acc_entry),
      .acc_last       (acc_last),
      .acc_bursts     (acc_bursts),
      .poison_valid   (poison_valid),
      .poison_entry   (poison_entry),
      .b_valid        (b_valid),
      .b_entry        (b_entry),
      .b_error        (b_error),
      .gap_clear      (gap_clear),
      .gap_clear_entry(r1_entry_q),
      .free_valid     (free_valid),
      .free_entry     (free_entry),
      .look_entry     (look_entry),
      .look_done      (look_done),
      .look_gap       (look_gap),
      .look_idle      (look_idle),
      .look_read_err  (look_read_err),
      .look_write_err (look_write_err),
      .look_next      (look_next),
      .scan_entry     (scan_entry),
      .scan_done      (scan_done),
      .data_entry     (data_entry),
      .data_open      (data_open)
  );

  logic r0_ram;

  assign r0_ram     = r0_en && r0_kind inside {REL_GAP, REL_DONE, REL_TIMEOUT};
  // One access per cycle: a header's allocation or read, the DATA count written back in the
  // cycle after its read, or a release read.
  assign ram_enable = h0_ram || h1_wb || r0_ram;
  assign ram_write  = h1_wb || (h0_go && h0_action == ACT_ALLOC);

  always_comb begin
    if (h1_wb) ram_addr = h1_entry_q;
    else if (h0_ram && h0_action == ACT_ALLOC) ram_addr = free_idx;
    else if (h0_ram && h0_action == ACT_DATA) ram_addr = data_entry;
    else if (h0_ram) ram_addr = tail_q[h0_conn];
    else ram_addr = r0_entry;
  end

  always_comb begin
    if (h1_wb) begin
      ram_wdata      = ram_rdata;
      ram_wdata.left = ram_rdata.left - 1'b1;
    end else begin
      ram_wdata            = '0;
      ram_wdata.left       = BLOCK_W'(h0_last_block) + 1'b1;
      ram_wdata.last_block = h0_last_block;
      ram_wdata.last_len   = LEN_W'(h0_total_less_one[7:5]) + 1'b1;
      ram_wdata.gen        = h0_hdr_q.gen;
      ram_wdata.conn       = h0_conn;
      ram_wdata.gap_seq    = expected_q[h0_conn];
      ram_wdata.imm        = h0_hdr_q.msg.first.imm;
      ram_wdata.total      = h0_hdr_q.msg.first.total;
      ram_wdata.base       = h0_hdr_q.msg.first.addr;
      ram_wdata.seq        = h0_hdr_q.seq;
    end
  end

  ck_ram_1rw #(
      .DEPTH(ENTRIES),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk(clk),
      .sleep(1'b0),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // EVENTS
  // The later packets of a message refused with a NACK are dropped without being counted.
  // A DATA packet failing the entry check is dropped from the accounting stage, which never
  // shares a cycle with a header decision.
  logic h0_dropped;
  logic h1_dropped;

  assign h0_dropped = h0_go && h0_action == ACT_DROP
      && !(h0_conn_ok && h0_hdr_q.route.ptype == PT_EAGER_NEXT && refused_q[h0_conn]);
  assign h1_dropped = h1_valid_q && h1_data_q && !h1_data_ok;
  assign evt_drop = h0_dropped || h1_dropped;
  assign evt_rts = h0_go && h0_rts && h0_action != ACT_DROP;
  assign evt_data_drop = (h0_dropped && h0_hdr_q.route.ptype == PT_DATA) || h1_dropped;
  assign evt_nack = h0_go && h0_action == ACT_NACK;
  assign evt_seq_gap = alloc_valid && h0_gap;
  assign evt_timeout = r1_valid_q && r1_kind_q == REL_TIMEOUT;

  // IDLE
  assign idle = !h0_valid_q && !h1_valid_q && !r1_valid_q && !reset_pending_q
      && 32'(free_count) == ENTRIES && resp_count == '0 && rcpl_count == '0;

  // Fields not needed by the header stage and release.
  logic unused_bits;

  assign unused_bits = ^{ni_cfg.eager_max, hdr_flit.head, hdr_flit.tail, hdr_flit.vc,
                         ram_rdata.rsvd, h1_base[4:0], arb_grant, r1_rconn.enable,
                         h0_total_less_one[MSG_LEN_W-1], h0_total_less_one[4:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow list lengths: every used entry sits in exactly one connection's list.
  int unsigned list_len[NCONN];
  int unsigned used_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int conn = 0; conn < NCONN; conn++) list_len[conn] <= 0;
    end else begin
      for (int conn = 0; conn < NCONN; conn++) begin
        list_len[conn] <= list_len[conn] + 32'(alloc_valid && h0_conn == conn_t'(conn))
            - 32'(r1_remove && r1_conn_q == conn_t'(conn));
      end
    end
  end

  always_comb begin
    used_total = 0;
    for (int conn = 0; conn < NCONN; conn++) used_total += list_len[conn];
  end

  a_free_plus_used :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + used_total == ENTRIES);
  for (genvar conn = 0; conn < NCONN; conn++) begin : g_list
    a_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) nonempty_q[conn] == (list_len[conn] != 0));
    a_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      list_len[conn] == 1 |-> head_q[conn] == tail_q[conn]);
  end

  a_h1_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) h1_valid_q |-> pkt_ready);
  a_resp_push :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> resp_in_ready);
  a_no_resp_wait :
  assert property (@(posedge clk) disable iff (!rst_n) h0_valid_q && h0_resp |-> resp_in_ready);
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(RESP_DEPTH) - 32'(resp_count) >= 32'(RESERVED) - 32'(resp_held_q[0]) - 32'(resp_held_q[1]));
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(req_hold[0]) <= CFG.eject_credits && 32'(req_hold[1]) <= CFG.eject_credits);
  a_rcpl_push :
  assert property (@(posedge clk) disable iff (!rst_n) rcpl_push |-> rcpl_in_ready);
  a_one_resp_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(r1_valid_q && r1_kind_q == REL_DONE && h0_go && h0_action == ACT_NACK));
  a_reset_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rconn_reset |-> !reset_pending_q);
  a_next_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && !h1_first_q |-> MSG_LEN_W'(h1_offset_q) < h1_total);
`endif

endmodule
