// Send connection state, message table, responses received and send completions.
module ck_inject_msg
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    localparam int unsigned QUEUES = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ck_xyz_t                          here,
    input  logic      [                23:0] msg_timeout,       // cycles, zero disables
    input  ck_sconn_t [  CFG.send_conns-1:0] sconn,
    input  logic                             sconn_reset,
    input  logic      [          CONN_W-1:0] sconn_reset_idx,
    // QUEUE HEADS
    input  ck_cmd_t   [          QUEUES-1:0] head_cmd,
    output logic      [          QUEUES-1:0] head_window_ok,
    output logic      [          QUEUES-1:0] head_host,
    // ISSUE
    output logic                             issue_ready,
    input  logic                             issue_fire,
    input  ck_cmd_t                          issue_cmd,
    output ck_msg_t                          issue_msg,
    // PACKETIZATION PROGRESS
    input  logic                             sent_valid,        // last packet injected
    input  logic      [          XFER_W-1:0] sent_entry,
    input  logic                             rts_sent_valid,
    input  logic      [          XFER_W-1:0] rts_sent_entry,
    input  logic                             read_err_valid,    // poisoned flit injected
    input  logic      [          XFER_W-1:0] read_err_entry,
    input  logic                             cut_valid,         // payload packet queued
    input  logic                             payload_done,      // payload packet injected
    // RESPONSES RECEIVED
    input  logic                             rx_resp_valid,
    input  ck_resp_t                         rx_resp,
    // CTS ACCEPTED
    output logic                             cts_valid,
    output logic      [          XFER_W-1:0] cts_entry,
    output logic      [       TRACKER_W-1:0] cts_tracker,
    output logic                             cts_drop,
    output logic                             resp_drop,         // ACK or NACK matching no message
    // TRANSFERS STOPPED BY A CONNECTION RESET
    output logic      [CFG.xfer_entries-1:0] xfer_stop,
    input  logic      [CFG.xfer_entries-1:0] xfer_active,
    // TRANSFER HEAD LOOKUP
    input  logic      [          XFER_W-1:0] lookup_entry,
    output logic      [       MSG_SEQ_W-1:0] lookup_seq,
    output logic      [           GEN_W-1:0] lookup_gen,
    output logic      [       MSG_LEN_W-2:0] lookup_last_byte,
    // REFUSED COMMANDS
    input  logic                             bad_valid,
    output logic                             bad_ready,
    input  ck_cpl_t                          bad_cpl,
    // SEND COMPLETIONS
    output logic                             scpl_valid,
    input  logic                             scpl_ready,
    output ck_cpl_t                          scpl,
    output logic                             timeout_evt,
    output logic                             idle
);

  localparam int unsigned ENTRIES = CFG.xfer_entries;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned CONNS = CFG.send_conns;
  localparam int unsigned WINDOW_W = 5;
  localparam int unsigned TIME_W = 25;  // one bit above the timeout, for wrap-safe compares
  localparam int unsigned DRAIN_W = 4;  // payload packets between cut and injection, at most 10

  typedef logic [ENTRY_W-1:0] entry_t;

  // MESSAGE TABLE
  logic                       entry_valid     [ENTRIES];
  logic       [   CONN_W-1:0] entry_conn      [ENTRIES];
  logic       [MSG_SEQ_W-1:0] entry_seq       [ENTRIES];
  logic       [    GEN_W-1:0] entry_gen       [ENTRIES];
  logic       [    TAG_W-1:0] entry_tag       [ENTRIES];
  logic       [MSG_LEN_W-2:0] entry_last_byte [ENTRIES];  // length minus one
  logic                       entry_answered  [ENTRIES];
  ck_status_e                 entry_status    [ENTRIES];
  logic                       entry_sent      [ENTRIES];
  logic                       entry_read_err  [ENTRIES];
  logic                       entry_head      [ENTRIES];  // oldest live message of its connection
  entry_t                     entry_next      [ENTRIES];
  logic                       entry_has_next  [ENTRIES];
  logic                       entry_timed     [ENTRIES];  // waiting for a CTS or an answer
  logic                       entry_rdv       [ENTRIES];
  logic                       entry_rts_out   [ENTRIES];
  logic                       entry_cts       [ENTRIES];
  logic       [   TIME_W-1:0] entry_deadline  [ENTRIES];
  logic                       entry_stop      [ENTRIES];  // reset, transfer still cleared
  logic                       entry_drain     [ENTRIES];  // reset, last packets still queued
  logic       [  DRAIN_W-1:0] entry_mark      [ENTRIES];

  // CONNECTIONS
  entry_t                     conn_tail       [  CONNS];
  logic                       conn_live       [  CONNS];
  logic       [MSG_SEQ_W-1:0] conn_seq        [  CONNS];
  logic       [ WINDOW_W-1:0] conn_outstanding[  CONNS];  // issued and not answered

  // A window setting above the largest window acts as the largest, and zero acts as one.
  function automatic logic [WINDOW_W-1:0] window_limit(input logic [4:0] window);
    if (window == '0) return WINDOW_W'(1);
    if (32'(window) > CFG.max_window) return WINDOW_W'(CFG.max_window);
    return window;
  endfunction

  // QUEUE HEAD CHECKS
  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    logic [CONN_W-1:0] conn;
    assign conn = head_cmd[q].conn;
    assign head_window_ok[q] = conn_outstanding[conn] < window_limit(sconn[conn].window);
    assign head_host[q] = ck_pair_host(here, sconn[conn].dst);
  end

  // FREE ENTRY
  logic   entry_free;
  entry_t alloc_idx;

  always_comb begin
    entry_free = 1'b0;
    alloc_idx  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        entry_free = 1'b1;
        alloc_idx  = entry_t'(e);
      end
    end
  end

  // A connection reset stalls issue for that cycle, so no message straddles the reset.
  assign issue_ready = entry_free && !sconn_reset;

  logic [CONN_W-1:0] issue_conn;

  assign issue_conn = issue_cmd.conn;

  always_comb begin
    issue_msg             = '0;
    issue_msg.entry       = XFER_W'(alloc_idx);
    issue_msg.rdv         = issue_cmd.rdv;
    issue_msg.seq         = conn_seq[issue_conn];
    issue_msg.gen         = sconn[issue_conn].gen;
    issue_msg.remote_conn = sconn[issue_conn].remote_conn;
    issue_msg.dst         = sconn[issue_conn].dst;
    issue_msg.host        = ck_pair_host(here, sconn[issue_conn].dst);
    issue_msg.imm         = issue_cmd.imm;
    issue_msg.length      = issue_cmd.length;
    issue_msg.last_idx    = issue_cmd.last_byte[PKT_IDX_W+7:8];
    issue_msg.last_beats  = BEAT_CNT_W'(issue_cmd.last_byte[7:5]) + 1'b1;
    issue_msg.remote_addr = issue_cmd.remote_addr;
    issue_msg.local_addr  = issue_cmd.local_addr;
  end

  // TRANSFER HEAD LOOKUP
  logic unused_lookup;

  assign unused_lookup = ^(lookup_entry >> ENTRY_W);
  assign lookup_seq = entry_seq[entry_t'(lookup_entry)];
  assign lookup_gen = entry_gen[entry_t'(lookup_entry)];
  assign lookup_last_byte = entry_last_byte[entry_t'(lookup_entry)];

  // CYCLE COUNT
  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // RESPONSE MATCH
  typedef struct packed {
    logic                 nack;
    ck_status_e           status;
    logic [CONN_W-1:0]    conn;
    logic [GEN_W-1:0]     gen;
    logic [MSG_SEQ_W-1:0] seq;
    logic [TRACKER_W-1:0] tracker;
    logic [XFER_W-1:0]    xfer;
    logic                 conn_ok;  // connection enabled and source its node
  } answer_t;

  logic                     rx_valid_q;
  logic                     rx_cts_q;
  logic                     rx_other_q;  // request type on a response VC
  answer_t                  rx_q;
  logic       [ENTRIES-1:0] rx_match;
  logic                     rx_hit;
  ck_status_e               rx_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      rx_cts_q   <= 1'b0;
      rx_other_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_resp_valid && (rx_resp.ptype == PT_ACK || rx_resp.ptype == PT_NACK);
      rx_cts_q   <= rx_resp_valid && rx_resp.ptype == PT_CTS;
      rx_other_q <= rx_resp_valid && !(rx_resp.ptype inside {PT_ACK, PT_NACK, PT_CTS});
    end
  end

  // The connection is checked as the response is taken, against the table of that cycle.
  logic rx_conn_ok;

  assign rx_conn_ok = 32'(rx_resp.conn) < CFG.send_conns && sconn[rx_resp.conn].enable
      && sconn[rx_resp.conn].dst == rx_resp.dst && sconn[rx_resp.conn].gen == rx_resp.gen;

  always_ff @(posedge clk) begin
    if (rx_resp_valid) begin
      rx_q.conn_ok <= rx_conn_ok;
      rx_q.nack   <= rx_resp.ptype == PT_NACK;
      rx_q.status <= rx_resp.status;
      rx_q.conn   <= rx_resp.conn;
      rx_q.gen    <= rx_resp.gen;
      rx_q.seq    <= rx_resp.seq;
      rx_q.tracker <= rx_resp.tracker;
      rx_q.xfer   <= rx_resp.xfer;
    end
  end

  // Only unanswered messages match, so a late answer after a timeout is dropped.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      rx_match[e] = rx_valid_q && rx_q.conn_ok && entry_valid[e] && !entry_answered[e]
          && entry_conn[e] == rx_q.conn && entry_seq[e] == rx_q.seq && entry_gen[e] == rx_q.gen;
    end
  end

  assign rx_hit    = rx_match != '0;
  assign rx_status = rx_q.nack ? ST_NACK : rx_q.status;

  // An answer of an old generation, from another node or on a disabled connection, or one after
  // its message timed out or was reset, matches no entry. It is dropped here and counted with
  // the ejection side's drops, as is a request type on a response VC.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resp_drop <= 1'b0;
    else resp_drop <= (rx_valid_q && !rx_hit) || rx_other_q;
  end

  // CTS
  // The CTS names its transfer entry, which is read and compared, never searched. A CTS for an
  // entry that is not waiting for one, or of another message, is dropped.
  entry_t cts_idx;
  logic   cts_hit;

  assign cts_idx = entry_t'(rx_q.xfer);
  assign cts_hit = rx_cts_q && rx_q.conn_ok && 32'(rx_q.xfer) < ENTRIES && entry_valid[cts_idx]
      && entry_rdv[cts_idx] && entry_rts_out[cts_idx] && !entry_cts[cts_idx]
      && !entry_answered[cts_idx] && entry_conn[cts_idx] == rx_q.conn
      && entry_seq[cts_idx] == rx_q.seq && entry_gen[cts_idx] == rx_q.gen
      && !(sconn_reset && entry_conn[cts_idx] == sconn_reset_idx);

  assign cts_valid = cts_hit;
  assign cts_drop = rx_cts_q && !cts_hit;
  assign cts_entry = XFER_W'(cts_idx);
  assign cts_tracker = rx_q.tracker;

  // RESET OF A CLEARED TRANSFER
  // SCONN_RESET stops a transfer that has had its CTS from cutting more DATA. Its packets
  // already queued still leave in order, so the message counts as sent once the payload packet
  // count queued when the transfer left the ready set has been injected.
  logic [DRAIN_W-1:0] cut_count;
  logic [DRAIN_W-1:0] done_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_count  <= '0;
      done_count <= '0;
    end else begin
      cut_count  <= cut_count + DRAIN_W'(cut_valid);
      done_count <= done_count + DRAIN_W'(payload_done);
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      xfer_stop[e] = sconn_reset && entry_valid[e] && entry_conn[e] == sconn_reset_idx
          && entry_cts[e] && !entry_sent[e];
    end
  end

  // TIMEOUT SCAN
  // One entry is read per cycle and compared the next, so a timeout is seen up to ENTRIES + 2
  // cycles late. An entry whose deadline is written in the read cycle is skipped that round.
  entry_t              scan_idx;
  entry_t              scan_q;
  logic                scan_fresh_q;
  logic   [TIME_W-1:0] deadline_q;
  logic   [TIME_W-1:0] past_deadline;
  logic                timeout_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_idx     <= '0;
      scan_q       <= '0;
      scan_fresh_q <= 1'b0;
    end else begin
      scan_idx <= scan_idx + 1'b1;
      scan_q <= scan_idx;
      scan_fresh_q <= !(sent_valid && sent_entry == XFER_W'(scan_idx))
          && !(rts_sent_valid && rts_sent_entry == XFER_W'(scan_idx));
    end
  end

  always_ff @(posedge clk) deadline_q <= entry_deadline[scan_idx];

  assign past_deadline = now - deadline_q;
  assign timeout_hit = scan_fresh_q && !past_deadline[TIME_W-1] && entry_valid[scan_q]
      && entry_timed[scan_q] && !entry_answered[scan_q]
      && !rx_match[scan_q] && !(cts_hit && cts_idx == scan_q)
      && !(sconn_reset && entry_conn[scan_q] == sconn_reset_idx);

  assign timeout_evt = timeout_hit;

  // COMPLETION RELEASE
  // A rendezvous answered before its CTS sends no DATA, so it completes once its RTS is out.
  // The round-robin pick over the table is registered, and the picked entry stays ready until
  // it is taken, because only its release clears it.
  logic    [ENTRIES-1:0] cpl_ready;
  logic    [ENTRIES-1:0] pick_req;
  logic    [ENTRIES-1:0] pick_grant;
  entry_t                pick_idx;
  logic                  pick_any;
  logic                  pick_load;
  entry_t                cpl_idx;
  logic                  cpl_any;
  logic                  out_load;
  logic                  take_bad;
  logic                  take_entry;
  logic                  prefer_bad;
  ck_cpl_t               entry_cpl;
  logic                  scpl_valid_q;
  ck_cpl_t               scpl_q;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cpl_ready[e] = entry_valid[e] && entry_head[e] && entry_answered[e]
          && (entry_sent[e] || (entry_rdv[e] && entry_rts_out[e] && !entry_cts[e]));
    end
  end

  logic unused_grant;

  assign unused_grant = ^pick_grant;
  assign out_load = !scpl_valid_q || scpl_ready;
  assign take_bad = out_load && bad_valid && (prefer_bad || !cpl_any);
  assign take_entry = out_load && cpl_any && !take_bad;
  assign bad_ready = take_bad;

  assign pick_load = !cpl_any || take_entry;

  always_comb begin
    pick_req = cpl_ready;
    if (take_entry) pick_req[cpl_idx] = 1'b0;
  end

  ck_rr_arb #(
      .N(ENTRIES)
  ) u_cpl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .advance    (pick_load),
      .grant      (pick_grant),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_any <= 1'b0;
      cpl_idx <= '0;
    end else if (pick_load) begin
      cpl_any <= pick_any;
      cpl_idx <= pick_idx;
    end
  end

  always_comb begin
    entry_cpl        = '0;
    entry_cpl.recv   = 1'b0;
    entry_cpl.conn   = entry_conn[cpl_idx];
    entry_cpl.seq    = entry_seq[cpl_idx];
    entry_cpl.tag    = entry_tag[cpl_idx];
    entry_cpl.length = MSG_LEN_W'(entry_last_byte[cpl_idx]) + 1'b1;
    entry_cpl.status = entry_status[cpl_idx];
    if (entry_status[cpl_idx] == ST_OK && entry_read_err[cpl_idx]) entry_cpl.status = ST_READ_ERR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scpl_valid_q <= 1'b0;
      prefer_bad   <= 1'b0;
    end else if (out_load) begin
      scpl_valid_q <= take_bad || take_entry;
      if (take_bad || take_entry) prefer_bad <= take_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (take_bad) scpl_q <= bad_cpl;
    else if (take_entry) scpl_q <= entry_cpl;
  end

  assign scpl_valid = scpl_valid_q;
  assign scpl       = scpl_q;

  // LIST UPDATE
  logic [CONN_W-1:0] free_conn;
  logic              free_tail;
  logic              append_live;

  assign free_conn   = entry_conn[cpl_idx];
  assign free_tail   = take_entry && conn_tail[free_conn] == cpl_idx;

  // An append behind a tail leaving this cycle starts a new list instead.
  assign append_live = conn_live[issue_conn] && !(free_tail && free_conn == issue_conn);

  // TABLE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_valid[e]    <= 1'b0;
        entry_answered[e] <= 1'b0;
        entry_sent[e]     <= 1'b0;
        entry_timed[e]    <= 1'b0;
        entry_read_err[e] <= 1'b0;
        entry_head[e]     <= 1'b0;
        entry_has_next[e] <= 1'b0;
        entry_rdv[e]      <= 1'b0;
        entry_rts_out[e]  <= 1'b0;
        entry_cts[e]      <= 1'b0;
        entry_stop[e]     <= 1'b0;
        entry_drain[e]    <= 1'b0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (sconn_reset && entry_valid[e] && entry_conn[e] == sconn_reset_idx) begin
          entry_answered[e] <= 1'b1;
        end
        if (rx_match[e]) entry_answered[e] <= 1'b1;
        if (timeout_hit && scan_q == entry_t'(e)) entry_answered[e] <= 1'b1;
        if (sent_valid && sent_entry == XFER_W'(e)) begin
          entry_sent[e]  <= 1'b1;
          entry_timed[e] <= msg_timeout != '0;
        end
        if (read_err_valid && read_err_entry == XFER_W'(e)) entry_read_err[e] <= 1'b1;
        if (rts_sent_valid && rts_sent_entry == XFER_W'(e)) begin
          entry_rts_out[e] <= 1'b1;
          entry_timed[e]   <= msg_timeout != '0;
        end
        if (cts_hit && cts_idx == entry_t'(e)) begin
          entry_cts[e]   <= 1'b1;
          entry_timed[e] <= 1'b0;
        end
        // A drain also ends once the transfer's own last packet has been injected, because its
        // earlier packets have left by then. Otherwise the entry could complete and be freed while
        // packets of other transfers, cut after its last one, still hold its drain open.
        if (xfer_stop[e] && !entry_drain[e]) entry_stop[e] <= 1'b1;
        if (entry_stop[e] && !xfer_active[e]) begin
          entry_stop[e]  <= 1'b0;
          entry_drain[e] <= !entry_sent[e] && !(sent_valid && sent_entry == XFER_W'(e));
        end
        if (entry_drain[e] && (entry_mark[e] == done_count || entry_sent[e])) begin
          entry_drain[e] <= 1'b0;
          entry_sent[e]  <= 1'b1;
        end
      end

      if (take_entry) begin
        entry_valid[cpl_idx] <= 1'b0;
        entry_head[cpl_idx]  <= 1'b0;
        if (entry_has_next[cpl_idx]) entry_head[entry_next[cpl_idx]] <= 1'b1;
      end

      if (issue_fire) begin
        entry_valid[alloc_idx]    <= 1'b1;
        entry_answered[alloc_idx] <= 1'b0;
        entry_sent[alloc_idx]     <= 1'b0;
        entry_timed[alloc_idx]    <= 1'b0;
        entry_read_err[alloc_idx] <= 1'b0;
        entry_has_next[alloc_idx] <= 1'b0;
        entry_rdv[alloc_idx]      <= issue_cmd.rdv;
        entry_rts_out[alloc_idx]  <= 1'b0;
        entry_cts[alloc_idx]      <= 1'b0;
        entry_stop[alloc_idx]     <= 1'b0;
        entry_drain[alloc_idx]    <= 1'b0;
        entry_head[alloc_idx]     <= !append_live;
        if (append_live) entry_has_next[conn_tail[issue_conn]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (sconn_reset && entry_valid[e] && !entry_answered[e]
          && entry_conn[e] == sconn_reset_idx) begin
        entry_status[e] <= ST_TIMEOUT;
      end
      if (timeout_hit && scan_q == entry_t'(e)) entry_status[e] <= ST_TIMEOUT;
      if (rx_match[e]) entry_status[e] <= rx_status;
      if (sent_valid && sent_entry == XFER_W'(e)) entry_deadline[e] <= now + TIME_W'(msg_timeout);
      if (rts_sent_valid && rts_sent_entry == XFER_W'(e)) begin
        entry_deadline[e] <= now + TIME_W'(msg_timeout);
      end
      if (entry_stop[e] && !xfer_active[e]) entry_mark[e] <= cut_count;
    end

    if (issue_fire) begin
      entry_conn[alloc_idx]   <= issue_conn;
      entry_seq[alloc_idx]    <= conn_seq[issue_conn];
      entry_gen[alloc_idx]    <= sconn[issue_conn].gen;
      entry_tag[alloc_idx]    <= issue_cmd.tag;
      entry_last_byte[alloc_idx] <= issue_cmd.last_byte;
      if (append_live) entry_next[conn_tail[issue_conn]] <= alloc_idx;
    end
  end

  // CONNECTION STATE
  logic [CONN_W-1:0] timeout_conn;
  logic [CONN_W-1:0] rx_conn;

  logic [ CONNS-1:0] issue_here;
  logic [ CONNS-1:0] rx_here;
  logic [ CONNS-1:0] timeout_here;

  assign timeout_conn = entry_conn[scan_q];
  // A matching entry holds the answer's connection, so the answer names it without a lookup.
  assign rx_conn = rx_q.conn;

  always_comb begin
    for (int c = 0; c < CONNS; c++) begin
      issue_here[c]   = issue_fire && issue_conn == CONN_W'(c);
      rx_here[c]      = rx_hit && rx_conn == CONN_W'(c);
      timeout_here[c] = timeout_hit && timeout_conn == CONN_W'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONNS; c++) begin
        conn_live[c]        <= 1'b0;
        conn_seq[c]         <= '0;
        conn_outstanding[c] <= '0;
        conn_tail[c]        <= '0;
      end
    end else begin
      for (int c = 0; c < CONNS; c++) begin
        if (sconn_reset && sconn_reset_idx == CONN_W'(c)) begin
          conn_seq[c]         <= '0;
          conn_outstanding[c] <= '0;
        end else begin
          conn_outstanding[c] <= conn_outstanding[c] + WINDOW_W'(issue_here[c])
              - WINDOW_W'(rx_here[c]) - WINDOW_W'(timeout_here[c]);
          if (issue_here[c]) conn_seq[c] <= conn_seq[c] + 1'b1;
        end

        if (issue_here[c]) begin
          conn_tail[c] <= alloc_idx;
          conn_live[c] <= 1'b1;
        end else if (free_tail && free_conn == CONN_W'(c)) begin
          conn_live[c] <= 1'b0;
        end
      end
    end
  end

  // IDLE
  logic [ENTRIES-1:0] entry_live;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) entry_live[e] = entry_valid[e];
  end

  assign idle = entry_live == '0 && !scpl_valid_q && !rx_valid_q && !rx_cts_q && !rx_other_q
      && !resp_drop;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                    cpl_in_order;
  logic        [ENTRIES:0] live_count;
  int unsigned             issued       [CONNS][$];

  // Reference order of every connection's messages, kept for the completion check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONNS; c++) issued[c].delete();
    end else begin
      if (scpl_valid && scpl_ready && scpl.status != ST_BAD_CMD && issued[scpl.conn].size() != 0) begin
        void'(issued[scpl.conn].pop_front());
      end
      if (issue_fire) issued[issue_conn].push_back(int'(conn_seq[issue_conn]));
    end
  end

  always_comb begin
    cpl_in_order = 1'b1;
    if (scpl_valid && scpl.status != ST_BAD_CMD) begin
      cpl_in_order = issued[scpl.conn].size() != 0 && issued[scpl.conn][0] == int'(scpl.seq);
    end
  end

  always_comb begin
    live_count = '0;
    for (int e = 0; e < ENTRIES; e++) live_count = live_count + (ENTRIES + 1)'(entry_valid[e]);
  end

  a_cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) scpl_valid |-> cpl_in_order);
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    scpl_valid && !scpl_ready |=> scpl_valid && $stable(
      scpl
  ));
  a_issue_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_fire |-> conn_outstanding[issue_conn] < window_limit(
      sconn[issue_conn].window
  ));
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    conn_outstanding[rx_conn] <= WINDOW_W'(CFG.max_window)
    && conn_outstanding[issue_conn] <= WINDOW_W'(CFG.max_window));
  a_answer_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_hit |-> conn_outstanding[rx_conn] != '0 || sconn_reset);
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_any |-> cpl_ready[cpl_idx]);
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_match));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_fire |-> !entry_valid[alloc_idx]);
  a_cts_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    cts_hit |-> !entry_sent[cts_idx] && !(rts_sent_valid && rts_sent_entry == cts_entry));
  a_rts_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rts_sent_valid |-> entry_valid[entry_t'(rts_sent_entry)] && entry_rdv[entry_t'(rts_sent_entry)]
    && !entry_rts_out[entry_t'(rts_sent_entry)]);
  a_data_after_cts :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_valid && entry_rdv[entry_t'(sent_entry)] |-> entry_cts[entry_t'(sent_entry)]);
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cut_count - done_count <= DRAIN_W'(10));
  a_drain_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_drain[cpl_idx] |-> !xfer_active[cpl_idx] && !cpl_any);
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_count <= (ENTRIES + 1)'(ENTRIES));
`endif

endmodule
