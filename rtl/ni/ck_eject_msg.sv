// Request headers of the ejection side: connection checks, tracker lists, rendezvous, release.
module ck_eject_msg
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG    = CK_CFG_DEFAULT,
    localparam int unsigned HOLD_W = $clog2(CFG.eject_credits + 1)
) (
    input  logic                                        clk,
    input  logic                                        free_clk,
    input  logic                                        clk_on,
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
    input  logic                                        issue_valid,
    input  logic       [     TRACKER_W-1:0]             issue_entry,
    input  logic       [        CONN_W-1:0]             issue_conn,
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
  localparam int unsigned TIME_W = 25;  // one bit above the timeout register, for the sign
  localparam int unsigned RAM_W = 256;
  localparam int unsigned BLOCK_W = MSG_LEN_W - 8;  // 256-byte blocks of a message, 1 to 4096

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CONN_W-1:0] conn_t;

  // Message fields kept in the tracker RAM, written at allocation. A rendezvous entry also
  // counts down its blocks still to come, written back by each DATA packet accepted. The sender
  // is kept too, because software may give the connection to another one before the ACK leaves.
  typedef struct packed {
    logic [RAM_W-194:0]   rsvd;
    ck_xyz_t              src;
    logic [CONN_W-1:0]    remote_conn;  // sender's send connection
    logic [BLOCK_W-1:0]   left;         // DATA blocks not yet received
    logic [BLOCK_W-2:0]   last_block;   // index of the message's last block
    logic [LEN_W-1:0]     last_len;     // payload flits of the last block
    logic [GEN_W-1:0]     gen;
    logic [CONN_W-1:0]    conn;
    logic [MSG_SEQ_W-1:0] gap_seq;      // first missing sequence number
    logic [IMM_W-1:0]     imm;
    logic [MSG_LEN_W-1:0] total;
    logic [ADDR_W-1:0]    base;
    logic [MSG_SEQ_W-1:0] seq;
  } ram_entry_t;

  typedef enum logic [2:0] {
    ACT_DROP  = 3'd0,
    ACT_ALLOC = 3'd1,
    ACT_NACK  = 3'd2,
    ACT_NEXT  = 3'd3,
    ACT_DATA  = 3'd4
  } action_e;

  // CONNECTION STATE
  logic       [    NCONN-1:0][MSG_SEQ_W-1:0] expected_q;  // next message sequence number
  logic       [    NCONN-1:0]                open_q;  // newest message still takes packets
  logic       [    NCONN-1:0]                refused_q;  // newest message was answered by a NACK
  logic       [    NCONN-1:0][MSG_LEN_W-1:0] accounted_q;  // bytes of the newest message
  idx_t       [    NCONN-1:0]                head_q;
  idx_t       [    NCONN-1:0]                tail_q;
  logic       [    NCONN-1:0]                nonempty_q;
  logic       [    NCONN-1:0]                check_q;  // head may be ready for release
  logic       [    NCONN-1:0][   TIME_W-1:0] deadline_q;  // head times out after this cycle
  logic       [    NCONN-1:0]                armed_q;  // head timer started with a timeout set
  logic       [    NCONN-1:0]                timeout_q;  // head timed out
  logic       [    NCONN-1:0]                late_q;  // head took a write response after it

  logic       [   TIME_W-1:0]                now_q;

  // TRACKER
  logic                                      free_avail;
  idx_t                                      free_idx;
  logic       [      IDX_W:0]                free_count;
  logic                                      alloc_valid;
  logic                                      alloc_gap;
  logic                                      link_valid;
  idx_t                                      link_from;
  logic                                      acc_valid;
  idx_t                                      acc_entry;
  logic                                      acc_last;
  logic       [          1:0]                acc_bursts;
  logic                                      gap_clear;
  logic                                      remove_valid;
  idx_t                                      remove_entry;
  idx_t                                      look_entry;
  logic                                      look_done;
  logic                                      look_gap;
  logic                                      look_read_err;
  logic                                      look_write_err;
  logic                                      look_closed;
  idx_t                                      look_next;
  idx_t                                      data_entry;
  logic                                      data_open;

  logic                                      ram_enable;
  logic                                      ram_write;
  idx_t                                      ram_addr;
  ram_entry_t                                ram_wdata;
  ram_entry_t                                ram_rdata;

  // HEADER STAGE
  // The header stage waits for the previous packet's accounting, because its checks read the
  // connection state and the DATA byte count that the accounting writes.
  logic                                      h0_valid_q;
  ck_hdr_t                                   h0_hdr_q;
  logic                                      h0_poison_q;
  logic                                      h0_host_q;
  logic                                      h0_go;
  action_e                                   h0_action;
  conn_t                                     h0_conn;
  logic                                      h0_conn_ok;
  logic                                      h0_len_ok;
  logic                                      h0_total_ok;
  logic       [MSG_SEQ_W-1:0]                h0_seq_diff;
  logic                                      h0_gap;
  logic                                      h0_ram;
  ck_rconn_t                                 h0_rconn;
  logic                                      h0_first;
  logic                                      h0_rts;
  logic                                      h0_resp;
  logic                                      h0_head;  // packet of the connection's head entry
  logic       [MSG_LEN_W-1:0]                h0_total_less_one;
  logic       [  BLOCK_W-2:0]                h0_last_block;

  logic                                      h1_valid_q;
  logic                                      h1_data_q;
  idx_t                                      h1_entry_q;
  conn_t                                     h1_conn_q;
  logic       [MSG_LEN_W-1:0]                h1_accounted_q;
  logic       [          8:0]                h1_bytes;
  logic                                      h1_last;
  logic                                      h1_data_ok;
  logic                                      h1_late;
  logic                                      h1_wb;
  logic                                      h1_restart;
  logic                                      h1_write;

  logic                                      commit_valid;
  conn_t                                     commit_conn;
  idx_t                                      commit_entry;
  logic                                      commit_remove;
  logic                                      commit_gap;
  logic                                      commit_done;
  logic                                      commit_timeout;
  logic                                      commit_last;
  logic                                      pick_none;
  conn_t                                     pick_conn;
  logic                                      rel_read;
  idx_t                                      rel_entry;

  logic                                      reset_pending_q;
  conn_t                                     reset_idx_q;
  logic                                      reset_apply;

  logic                                      ack_valid;
  ck_resp_t                                  ack;
  logic                                      ack_space;
  logic                                      hdr_resp_valid;
  ck_resp_t                                  hdr_resp;
  logic                                      resp_in_ready;
  logic                                      resp_empty;
  logic                                      rcpl_empty;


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
      && !(commit_valid && commit_conn == h0_conn)
      && !(h0_resp && commit_done);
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

  assign h0_head = nonempty_q[h0_conn]
      && head_q[h0_conn] == (h0_action == ACT_DATA ? data_entry : tail_q[h0_conn]);

  assign alloc_valid = h0_go && h0_action == ACT_ALLOC;
  assign alloc_gap = h0_gap;
  assign link_valid = alloc_valid && nonempty_q[h0_conn];
  assign link_from = tail_q[h0_conn];

  // PACKET ACCOUNTING
  ck_eject_acct u_acct (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (h0_go),
      .load_write    (h0_action inside {ACT_ALLOC, ACT_NEXT, ACT_DATA} && !h0_rts),
      .load_alloc    (h0_action == ACT_ALLOC),
      .load_data     (h0_action == ACT_DATA),
      .load_head     (h0_head),
      .load_len      (h0_hdr_q.route.len),
      .load_base     (h0_hdr_q.msg.first.addr),
      .load_total    (h0_hdr_q.msg.first.total),
      .load_offset   (h0_hdr_q.msg.data.offset),
      .load_gen      (h0_hdr_q.gen),
      .load_seq      (h0_hdr_q.seq),
      .load_conn     (h0_conn),
      .alloc_entry   (free_idx),
      .data_entry    (data_entry),
      .tail_entry    (tail_q[h0_conn]),
      .tail_accounted(accounted_q[h0_conn]),
      .ram_base      (ram_rdata.base),
      .ram_total     (ram_rdata.total),
      .ram_conn      (ram_rdata.conn),
      .ram_gen       (ram_rdata.gen),
      .ram_seq       (ram_rdata.seq),
      .ram_last_block(ram_rdata.last_block),
      .ram_last_len  (ram_rdata.last_len),
      .ram_left      (ram_rdata.left),
      .expired       (timeout_q[h1_conn_q]),
      .valid         (h1_valid_q),
      .write         (h1_write),
      .data          (h1_data_q),
      .entry         (h1_entry_q),
      .conn          (h1_conn_q),
      .accounted     (h1_accounted_q),
      .addr          (pkt_addr),
      .len           (pkt_len),
      .first_beats   (pkt_first_beats),
      .bytes         (h1_bytes),
      .last          (h1_last),
      .complete      (acc_last),
      .bursts        (acc_bursts),
      .data_ok       (h1_data_ok),
      .late          (h1_late),
      .data_written  (h1_wb),
      .restart       (h1_restart)
  );

  assign pkt_valid = h1_valid_q;
  assign pkt_write = h1_write;
  assign pkt_entry = h1_entry_q;
  assign pkt_conn = h1_conn_q;
  assign pkt_bytes = h1_bytes;

  assign acc_valid = h1_valid_q && h1_write;
  assign acc_entry = h1_entry_q;

  // RELEASE
  assign commit_last = tail_q[commit_conn] == commit_entry;
  assign gap_clear = commit_gap;
  assign remove_valid = commit_remove;
  assign remove_entry = commit_entry;

  ck_eject_release #(
      .CFG(CFG)
  ) u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .check          (check_q),
      .nonempty       (nonempty_q),
      .timeout        (timeout_q),
      .late           (late_q),
      .head           (head_q),
      .hold_off       (reset_pending_q),
      .h0_valid       (h0_valid_q),
      .h0_conn        (h0_conn),
      .h1_valid       (h1_valid_q),
      .h1_conn        (h1_conn_q),
      .ram_busy       (h0_ram || h1_wb),
      .look_entry     (look_entry),
      .look_done      (look_done),
      .look_gap       (look_gap),
      .look_read_err  (look_read_err),
      .look_write_err (look_write_err),
      .look_closed    (look_closed),
      .read_valid     (rel_read),
      .read_entry     (rel_entry),
      .ram_seq        (ram_rdata.seq),
      .ram_gen        (ram_rdata.gen),
      .ram_src        (ram_rdata.src),
      .ram_remote_conn(ram_rdata.remote_conn),
      .ram_gap_seq    (ram_rdata.gap_seq),
      .ram_total      (ram_rdata.total),
      .ram_imm        (ram_rdata.imm),
      .pick_none      (pick_none),
      .pick_conn      (pick_conn),
      .commit_valid   (commit_valid),
      .commit_conn    (commit_conn),
      .commit_entry   (commit_entry),
      .commit_remove  (commit_remove),
      .commit_gap     (commit_gap),
      .commit_done    (commit_done),
      .commit_timeout (commit_timeout),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_space      (ack_space),
      .rcpl_valid     (rcpl_valid),
      .rcpl_ready     (rcpl_ready),
      .rcpl           (rcpl),
      .rcpl_empty     (rcpl_empty)
  );

  // RESPONSES
  // A NACK or CTS of the header stage. The ACK of a completed message comes from the release.
  assign hdr_resp_valid = h0_go && h0_resp;

  always_comb begin
    hdr_resp         = '0;
    hdr_resp.ptype   = h0_action == ACT_NACK ? PT_NACK : PT_CTS;
    hdr_resp.dst     = h0_rconn.src;
    hdr_resp.conn    = h0_rconn.remote_conn;
    hdr_resp.gen     = h0_hdr_q.gen;
    hdr_resp.seq     = h0_hdr_q.seq;
    hdr_resp.status  = h0_action == ACT_NACK ? ST_NACK : ST_OK;
    hdr_resp.tracker = h0_action == ACT_NACK ? '0 : free_idx;
    hdr_resp.xfer    = h0_hdr_q.msg.first.xfer;
  end

  ck_eject_resp #(
      .CFG(CFG)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .ack_space     (ack_space),
      .hdr_pending   (h0_valid_q),
      .hdr_host      (h0_host_q),
      .hdr_resp_valid(hdr_resp_valid),
      .hdr_resp      (hdr_resp),
      .in_ready      (resp_in_ready),
      .req_hold      (req_hold),
      .resp_valid    (resp_valid),
      .resp_ready    (resp_ready),
      .resp          (resp),
      .empty         (resp_empty)
  );

  // HEAD TIMERS
  // Every head's deadline is compared with the free-running count in every cycle, so a timeout
  // is found in the cycle it falls due. A restart in that cycle wins. A write response that
  // returns after the timeout marks the head late, so it still completes with TIMEOUT.
  logic [ NCONN-1:0]             restart;
  logic [ NCONN-1:0]             expire;
  logic [ NCONN-1:0][TIME_W-1:0] overdue;
  logic [TIME_W-1:0]             deadline;
  logic                          issue_head;

  assign deadline   = now_q + TIME_W'(ni_cfg.msg_timeout);
  assign issue_head = issue_valid && nonempty_q[issue_conn] && head_q[issue_conn] == issue_entry;

  always_comb begin
    for (int conn = 0; conn < NCONN; conn++) begin
      restart[conn] = (h1_restart && h1_conn_q == conn_t'(conn))
          || (issue_head && issue_conn == conn_t'(conn))
          || (commit_remove && commit_conn == conn_t'(conn))
          || (alloc_valid && !nonempty_q[h0_conn] && h0_conn == conn_t'(conn));
      overdue[conn] = now_q - deadline_q[conn];
      expire[conn] = armed_q[conn] && nonempty_q[conn] && !timeout_q[conn] && !restart[conn]
          && !overdue[conn][TIME_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // CONNECTION RESET
  // A reset waits until no header or release is between its two stages.
  assign reset_apply = reset_pending_q && !h1_valid_q && !commit_valid;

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
      expected_q  <= '0;
      open_q      <= '0;
      refused_q   <= '0;
      accounted_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      nonempty_q  <= '0;
      check_q     <= '0;
      deadline_q  <= '0;
      armed_q     <= '0;
      timeout_q   <= '0;
      late_q      <= '0;
    end else begin
      // release picks that found nothing
      if (pick_none) check_q[pick_conn] <= 1'b0;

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
              timeout_q[h0_conn]  <= 1'b0;
              late_q[h0_conn]     <= 1'b0;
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

      // head timers
      for (int conn = 0; conn < NCONN; conn++) begin
        if (restart[conn]) begin
          deadline_q[conn] <= deadline;
          armed_q[conn]    <= ni_cfg.msg_timeout != '0;
        end
        if (expire[conn]) begin
          timeout_q[conn] <= 1'b1;
          check_q[conn]   <= 1'b1;
        end
      end

      if (b_valid) check_q[b_conn] <= 1'b1;
      if (b_valid && timeout_q[b_conn] && head_q[b_conn] == b_entry) late_q[b_conn] <= 1'b1;

      // release commit
      if (commit_valid) check_q[commit_conn] <= 1'b1;
      if (commit_remove) begin
        timeout_q[commit_conn] <= 1'b0;
        late_q[commit_conn]    <= 1'b0;
        if (commit_last) begin
          nonempty_q[commit_conn] <= 1'b0;
          open_q[commit_conn]     <= 1'b0;
        end else begin
          head_q[commit_conn] <= look_next;
        end
      end

      // software reset of a receive connection
      if (reset_apply) begin
        expected_q[reset_idx_q] <= '0;
        open_q[reset_idx_q]     <= 1'b0;
        refused_q[reset_idx_q]  <= 1'b0;
        check_q[reset_idx_q]    <= 1'b1;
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
      .alloc_conn     (h0_conn),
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
      .gap_clear_entry(commit_entry),
      .remove_valid   (remove_valid),
      .remove_entry   (remove_entry),
      .close_valid    (reset_apply),
      .close_conn     (reset_idx_q),
      .look_entry     (look_entry),
      .look_done      (look_done),
      .look_gap       (look_gap),
      .look_read_err  (look_read_err),
      .look_write_err (look_write_err),
      .look_closed    (look_closed),
      .look_next      (look_next),
      .data_entry     (data_entry),
      .data_open      (data_open)
  );

  // One access per cycle: a header's allocation or read, the DATA count written back in the
  // cycle after its read, or a release read.
  assign ram_enable = h0_ram || h1_wb || rel_read;
  assign ram_write  = h1_wb || (h0_go && h0_action == ACT_ALLOC);

  always_comb begin
    if (h1_wb) ram_addr = h1_entry_q;
    else if (h0_ram && h0_action == ACT_ALLOC) ram_addr = free_idx;
    else if (h0_ram && h0_action == ACT_DATA) ram_addr = data_entry;
    else if (h0_ram) ram_addr = tail_q[h0_conn];
    else ram_addr = rel_entry;
  end

  always_comb begin
    if (h1_wb) begin
      ram_wdata      = ram_rdata;
      ram_wdata.left = ram_rdata.left - 1'b1;
    end else begin
      ram_wdata             = '0;
      ram_wdata.left        = BLOCK_W'(h0_last_block) + 1'b1;
      ram_wdata.last_block  = h0_last_block;
      ram_wdata.last_len    = LEN_W'(h0_total_less_one[7:5]) + 1'b1;
      ram_wdata.src         = h0_hdr_q.route.src;
      ram_wdata.remote_conn = h0_rconn.remote_conn;
      ram_wdata.gen         = h0_hdr_q.gen;
      ram_wdata.conn        = h0_conn;
      ram_wdata.gap_seq     = expected_q[h0_conn];
      ram_wdata.imm         = h0_hdr_q.msg.first.imm;
      ram_wdata.total       = h0_hdr_q.msg.first.total;
      ram_wdata.base        = h0_hdr_q.msg.first.addr;
      ram_wdata.seq         = h0_hdr_q.seq;
    end
  end

  ck_ram_1rw #(
      .DEPTH(ENTRIES),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk(free_clk),
      .clk_on(clk_on),
      .sleep(1'b0),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // EVENTS
  // The later packets of a message refused with a NACK are dropped without being counted.
  // A DATA packet failing the entry check, and a packet of a timed-out head, are dropped from
  // the accounting stage, which never shares a cycle with a header decision.
  logic h0_dropped;
  logic h1_dropped;

  assign h0_dropped = h0_go && h0_action == ACT_DROP
      && !(h0_conn_ok && h0_hdr_q.route.ptype == PT_EAGER_NEXT && refused_q[h0_conn]);
  assign h1_dropped = h1_late || (h1_valid_q && h1_data_q && !h1_data_ok);
  assign evt_drop = h0_dropped || h1_dropped;
  assign evt_rts = h0_go && h0_rts && h0_action != ACT_DROP;
  assign evt_data_drop = (h0_dropped && h0_hdr_q.route.ptype == PT_DATA)
      || (h1_dropped && h1_data_q);
  assign evt_nack = h0_go && h0_action == ACT_NACK;
  assign evt_seq_gap = alloc_valid && h0_gap;
  assign evt_timeout = commit_timeout;

  // IDLE
  assign idle = !h0_valid_q && !h1_valid_q && !commit_valid && !reset_pending_q
      && 32'(free_count) == ENTRIES && resp_empty && rcpl_empty;

  // Fields not needed by the header stage and release.
  logic unused_bits;

  assign unused_bits = ^{ni_cfg.eager_max, hdr_flit.head, hdr_flit.tail, hdr_flit.vc,
                         ram_rdata.rsvd,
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
            - 32'(commit_remove && commit_conn == conn_t'(conn));
      end
    end
  end

  always_comb begin
    used_total = 0;
    for (int conn = 0; conn < NCONN; conn++) used_total += list_len[conn];
  end

  // Entries out of their lists that still wait for write responses are held by the tracker.
  a_free_plus_used :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + used_total + $countones(
      u_trk.held_q
  ) == ENTRIES);
  for (genvar conn = 0; conn < NCONN; conn++) begin : g_list
    a_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) nonempty_q[conn] == (list_len[conn] != 0));
    a_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      list_len[conn] == 1 |-> head_q[conn] == tail_q[conn]);
  end

  a_h1_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) h1_valid_q |-> pkt_ready);
  a_no_resp_wait :
  assert property (@(posedge clk) disable iff (!rst_n) h0_valid_q && h0_resp |-> resp_in_ready);
  // evt_drop counts one packet, so the header and accounting stages never drop together.
  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(h0_dropped && h1_dropped));
  // Two APB writes can bring resets two cycles apart, and the first is applied by then.
  a_reset_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    rconn_reset |-> !reset_pending_q || reset_apply);

  // Connection resets requested and not yet applied.
  int unsigned resets_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resets_owed <= 0;
    else resets_owed <= resets_owed + 32'(rconn_reset) - 32'(reset_apply);
  end

  a_reset_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reset_apply |-> resets_owed != 0);
`endif

endmodule
