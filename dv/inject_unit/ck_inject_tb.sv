// Unit testbench of the injection side with memory, router input and responder models.
module ck_inject_tb;
  import ck_pkg::*;

  timeunit 1ns; timeprecision 100ps;

`ifdef CK_REDUCED
  localparam ck_cfg_t CFG = ck_reduced_pkg::CK_INJECT_REDUCED_CFG;
`else
  localparam ck_cfg_t CFG = CK_CFG_DEFAULT;
`endif
  localparam int unsigned CONNS_USED = CFG.send_conns < 8 ? CFG.send_conns : 8;
  localparam int unsigned MAX_CYCLES = 400000;

  // SETTINGS
  int unsigned                         seed;
  string                               test_name;
  int unsigned                         read_latency;
  int unsigned                         ar_ready_percent;
  int unsigned                         r_valid_percent;
  int unsigned                         cpl_ready_percent;
  int unsigned                         credit_delay_max;
  int unsigned                         resp_delay_max;
  int unsigned                         nack_percent;
  int unsigned                         drop_percent;
  int unsigned                         error_percent;
  int unsigned                         send_resp_percent;
  int unsigned                         num_msgs;
  int unsigned                         timeout_cycles;
  bit                                  adaptive;
  int unsigned                         eager_max;
  bit                                  all_windows_full;  // every connection gets window 16
  bit                                  gated;  // unit clocked through a gate opened by idle
  bit                                  resp_to_h0;  // responses to send all leave on H0

  // DUT
  logic                                clk;
  logic                                rst_n;
  ck_route_cfg_t                       route_cfg;
  ck_ni_cfg_t                          ni_cfg;
  ck_sconn_t      [CFG.send_conns-1:0] sconn;
  logic                                sconn_reset;
  logic           [        CONN_W-1:0] sconn_reset_idx;
  ck_cmd_req_t                         cmd_req;
  ck_cmd_rsp_t                         cmd_rsp;
  ck_axi_req_t                         axi_req;
  ck_axi_rsp_t                         axi_rsp;
  logic           [     NUM_HOSTS-1:0] inj_valid;
  ck_flit_t       [     NUM_HOSTS-1:0] inj_flit;
  logic           [     NUM_HOSTS-1:0] inj_free_valid;
  ck_vc_t         [     NUM_HOSTS-1:0] inj_free_vc;
  logic                                resp_valid;
  logic                                resp_ready;
  ck_resp_t                            resp;
  logic                                rx_resp_valid;
  ck_resp_t                            rx_resp;
  logic                                scpl_valid;
  logic                                scpl_ready;
  ck_cpl_t                             scpl;
  ck_inject_evt_t                      evt;
  logic                                resp_drop;
  logic                                idle;

  // CLOCK GATE
  // The gate is open while the unit is busy or an input brings work, as the top level gates it.
  logic                                gate_enable;
  logic                                unit_clk;

  assign gate_enable = !gated || !idle || cmd_req.valid || resp_valid || rx_resp_valid
      || sconn_reset;

  ck_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gated_clk  (unit_clk)
  );

  ck_inject #(
      .CFG(CFG)
  ) u_dut (
      .clk            (unit_clk),
      .free_clk       (clk),
      .clk_on         (gate_enable),
      .rst_n          (rst_n),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .sconn          (sconn),
      .sconn_reset    (sconn_reset),
      .sconn_reset_idx(sconn_reset_idx),
      .cmd_req        (cmd_req),
      .cmd_rsp        (cmd_rsp),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .inj_valid      (inj_valid),
      .inj_flit       (inj_flit),
      .inj_free_valid (inj_free_valid),
      .inj_free_vc    (inj_free_vc),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl           (scpl),
      .evt            (evt),
      .resp_drop      (resp_drop),
      .idle           (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycle;
  int unsigned     errors;

  function automatic void fail(input string what);
    errors++;
    $display("%0d ERROR %s", cycle, what);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // MEMORY CONTENTS
  function automatic logic [7:0] mem_byte(input longint unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ 8'h5A);
  endfunction

  function automatic logic [FLIT_W-1:0] mem_beat(input longint unsigned addr);
    logic [FLIT_W-1:0] data;
    for (int i = 0; i < FLIT_BYTES; i++) data[8*i+:8] = mem_byte(addr + longint'(i));
    return data;
  endfunction

  bit error_line[longint unsigned];  // 32-byte lines that answer SLVERR

  // MESSAGES
  typedef struct {
    int unsigned      id;
    int unsigned      qid;
    int unsigned      conn;
    longint unsigned  local_addr;
    longint unsigned  remote_addr;
    int unsigned      length;
    logic [15:0]      tag;
    bit               bad;
    // seen by the router model
    bit               first_seen;
    int unsigned      seq;
    logic [GEN_W-1:0] gen;
    int unsigned      bytes_seen;
    bit               poisoned;
    bit               fate_set;
    ck_status_e       fate;
    bit               completed;
    bit               answered;          // answer shown on rx_resp
    bit               counted;           // held in the window count
    // rendezvous
    bit               rdv;               // longer than EAGER_MAX with adaptive mode on
    bit               force_nack;
    bit               fixed;             // fate set by the scenario, not drawn
    bit               force_drop;        // RTS lost, any CTS comes after cts_extra
    int unsigned      cts_extra;
    bit               rts_seen;
    int unsigned      xfer;
    bit               cts_sent;          // CTS shown on rx_resp
    bit               cts_live;          // CTS shown while the transfer waited for it
    bit               closed;            // answered, timed out or reset before any CTS
    int               tracker;
    longint unsigned  data_first_cycle;
    int unsigned      data_next;         // offset of the next DATA packet
    bit               reset_cut;         // connection reset after the CTS, DATA left to send
    int unsigned      closed_by;         // number of the connection reset that closed it, or 0
    ck_status_e       done_status;
    int unsigned      data_after_reset;
    longint unsigned  done_cycle;
  } msg_t;

  msg_t msgs[$];
  int unsigned pending_cmds[4][$];  // message ids per queue, not yet accepted
  int unsigned bad_expect[$];
  int unsigned conn_order[CONNS_USED][$];  // message ids in sequence order
  int unsigned next_seq[CONNS_USED];
  int unsigned outstanding[CONNS_USED];
  logic [GEN_W-1:0] seq_gen[CONNS_USED];  // generation the sequence count belongs to
  logic [GEN_W-1:0] old_gen[CONNS_USED];
  bit conn_was_reset[CONNS_USED];
  longint unsigned reset_cycle[CONNS_USED];
  int unsigned last_reset[CONNS_USED];  // number of the connection's latest reset
  bit resets_must_close;  // every connection reset has to close a message in flight
  int unsigned resets_applied;
  int unsigned reset_closed_now[$];  // per reset, messages in flight that it closed
  int unsigned reset_closed_late[$];  // per reset, messages issued before it and seen after it
  int unsigned stale_answers;  // ACK or NACK shown for a message closed by a reset
  int unsigned resp_drops;
  longint unsigned gap_cycles;
  longint unsigned accept_cycle[$];
  longint unsigned first_header_latency;
  int unsigned completions;
  int unsigned status_count[8];
  int unsigned expected_completions;
  int unsigned live_msgs;  // first header seen, completion not yet taken
  int xfer_owner[CFG.xfer_entries];
  int tracker_owner[256];
  int unsigned next_tracker;
  int unsigned rts_seen;
  int unsigned data_seen;
  int last_payload_host;  // host port of the last header with payload
  int last_data_msg;
  bit check_interleave;
  longint unsigned interleave_from;
  int unsigned data_vc_count[2];
  bit cts_hold;
  bit cts_reverse;
  int unsigned cts_drop_expect;
  int unsigned cts_drop_seen;

  function automatic void clear_transfers();
    foreach (xfer_owner[i]) xfer_owner[i] = -1;
    foreach (tracker_owner[i]) tracker_owner[i] = -1;
    live_msgs = 0;
    last_payload_host = -1;
    last_data_msg = -1;
  endfunction

  function automatic int unsigned conn_of_remote(input int unsigned remote);
    for (int c = 0; c < CONNS_USED; c++) if (int'(sconn[c].remote_conn) == int'(remote)) return c;
    return 999;
  endfunction

  function automatic bit cmd_is_bad(input msg_t m);
    if (m.conn >= CONNS_USED || !sconn[m.conn].enable) return 1;
    if (m.local_addr[4:0] != 0 || m.remote_addr[4:0] != 0) return 1;
    if (m.length == 0 || m.length > (1 << 20)) return 1;
    return 0;
  endfunction

  function automatic void add_msg(input int unsigned qid, input int unsigned conn,
                                  input longint unsigned local_addr,
                                  input longint unsigned remote_addr, input int unsigned length);
    msg_t m;
    m = '{default: 0, fate: ST_OK, done_status: ST_OK};
    m.id = msgs.size();
    m.qid = qid;
    m.conn = conn;
    m.local_addr = local_addr;
    m.remote_addr = remote_addr;
    m.length = length;
    m.tag = 16'($urandom);
    m.bad = cmd_is_bad(m);
    m.rdv = !m.bad && adaptive && length > eager_max;
    m.tracker = -1;
    msgs.push_back(m);
    pending_cmds[qid].push_back(m.id);
    expected_completions++;
  endfunction

  // A message whose command the driver offers only at the falling edge of the given cycle.
  function automatic int unsigned add_timed_msg(input int unsigned qid, input int unsigned conn,
                                                input longint unsigned local_addr,
                                                input longint unsigned remote_addr,
                                                input int unsigned length,
                                                input longint unsigned when);
    add_msg(qid, conn, local_addr, remote_addr, length);
    void'(pending_cmds[qid].pop_back());
    cmd_at_id = int'(msgs.size() - 1);
    cmd_at_cycle = when;
    return msgs.size() - 1;
  endfunction

  // COMMAND DRIVER
  int unsigned cmd_turn;
  bit          cmd_taken;
  bit          offer_now;  // offer at the next falling edge, without the random pause
  // a command offered in the first cycle after a connection reset (sconn_first_cycle)
  int              first_cmd_id;  // its message, -1 for none
  int unsigned     first_cmd_conn;
  longint unsigned first_cmd_edge;  // value of cycle at the rising edge that samples it first
  longint unsigned first_cmd_accepted;  // value of cycle at the rising edge that takes it
  longint unsigned conn_reset_edge;  // value of cycle at the rising edge that samples the pulse
  int unsigned     first_cmd_offers;
  int unsigned     first_cmd_taken;  // taken at that edge

  always @(posedge clk) begin
    cmd_taken = 0;
    if (rst_n && cmd_req.valid && cmd_rsp.ready) begin
      int unsigned id;
      cmd_taken = 1;
      id = pending_cmds[cmd_req.qid].pop_front();
      accept_cycle.push_back(cycle);
      if (int'(id) == first_cmd_id) first_cmd_accepted = cycle;
      if (msgs[id].bad) bad_expect.push_back(id);
    end
  end

  // In gated runs the driver pauses after a few commands until the unit has been idle for a
  // while, so that its clock stops and each input has to wake it.
  int unsigned burst_left;
  int unsigned quiet_needed;
  int unsigned quiet_seen;

  // A command stays offered, unchanged, until it is taken. A command named by cmd_at_id is added
  // and offered at the falling edge of cycle cmd_at_cycle, whatever else is pending, and no other
  // command is offered while cmd_hold is set.
  bit              cmd_hold;
  int              cmd_at_id;  // message index for the timed command, -1 for none
  longint unsigned cmd_at_cycle;

  always @(negedge clk) begin
    if (!rst_n || !cmd_req.valid || cmd_taken) cmd_req.valid <= 1'b0;
    quiet_seen = rst_n && idle ? quiet_seen + 1 : 0;
    if (gated && burst_left == 0 && quiet_seen >= quiet_needed) begin
      burst_left   = 1 + $urandom % 8;
      quiet_needed = 1 + $urandom % 30;
    end
    if (rst_n && cmd_at_id >= 0 && cycle == cmd_at_cycle) begin
      msg_t         m;
      ck_cmd_desc_t desc;
      m = msgs[cmd_at_id];
      if (cmd_req.valid && !cmd_taken)
        fail($sformatf("command port busy when message %0d is due to be offered", cmd_at_id));
      pending_cmds[m.qid].push_back(m.id);
      desc = '0;
      desc.opcode = OP_PUT;
      desc.conn = CONN_W'(m.conn);
      desc.local_addr = ADDR_W'(m.local_addr);
      desc.remote_addr = ADDR_W'(m.remote_addr);
      desc.length = MSG_LEN_W'(m.length);
      desc.tag = m.tag;
      desc.imm = 32'(m.id);
      cmd_req.valid <= 1'b1;
      cmd_req.qid <= 2'(m.qid);
      cmd_req.desc <= desc;
      cmd_at_id = -1;
    end else if (rst_n && (!cmd_req.valid || cmd_taken) && (!gated || burst_left != 0)
                 && !cmd_hold) begin
      for (int k = 0; k < 4; k++) begin
        int unsigned q;
        q = (cmd_turn + k) % 4;
        if (pending_cmds[q].size() != 0 && (offer_now || chance(80))) begin
          msg_t m;
          m = msgs[pending_cmds[q][0]];
          offer_now = 0;
          if (gated) burst_left--;
          cmd_req.valid <= 1'b1;
          cmd_req.qid <= 2'(q);
          cmd_req.desc <= '0;
          cmd_req.desc.opcode <= OP_PUT;
          cmd_req.desc.conn <= CONN_W'(m.conn);
          cmd_req.desc.local_addr <= ADDR_W'(m.local_addr);
          cmd_req.desc.remote_addr <= ADDR_W'(m.remote_addr);
          cmd_req.desc.length <= MSG_LEN_W'(m.length);
          cmd_req.desc.tag <= m.tag;
          cmd_req.desc.imm <= 32'(m.id);
          break;
        end
      end
      cmd_turn++;
    end
  end

  // AXI MEMORY
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned due;
  } burst_t;

  burst_t          bursts        [$];
  longint unsigned r_busy_cycles;
  longint unsigned measure_start;
  longint unsigned measure_end;

  always @(negedge clk) begin
    axi_rsp.ar_ready <= chance(ar_ready_percent);
    axi_rsp.aw_ready <= 1'b0;
    axi_rsp.w_ready  <= 1'b0;
    axi_rsp.b_valid  <= 1'b0;
    axi_rsp.b        <= '0;
    axi_rsp.r_valid  <= 1'b0;
    axi_rsp.r        <= '0;
    if (bursts.size() != 0 && bursts[0].due <= cycle && chance(r_valid_percent)) begin
      longint unsigned addr;
      addr = bursts[0].addr + 32 * bursts[0].beat;
      axi_rsp.r_valid <= 1'b1;
      axi_rsp.r.data  <= mem_beat(addr);
      axi_rsp.r.resp  <= error_line.exists(addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      axi_rsp.r.last  <= bursts[0].beat + 1 == bursts[0].beats;
      axi_rsp.r.id    <= '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        b.addr  = axi_req.ar.addr;
        b.beats = axi_req.ar.len + 1;
        b.beat  = 0;
        b.due   = cycle + read_latency;
        if (axi_req.ar.addr[4:0] != 0) fail("AR address not beat aligned");
        if (axi_req.ar.len > 7) fail("AR burst longer than 8 beats");
        if (axi_req.ar.size != 3'd5 || axi_req.ar.burst != AXI_BURST_INCR) fail("AR size or burst");
        if ((axi_req.ar.addr & 4095) + 32 * b.beats > 4096) fail("AR burst crosses 4 KB");
        bursts.push_back(b);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (cycle >= measure_start && cycle < measure_end) r_busy_cycles++;
        bursts[0].beat++;
        if (bursts[0].beat == bursts[0].beats) void'(bursts.pop_front());
      end
      if (axi_rsp.r_valid && !axi_req.r_ready) fail("R beat not accepted");
      if (axi_req.aw_valid || axi_req.w_valid) fail("write channel driven");
    end
  end

  // RESPONDER
  typedef struct {
    longint unsigned due;
    int unsigned     id;
    ck_resp_t        resp;
    bit              refused;  // fails the connection check, so the unit must drop it
  } answer_t;

  answer_t answers[$];

  // An answer from the connection's node, which the ejection side passes in dst
  function automatic answer_t answer_for(input int unsigned id, input ck_ptype_e ptype,
                                         input ck_status_e status);
    answer_t a;
    int unsigned c;
    c = msgs[id].conn;
    a.due = 0;
    a.id = id;
    a.refused = 0;
    a.resp = '0;
    a.resp.ptype = ptype;
    a.resp.dst = sconn[c].dst;
    a.resp.conn = CONN_W'(c);
    a.resp.gen = msgs[id].gen;
    a.resp.seq = MSG_SEQ_W'(msgs[id].seq);
    a.resp.status = status;
    return a;
  endfunction

  function automatic void schedule(input int unsigned id, input ck_ptype_e ptype,
                                   input ck_status_e status, input int unsigned extra = 0);
    answer_t a;
    a = answer_for(id, ptype, status);
    a.due = cycle + 1 + extra + ($urandom % (resp_delay_max + 1));
    answers.push_back(a);
  endfunction

  // A CTS that carries the tracker index the message holds
  function automatic answer_t cts_answer(input int unsigned id, input longint unsigned due);
    answer_t a;
    a = answer_for(id, PT_CTS, ST_OK);
    a.due = due;
    a.resp.tracker = TRACKER_W'(msgs[id].tracker);
    a.resp.xfer = XFER_W'(msgs[id].xfer);
    return a;
  endfunction

  // The receiver's tracker index is drawn here, one per transfer.
  function automatic void take_tracker(input int unsigned id);
    int unsigned t;
    for (int k = 0; k < 256; k++) begin
      t = (next_tracker + k) % 256;
      if (tracker_owner[t] == -1) break;
    end
    if (tracker_owner[t] != -1) fail("testbench out of tracker indices");
    next_tracker = t + 1 + $urandom % 3;
    tracker_owner[t] = id;
    msgs[id].tracker = t;
  endfunction

  function automatic void schedule_cts(input int unsigned id, input int unsigned extra);
    answer_t a;
    take_tracker(id);
    a = cts_answer(id, cycle + 1 + extra + ($urandom % (resp_delay_max + 1)));
    if (cts_reverse) answers.push_front(a);
    else answers.push_back(a);
  endfunction

  always @(negedge clk) begin
    rx_resp_valid <= 1'b0;
    rx_resp <= '0;
    for (int i = 0; i < answers.size(); i++) begin
      int unsigned c;
      bit          hold;
      c    = answers[i].resp.conn;
      hold = near_reset(c) || (cts_hold && answers[i].resp.ptype == PT_CTS);
      if (answers[i].due <= cycle && !hold) begin
        int unsigned id;
        id = answers[i].id;
        rx_resp_valid <= 1'b1;
        rx_resp <= answers[i].resp;
        // A refused answer changes no message, and resp_check counts its drops itself.
        if (answers[i].refused) begin
          if (answers[i].resp.ptype == PT_CTS) cts_drop_expect++;
        end else if (answers[i].resp.ptype == PT_CTS) begin
          bit accepted;
          accepted = !msgs[id].closed && !msgs[id].answered && !msgs[id].cts_live;
          if (!accepted) cts_drop_expect++;
          msgs[id].cts_sent = 1;
          msgs[id].cts_live = msgs[id].cts_live || accepted;
        end else begin
          if (msgs[id].closed_by != 0) stale_answers++;
          msgs[id].answered = 1;
          if (msgs[id].rdv && !msgs[id].cts_live) msgs[id].closed = 1;
          if (msgs[id].counted) begin
            msgs[id].counted = 0;
            outstanding[c]--;
          end
        end
        answers.delete(i);
        break;
      end
    end
  end

  // ROUTER HOST INPUTS
  typedef struct {
    bit              active;
    ck_hdr_t         hdr;
    ck_vc_t          vc;
    int unsigned     flits;
    int unsigned     msg;
    int unsigned     offset;
    longint unsigned last_cycle;
  } rx_pkt_t;

  rx_pkt_t         port_pkt     [NUM_HOSTS];
  int unsigned     held         [NUM_HOSTS] [NUM_VCS];
  longint unsigned release_due  [NUM_HOSTS] [      $];
  ck_vc_t          release_vc   [NUM_HOSTS] [      $];
  ck_resp_t        resp_expect  [        $];
  int unsigned     packets_seen;

  function automatic void check_header(input int h, input ck_flit_t flit);
    ck_hdr_t hdr;
    ck_la_t  la;
    logic    host;
    hdr  = ck_hdr_t'(flit.data[191:0]);
    host = ck_pair_host(route_cfg.here, hdr.route.dst);
    if (hdr.route.ptype == PT_DATA) host = 1'(h);
    la = ck_route_la(route_cfg, route_cfg.here, hdr.route.dst, host);
    if (flit.data[255:192] != '0) fail("link region not zero");
    if (hdr.route.src != route_cfg.here) fail("header source");
    if (hdr.route.dst_host != host || h != int'(host))
      fail("host port does not follow the pair rule, or DATA addressed to another port");
    if (hdr.route.la_port != la.port || hdr.route.la_prod != la.prod) fail("lookahead route");
    held[h][flit.vc]++;
    if (held[h][flit.vc] > 10) fail("host input VC over its credits");

    if (ck_ptype_class(hdr.route.ptype) == CLASS_RSP) begin
      ck_resp_t r;
      if (!flit.tail || hdr.route.len != 0) fail("response not header only");
      if (resp_expect.size() == 0) begin
        fail("unexpected response packet");
        return;
      end
      r = resp_expect.pop_front();
      if (hdr.route.ptype != r.ptype || hdr.route.dst != r.dst || hdr.conn != r.conn
          || hdr.gen != r.gen || hdr.seq != r.seq) begin
        fail("response fields");
      end
      if (r.ptype == PT_CTS) begin
        if (flit.vc != ck_vc(CLASS_RSP, KIND_A0)) fail("CTS VC");
        if (!hdr.route.adaptive) fail("CTS not marked adaptive");
        if (hdr.msg.cts.tracker != r.tracker || hdr.msg.cts.xfer != r.xfer) fail("CTS fields");
      end else begin
        if (flit.vc != ck_vc(CLASS_RSP, KIND_D0)) fail("response VC");
        if (hdr.route.adaptive) fail("ACK or NACK marked adaptive");
        if (hdr.msg.ack.status != r.status) fail("response status");
      end
      packets_seen++;
      release_due[h].push_back(cycle + 1 + ($urandom % (credit_delay_max + 1)));
      release_vc[h].push_back(flit.vc);
      return;
    end

    if (hdr.route.ptype == PT_EAGER_FIRST || hdr.route.ptype == PT_RTS) begin
      int unsigned id;
      id = hdr.msg.first.imm;
      if (id >= msgs.size() || msgs[id].bad || msgs[id].first_seen) begin
        fail("first packet of no pending message");
        return;
      end
      if (hdr.route.ptype == PT_RTS) check_rts(h, flit, hdr, id);
      else check_eager_first(h, flit, hdr, id);
    end else if (hdr.route.ptype == PT_EAGER_NEXT) begin
      check_eager_next(h, flit, hdr);
    end else if (hdr.route.ptype == PT_DATA) begin
      check_data(h, flit, hdr);
    end else begin
      fail("unexpected packet type");
    end
  endfunction

  // Sequence, connection and window checks shared by EAGER_FIRST and RTS.
  function automatic void first_of_message(input ck_hdr_t hdr, input int unsigned id);
    int unsigned c;
    c = msgs[id].conn;
    msgs[id].first_seen = 1;
    msgs[id].gen = hdr.gen;
    if (hdr.gen != seq_gen[c]) begin
      seq_gen[c]  = hdr.gen;
      next_seq[c] = 0;
    end
    msgs[id].seq = next_seq[c];
    if (hdr.seq != MSG_SEQ_W'(next_seq[c]))
      fail($sformatf("seq %0d, expected %0d", hdr.seq, next_seq[c]));
    next_seq[c]++;
    conn_order[c].push_back(id);
    if (hdr.conn != sconn[c].remote_conn) fail("remote connection");
    if (hdr.gen != sconn[c].gen && !(conn_was_reset[c] && hdr.gen == old_gen[c]))
      fail("generation");
    if (conn_was_reset[c] && hdr.gen == old_gen[c]) begin
      // Issued before its connection was reset, so it is already closed as timed out.
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_TIMEOUT;
      msgs[id].closed = 1;
      msgs[id].closed_by = last_reset[c];
      if (last_reset[c] != 0) reset_closed_late[last_reset[c]-1]++;
    end else begin
      msgs[id].counted = 1;
      outstanding[c]++;
      if (drop_percent == 0 && outstanding[c] > sconn[c].window) fail("window exceeded");
    end
    live_msgs++;
    // One finished message may wait in the completion port's register after freeing its entry.
    if (live_msgs > CFG.xfer_entries + int'(scpl_valid))
      fail("more messages issued than message entries");
    if (hdr.route.dst != sconn[c].dst) fail("destination");
    if (hdr.msg.first.addr != ADDR_W'(msgs[id].remote_addr)) fail("remote address");
    if (hdr.msg.first.total != MSG_LEN_W'(msgs[id].length)) fail("total length");
  endfunction

  function automatic void start_packet(input int h, input ck_flit_t flit, input ck_hdr_t hdr,
                                       input int unsigned id, input int unsigned offset);
    int unsigned left;
    port_pkt[h].active = 1;
    port_pkt[h].hdr = hdr;
    port_pkt[h].vc = flit.vc;
    port_pkt[h].flits = 0;
    port_pkt[h].last_cycle = cycle;
    port_pkt[h].msg = id;
    port_pkt[h].offset = offset;
    left = msgs[id].length - offset;
    if (hdr.route.len != LEN_W'(left >= 256 ? 8 : (left + 31) / 32)) fail("packet length");
    if (flit.tail) fail("tail on a header with payload");
    last_payload_host = h;
  endfunction

  function automatic void check_eager_first(input int h, input ck_flit_t flit, input ck_hdr_t hdr,
                                            input int unsigned id);
    if (flit.vc != ck_vc(CLASS_REQ, KIND_D0)) fail("request VC");
    if (hdr.route.adaptive) fail("eager packet marked adaptive");
    if (msgs[id].rdv) fail("eager packet of a rendezvous message");
    if (hdr.msg.first.xfer != 0 || hdr.msg.first.rsvd != 0) fail("EAGER_FIRST reserved bits");
    first_of_message(hdr, id);
    start_packet(h, flit, hdr, id, 0);
    if (msgs[id].fixed) return;
    if (!msgs[id].fate_set && chance(nack_percent)) begin
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_NACK;
      schedule(id, PT_NACK, ST_NACK);
    end else if (!msgs[id].fate_set && chance(drop_percent)) begin
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_TIMEOUT;
      // Some lost messages are answered long after their timeout, and the answer must be dropped.
      if (chance(50)) schedule(id, PT_ACK, ST_OK, 2 * ni_cfg.msg_timeout + 200);
    end
  endfunction

  function automatic void check_eager_next(input int h, input ck_flit_t flit, input ck_hdr_t hdr);
    int unsigned c;
    int unsigned id;
    if (flit.vc != ck_vc(CLASS_REQ, KIND_D0)) fail("request VC");
    if (hdr.route.adaptive) fail("eager packet marked adaptive");
    c  = conn_of_remote(hdr.conn);
    id = 0;
    if (c < CONNS_USED) begin
      foreach (conn_order[c][i]) begin
        if (msgs[conn_order[c][i]].seq == hdr.seq) id = conn_order[c][i];
      end
    end
    if (c >= CONNS_USED || msgs[id].seq != hdr.seq || !msgs[id].first_seen || msgs[id].rdv) begin
      fail("next packet of no message");
      return;
    end
    if (hdr.msg.data.offset != msgs[id].bytes_seen) fail("packet offset out of order");
    start_packet(h, flit, hdr, id, hdr.msg.data.offset);
  endfunction

  // An entry is given back when its completion is loaded for the port, so a new message can take
  // it while that completion still waits for the port.
  function automatic bit completion_waiting(input int owner);
    return scpl_valid && !scpl.recv && scpl.status != ST_BAD_CMD
        && scpl.conn == CONN_W'(msgs[owner].conn) && scpl.seq == MSG_SEQ_W'(msgs[owner].seq);
  endfunction

  // The RTS is header only, on the ordered request VC of the pair's host port.
  function automatic void check_rts(input int h, input ck_flit_t flit, input ck_hdr_t hdr,
                                    input int unsigned id);
    int unsigned xfer;
    if (!msgs[id].rdv) fail("RTS of a message that should go eager");
    if (flit.vc != ck_vc(CLASS_REQ, KIND_D0)) fail("RTS VC");
    if (hdr.route.adaptive) fail("RTS marked adaptive");
    if (!flit.tail || hdr.route.len != 0) fail("RTS not header only");
    if (hdr.msg.first.rsvd != 0) fail("RTS reserved bits");
    first_of_message(hdr, id);
    xfer = hdr.msg.first.xfer;
    if (xfer >= CFG.xfer_entries) fail($sformatf("RTS transfer index %0d out of range", xfer));
    else if (xfer_owner[xfer] != -1 && !completion_waiting(xfer_owner[xfer]))
      fail($sformatf("RTS transfer index %0d still held by message %0d", xfer, xfer_owner[xfer]));
    else xfer_owner[xfer] = id;
    msgs[id].rts_seen = 1;
    msgs[id].xfer = xfer;
    rts_seen++;
    packets_seen++;
    release_due[h].push_back(cycle + 1 + ($urandom % (credit_delay_max + 1)));
    release_vc[h].push_back(flit.vc);
    if (msgs[id].fate_set) return;
    if (msgs[id].force_drop) begin
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_TIMEOUT;
      msgs[id].closed = 1;
      if (msgs[id].cts_extra != 0) schedule_cts(id, msgs[id].cts_extra);
    end else if (msgs[id].force_nack || (!msgs[id].fixed && chance(nack_percent))) begin
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_NACK;
      msgs[id].closed = 1;
      schedule(id, PT_NACK, ST_NACK);
    end else if (!msgs[id].fixed && chance(drop_percent)) begin
      msgs[id].fate_set = 1;
      msgs[id].fate = ST_TIMEOUT;
      msgs[id].closed = 1;
      // A CTS that comes after the timeout must be dropped, so no DATA may follow it.
      if (chance(50)) schedule_cts(id, 2 * ni_cfg.msg_timeout + 200);
    end else begin
      schedule_cts(id, msgs[id].cts_extra);
    end
  endfunction

  // DATA: adaptive request VC, host port other than the payload packet before it, tracker and
  // offset of a transfer whose CTS was accepted.
  function automatic void check_data(input int h, input ck_flit_t flit, input ck_hdr_t hdr);
    int id;
    int unsigned c;
    if (flit.vc != ck_vc(CLASS_REQ, KIND_A0) && flit.vc != ck_vc(CLASS_REQ, KIND_A1))
      fail("DATA VC");
    data_vc_count[flit.vc==ck_vc(CLASS_REQ, KIND_A1)]++;
    if (!hdr.route.adaptive) fail("DATA not marked adaptive");
    if (last_payload_host == h) fail("DATA on the host port of the payload packet before it");
    if (hdr.msg.data.rsvd != 0) fail("DATA reserved bits");
    id = tracker_owner[hdr.msg.data.tracker];
    if (id < 0) begin
      fail($sformatf("DATA for tracker %0d, which no transfer holds", hdr.msg.data.tracker));
      return;
    end
    c = msgs[id].conn;
    if (!msgs[id].cts_live) fail($sformatf("DATA of message %0d without an accepted CTS", id));
    if (hdr.route.dst != sconn[c].dst) fail("DATA destination");
    if (hdr.conn != sconn[c].remote_conn || hdr.gen != msgs[id].gen
        || hdr.seq != MSG_SEQ_W'(msgs[id].seq)) begin
      fail("DATA connection, generation or sequence");
    end
    // The previous DATA packet of the message may still be streaming on the other port.
    if (hdr.msg.data.offset != msgs[id].data_next)
      fail($sformatf(
           "DATA offset %0d of message %0d, expected %0d",
           hdr.msg.data.offset,
           id,
           msgs[id].data_next
           ));
    msgs[id].data_next = hdr.msg.data.offset + 256;
    if (msgs[id].completed) fail($sformatf("DATA of message %0d after its completion", id));
    // Only packets queued before the reset may follow it: 8 in the packet queue.
    if (msgs[id].reset_cut) begin
      msgs[id].data_after_reset++;
      if (msgs[id].data_after_reset > 8)
        fail($sformatf(
             "DATA packet %0d of message %0d after its connection reset",
             msgs[id].data_after_reset,
             id
             ));
    end
    if (msgs[id].data_first_cycle == 0) msgs[id].data_first_cycle = cycle;
    if (check_interleave) begin
      int unsigned open;
      open = 0;
      foreach (msgs[i]) if (msgs[i].cts_live && msgs[i].data_next < msgs[i].length) open++;
      if (open >= 2 && id == last_data_msg && cycle > interleave_from)
        fail($sformatf("message %0d sends two DATA packets in a row while %0d are cleared", id, open
             ));
    end
    last_data_msg = id;
    data_seen++;
    start_packet(h, flit, hdr, id, hdr.msg.data.offset);
  endfunction

  function automatic void check_payload(input int h, input ck_flit_t flit);
    int unsigned     id;
    longint unsigned addr;
    bit              bad;
    id   = port_pkt[h].msg;
    addr = msgs[id].local_addr + port_pkt[h].offset + 32 * port_pkt[h].flits;
    bad  = error_line.exists(addr);
    if (flit.head) fail("head inside a packet");
    if (flit.vc != port_pkt[h].vc) fail("payload VC");
    if (flit.poison != bad) fail("poison does not match the read response");
    if (!bad && flit.data != mem_beat(addr)) begin
      fail($sformatf(
           "payload at %0h on H%0d, message %0d offset %0d flit %0d, got %0h",
           addr,
           h,
           id,
           port_pkt[h].offset,
           port_pkt[h].flits,
           flit.data[31:0]
           ));
    end
    if (bad) msgs[id].poisoned = 1;
    port_pkt[h].flits++;
    if (flit.tail != (port_pkt[h].flits == port_pkt[h].hdr.route.len)) fail("tail position");
    if (port_pkt[h].last_cycle + 1 != cycle) gap_cycles += cycle - port_pkt[h].last_cycle - 1;
    port_pkt[h].last_cycle = cycle;
    if (flit.tail) begin
      int unsigned got;
      got = port_pkt[h].offset + 32 * port_pkt[h].flits;
      msgs[id].bytes_seen = got > msgs[id].length ? msgs[id].length : got;
      port_pkt[h].active = 0;
      packets_seen++;
      release_due[h].push_back(cycle + 1 + ($urandom % (credit_delay_max + 1)));
      release_vc[h].push_back(flit.vc);
      if (msgs[id].bytes_seen == msgs[id].length && !msgs[id].fate_set) begin
        msgs[id].fate_set = 1;
        msgs[id].fate = msgs[id].poisoned ? ST_READ_ERR : ST_OK;
        schedule(id, PT_ACK, msgs[id].fate);
      end
    end
  endfunction

  // PACKET EVENTS
  // Every header at the host inputs must be counted once by the pkt_injected event.
  longint unsigned headers_seen;
  longint unsigned headers_counted;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        headers_seen += longint'(inj_valid[h] && inj_flit[h].head);
      end
      headers_counted += longint'(evt.pkt_injected);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (inj_valid[h]) begin
          if (first_header_latency == 0 && inj_flit[h].head) begin
            first_header_latency = cycle - accept_cycle[0];
          end
          if (port_pkt[h].active) check_payload(h, inj_flit[h]);
          else if (!inj_flit[h].head) fail("payload outside a packet");
          else check_header(h, inj_flit[h]);
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      inj_free_valid[h] <= 1'b0;
      inj_free_vc[h] <= '0;
      if (release_due[h].size() != 0 && release_due[h][0] <= cycle) begin
        ck_vc_t vc;
        void'(release_due[h].pop_front());
        vc = release_vc[h].pop_front();
        held[h][vc]--;
        inj_free_valid[h] <= 1'b1;
        inj_free_vc[h] <= vc;
      end
    end
  end

  // RESPONSES TO SEND
  int unsigned resp_to_send;

  always @(negedge clk) begin
    if (!(resp_valid && !resp_ready)) begin
      resp_valid <= 1'b0;
      if (rst_n && resp_to_send != 0 && chance(send_resp_percent)) begin
        ck_resp_t r;
        r = '0;
        case ($urandom % 3)
          0: r.ptype = PT_ACK;
          1: r.ptype = PT_NACK;
          default: r.ptype = PT_CTS;
        endcase
        r.tracker = TRACKER_W'($urandom);
        r.xfer = XFER_W'($urandom);
        r.dst = '{x: 5'($urandom % 4), y: 5'($urandom % 4), z: 5'($urandom % 2)};
        if (resp_to_h0) begin
          r.dst.x[0] = ^{route_cfg.here.x[0], route_cfg.here.y[0], route_cfg.here.z[0],
                         r.dst.y[0], r.dst.z[0]};
        end
        r.conn = CONN_W'($urandom);
        r.gen = GEN_W'($urandom);
        r.seq = MSG_SEQ_W'($urandom);
        r.status = r.ptype == PT_NACK ? ST_NACK : ST_OK;
        resp_valid <= 1'b1;
        resp <= r;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && resp_valid && resp_ready) begin
      resp_expect.push_back(resp);
      resp_to_send--;
    end
  end

  // SEND COMPLETIONS
  always @(negedge clk) scpl_ready <= chance(cpl_ready_percent);

  always @(posedge clk) begin
    if (rst_n && scpl_valid && scpl_ready) begin
      completions++;
      status_count[scpl.status]++;
      if (scpl.recv) fail("receive completion from the injection side");
      if (scpl.status == ST_BAD_CMD) begin
        int unsigned id;
        if (bad_expect.size() == 0) begin
          fail("unexpected refused command");
        end else begin
          id = bad_expect.pop_front();
          if (scpl.tag != msgs[id].tag || scpl.conn != CONN_W'(msgs[id].conn))
            fail("refused command fields");
          msgs[id].completed = 1;
        end
      end else begin
        int unsigned c;
        int unsigned id;
        c = scpl.conn;
        if (c >= CONNS_USED || conn_order[c].size() == 0) begin
          fail("completion of no message");
        end else begin
          id = conn_order[c].pop_front();
          if (scpl.seq != MSG_SEQ_W'(msgs[id].seq)) fail("completion out of sequence");
          if (scpl.tag != msgs[id].tag) fail("completion tag");
          if (scpl.length != MSG_LEN_W'(msgs[id].length)) fail("completion length");
          if (!msgs[id].fate_set) fail("completion before any answer");
          else if (scpl.status != msgs[id].fate) begin
            fail($sformatf(
                 "completion status %s, expected %s (message %0d, conn %0d, seq %0d)",
                 scpl.status.name(),
                 msgs[id].fate.name(),
                 id,
                 c,
                 msgs[id].seq
                 ));
          end
          if (msgs[id].counted) begin
            msgs[id].counted = 0;
            outstanding[c]--;
          end
          if (msgs[id].rdv && msgs[id].cts_live && msgs[id].bytes_seen != msgs[id].length
              && !msgs[id].reset_cut) begin
            fail($sformatf("completion of message %0d before its last DATA packet", id));
          end
          for (int h = 0; h < NUM_HOSTS; h++) begin
            if (port_pkt[h].active && port_pkt[h].msg == id)
              fail($sformatf("completion of message %0d inside one of its packets", id));
          end
          msgs[id].done_cycle = cycle;
          msgs[id].done_status = scpl.status;
          if (msgs[id].rdv && !msgs[id].rts_seen) fail("rendezvous completion without an RTS");
          if (msgs[id].rdv && msgs[id].xfer < CFG.xfer_entries
              && xfer_owner[msgs[id].xfer] == int'(id)) begin
            xfer_owner[msgs[id].xfer] = -1;
          end
          if (msgs[id].tracker >= 0) tracker_owner[msgs[id].tracker] = -1;
          if (live_msgs != 0) live_msgs--;
          msgs[id].completed = 1;
        end
      end
    end
  end

  // CONNECTION RESETS
  longint unsigned conn_reset_at  [$];
  int unsigned     conn_reset_conn[$];

  // Answers of a connection are held back from three cycles before its reset to three cycles
  // after, so each lands clearly before or after it. The scheduled time is used before the reset,
  // because the answer and the reset are driven at the same falling edge.
  function automatic bit near_reset(input int unsigned c);
    if (conn_was_reset[c] && cycle <= reset_cycle[c] + 3) return 1;
    foreach (conn_reset_at[k]) begin
      if (conn_reset_conn[k] == c && conn_reset_at[k] <= cycle + 3) return 1;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    sconn_reset <= 1'b0;
    if (rst_n && conn_reset_at.size() != 0 && conn_reset_at[0] == cycle) begin
      int unsigned c;
      int unsigned flushed;
      flushed = 0;
      void'(conn_reset_at.pop_front());
      c = conn_reset_conn.pop_front();
      sconn_reset <= 1'b1;
      sconn_reset_idx <= CONN_W'(c);
      conn_was_reset[c] = 1;
      reset_cycle[c] = cycle;
      old_gen[c] = sconn[c].gen;
      sconn[c].gen = sconn[c].gen + 1'b1;
      outstanding[c] = 0;
      resets_applied++;
      last_reset[c] = resets_applied;
      foreach (msgs[i]) begin
        if (msgs[i].conn == c && msgs[i].first_seen && !msgs[i].answered && !msgs[i].completed
            && !msgs[i].bad && msgs[i].closed_by == 0) begin
          msgs[i].fate_set = 1;
          msgs[i].fate = ST_TIMEOUT;
          msgs[i].counted = 0;
          msgs[i].closed = 1;
          msgs[i].reset_cut = msgs[i].rdv && msgs[i].cts_live && msgs[i].data_next < msgs[i].length;
          msgs[i].closed_by = resets_applied;
          flushed++;
        end
      end
      reset_closed_now.push_back(flushed);
      reset_closed_late.push_back(0);
      $display("%0d connection %0d reset, %0d messages closed", cycle, c, flushed);
      if (resets_must_close && flushed == 0)
        fail($sformatf("connection %0d reset closed no message in flight", c));
    end
  end

  // A message whose first header has left and that has no answer yet, so a reset must close it
  function automatic bit in_flight(input int unsigned c);
    foreach (msgs[i]) begin
      if (msgs[i].conn == c && msgs[i].first_seen && !msgs[i].answered && !msgs[i].completed
          && !msgs[i].bad && msgs[i].closed_by == 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // The reset is placed once the connection has a message in flight, from the given cycle on.
  // Answers of the connection are held from the cycle it is scheduled, so the message is still
  // unanswered when the reset is applied two cycles later. A message is then added on the
  // connection, so that the numbering from zero under the new generation is seen.
  task automatic reset_in_flight(input longint unsigned from, input int unsigned c);
    while (cycle < from) @(posedge clk);
    while (!in_flight(c)) begin
      @(posedge clk);
      if (cycle > from + 50000) begin
        fail($sformatf("no message in flight on connection %0d to reset", c));
        return;
      end
    end
    conn_reset_at.push_back(cycle + 2);
    conn_reset_conn.push_back(c);
    while (conn_reset_at.size() != 0) @(posedge clk);
    add_msg($urandom % 4, c, 64'hF0_0000 + 64'h1_0000 * resets_applied,
            64'hE800_0000 + 64'h1_0000 * resets_applied, 1 + $urandom % 3000);
  endtask

  // Every message closed by a reset completes with TIMEOUT. With MSG_TIMEOUT zero no message can
  // time out otherwise, and every answer of a closed message is dropped and counted.
  task automatic check_resets_took_effect();
    int unsigned closed;
    int unsigned timed_out[];
    timed_out = new[resets_applied];
    foreach (msgs[i]) begin
      if (msgs[i].closed_by != 0 && msgs[i].completed && msgs[i].done_status == ST_TIMEOUT)
        timed_out[msgs[i].closed_by-1]++;
    end
    closed = 0;
    foreach (reset_closed_now[k]) begin
      $display("reset %0d: %0d closed in flight, %0d issued before and seen after, %0d TIMEOUT",
               k + 1, reset_closed_now[k], reset_closed_late[k], timed_out[k]);
      if (reset_closed_now[k] == 0) fail($sformatf("reset %0d closed no message in flight", k + 1));
      if (timed_out[k] != reset_closed_now[k] + reset_closed_late[k])
        fail($sformatf("reset %0d: not every message it closed completed with TIMEOUT", k + 1));
      closed += reset_closed_now[k] + reset_closed_late[k];
    end
    if (resets_applied == 0) fail("no connection reset applied");
    if (timeout_cycles == 0 && drop_percent == 0 && status_count[ST_TIMEOUT] != closed)
      fail($sformatf("%0d TIMEOUT completions, but %0d messages closed by resets",
                     status_count[ST_TIMEOUT], closed));
    $display("answers of closed messages: %0d shown, %0d dropped and counted", stale_answers,
             resp_drops);
    if (resp_drops != stale_answers)
      fail($sformatf("%0d responses dropped, expected %0d", resp_drops, stale_answers));
    for (int c = 0; c < CONNS_USED; c++) begin
      bit renumbered;
      if (!conn_was_reset[c]) continue;
      renumbered = 0;
      foreach (msgs[i]) begin
        if (msgs[i].conn == c && msgs[i].first_seen && msgs[i].gen == sconn[c].gen
            && msgs[i].seq == 0)
          renumbered = 1;
      end
      if (!renumbered)
        fail($sformatf("no message of connection %0d seen under its new generation", c));
    end
  endtask

  // IDLE
  // The unit may not claim to be idle in a cycle in which it offers or owes anything. Checked
  // between edges, once the state taken at the last edge shows in idle.
  longint unsigned idle_cycles;
  longint unsigned gated_cycles;
  int unsigned     wakes        [4];  // command, response to send, response received, reset

  always @(negedge clk) begin
    if (rst_n) begin
      if (!gate_enable) gated_cycles++;
      if (idle && (inj_valid != '0 || axi_req.ar_valid || scpl_valid || bursts.size() != 0))
        fail("idle while a flit, a read or a completion is offered or a read is outstanding");
      if (idle && (port_pkt[0].active || port_pkt[1].active)) fail("idle inside a packet");
      if (idle && resp_expect.size() != 0) fail("idle while holding a response to send");
      if (idle) idle_cycles++;
    end
  end

  // Inputs change at the falling edge, so the wake terms are sampled after they settle.
  always @(negedge clk) begin
    #0.5;
    if (rst_n && gated && idle) begin
      if (cmd_req.valid) wakes[0]++;
      if (resp_valid) wakes[1]++;
      if (rx_resp_valid) wakes[2]++;
      if (sconn_reset) wakes[3]++;
    end
  end

  // BLOCK RESET
  // The reset falls at a falling edge from the given cycle on where a payload read is outstanding
  // and a packet is partly sent, both as seen at the ports after the last rising edge.
  task automatic block_reset_in_flight(input longint unsigned from);
    int unsigned live;
    int          host;
    do begin
      @(negedge clk);
      if (cycle > from + 50000) begin
        fail("no read outstanding while a packet was partly sent, block reset not applied");
        return;
      end
    end while (cycle < from || bursts.size() == 0 || !(port_pkt[0].active || port_pkt[1].active));
    live = 0;
    foreach (msgs[i]) live += int'(msgs[i].first_seen && !msgs[i].completed && !msgs[i].bad);
    host = port_pkt[0].active ? 0 : 1;
    $display("%0d block reset: %0d reads outstanding, %0d messages in flight", cycle,
             bursts.size(), live);
    $display("%0d message %0d cut at payload flit %0d of %0d on H%0d", cycle, port_pkt[host].msg,
             port_pkt[host].flits, port_pkt[host].hdr.route.len, host);
    if (live == 0) fail("block reset with no message in flight");
    block_reset();
  endtask

  // Everything in flight is forgotten, as the router and the memory are reset with the block.
  task automatic block_reset();
    rst_n = 1'b0;
    foreach (msgs[i]) msgs[i].completed = 1;
    for (int q = 0; q < 4; q++) pending_cmds[q].delete();
    bad_expect.delete();
    answers.delete();
    bursts.delete();
    resp_expect.delete();
    resp_to_send = 0;
    for (int c = 0; c < CONNS_USED; c++) begin
      conn_order[c].delete();
      next_seq[c] = 0;
      outstanding[c] = 0;
      seq_gen[c] = sconn[c].gen;
      conn_was_reset[c] = 0;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      port_pkt[h].active = 0;
      release_due[h].delete();
      release_vc[h].delete();
      for (int vc = 0; vc < NUM_VCS; vc++) held[h][vc] = 0;
    end
    completions = 0;
    expected_completions = 0;
    headers_seen = 0;
    headers_counted = 0;
    clear_transfers();
    repeat (4) begin
      @(posedge clk);
      if (cmd_rsp.ready || axi_req.ar_valid || inj_valid != '0 || resp_ready || scpl_valid) begin
        fail("port open in reset");
      end
    end
    @(negedge clk);
  endtask

  // A command is offered from the release on and must be taken within six rising edges of it.
  // The reset synchronizer sits above this unit, so the bound of the block is an upper bound here.
  task automatic block_release();
    bit taken;
    rst_n = 1'b1;
    offer_now = 1;
    taken = 0;
    for (int edge_count = 1; edge_count <= 6 && !taken; edge_count++) begin
      @(posedge clk);
      taken = cmd_req.valid && cmd_rsp.ready;
      if (taken) $display("%0d command taken at rising edge %0d after the release", cycle,
                          edge_count);
    end
    if (!taken) fail("command offered at the release of reset not taken within six rising edges");
  endtask

  // CONFIGURATION
  task automatic configure();
    route_cfg = '0;
    route_cfg.here = '{x: 5'd1, y: 5'd2, z: 5'd1};
    route_cfg.ring = {6'd2, 6'd4, 6'd4};
    route_cfg.dateline = {5'd1, 5'd3, 5'd3};
    route_cfg.adaptive_en = adaptive;
    ni_cfg = '0;
    ni_cfg.eager_max = MSG_LEN_W'(eager_max);
    ni_cfg.msg_timeout = 24'(timeout_cycles);
    sconn = '0;
    for (int c = 0; c < CONNS_USED; c++) begin
      seq_gen[c] = GEN_W'(c ^ 5);
      sconn[c].enable = c != CONNS_USED - 1;
      sconn[c].dst = '{x: 5'(c % 4), y: 5'((c / 2) % 4), z: 5'((c / 4) % 2)};
      sconn[c].remote_conn = CONN_W'(c + 20);
      sconn[c].window = 5'(c == 0 ? 1 : (c == 1 ? 16 : 2 + c));
      if (all_windows_full) sconn[c].window = 5'd16;
      sconn[c].gen = GEN_W'(c ^ 5);
    end
  endtask

  // SCENARIOS
  // One message of each length, spread over the queues and the enabled connections
  task automatic sized_msgs(input int unsigned lengths[], input longint unsigned local_step,
                            input longint unsigned remote_step);
    foreach (lengths[i]) begin
      add_msg(i % 4, i % (CONNS_USED - 1), 64'h1_0000 + local_step * i + 64'h0fe0 * (i % 2),
              64'h8000_0000 + remote_step * i, lengths[i]);
    end
  endtask

  task automatic directed();
    int unsigned lengths[] = '{1, 32, 33, 256, 257, 8192, 4000, 100};
    sized_msgs(lengths, 64'h3000, 64'h4000);
    // Refused: misaligned, oversized, empty, disabled connection, connection out of range.
    add_msg(1, 2, 64'h2_0010, 64'h9000_0000, 64);
    add_msg(2, 3, 64'h2_0000, 64'h9000_0004, 64);
    add_msg(3, 4, 64'h2_0000, 64'h9000_0000, (1 << 20) + 1);
    add_msg(0, 4, 64'h2_0000, 64'h9000_0000, 0);
    add_msg(1, CONNS_USED - 1, 64'h2_0000, 64'h9000_0000, 64);
    add_msg(2, 40, 64'h2_0000, 64'h9000_0000, 64);
    // A read error on beat 3 of the second packet of one message.
    error_line[64'h5_0000+256+96] = 1;
    add_msg(0, 5, 64'h5_0000, 64'h9100_0000, 1024);
    add_msg(0, 1 << 0, 64'h6_0000, 64'h9200_0000, 1 << 20);
  endtask

  task automatic random_mix();
    for (int i = 0; i < num_msgs; i++) begin
      int unsigned length;
      int unsigned conn;
      longint unsigned local_addr;
      case ($urandom % 4)
        0: length = 1 + $urandom % 64;
        1: length = 1 + $urandom % 512;
        2: length = 1 + $urandom % 3000;
        default: length = 256 * (1 + $urandom % 8);
      endcase
      conn = $urandom % (CONNS_USED - 1);
      local_addr = 64'h10_0000 + 64'h1_0000 * i + 32 * ($urandom % 256);
      if (chance(error_percent)) error_line[local_addr+32*($urandom%((length+31)/32))] = 1;
      add_msg($urandom % 4, conn, local_addr, 64'hA000_0000 + 64'h1_0000 * i, length);
      if (chance(3)) add_msg($urandom % 4, conn, local_addr + 8, 64'hA000_0000, 64);
    end
  endtask

  // Long messages to the two host parities in turn keep both ports and the read channel busy.
  task automatic throughput();
    for (int i = 0; i < num_msgs; i++) begin
      add_msg(i % 4, (i % 2) ? 3 : 1, 64'h100_0000 + 64'h10_0000 * i, 64'hB000_0000, 16384);
    end
  endtask

  // RENDEZVOUS SCENARIOS
  // Lengths around EAGER_MAX (1024), a read error inside DATA, split bursts at 4 KB and a long
  // transfer, on connections of both host parities.
  task automatic rdv_directed();
    int unsigned lengths[] = '{1024, 1025, 4096, 9000, 300, 65536, 2048, 1100};
    sized_msgs(lengths, 64'h2_0000, 64'h4_0000);
    error_line[64'h30_0000+1024+64] = 1;
    add_msg(1, 3, 64'h30_0000, 64'h9100_0000, 5000);
  endtask

  // Six transfers whose CTS come back in reverse order once all six RTS are out.
  task automatic rdv_order();
    cts_hold = 1;
    cts_reverse = 1;
    for (int i = 0; i < 6; i++) begin
      add_msg(i % 4, 1 + i, 64'h40_0000 + 64'h10_0000 * i, 64'hC000_0000 + 64'h10_0000 * i,
              8192 + 256 * i);
    end
    while (rts_seen < 6) @(posedge clk);
    repeat (50) @(posedge clk);
    if (data_seen != 0) fail("DATA before any CTS");
    interleave_from = cycle + 400;
    check_interleave = 1;
    cts_hold = 0;
  endtask

  // A refused RTS completes with NACK and the connection goes on. Connection 0 has window 1.
  task automatic rdv_nack();
    int unsigned first;
    first = msgs.size();
    add_msg(0, 0, 64'h50_0000, 64'hD000_0000, 2048);
    add_msg(0, 0, 64'h51_0000, 64'hD010_0000, 2048);
    add_msg(0, 0, 64'h52_0000, 64'hD020_0000, 200);
    add_msg(0, 0, 64'h53_0000, 64'hD030_0000, 4096);
    add_msg(0, 0, 64'h54_0000, 64'hD040_0000, 1500);
    for (int i = 0; i < 5; i++) msgs[first+i].fixed = 1;
    msgs[first].force_nack   = 1;
    msgs[first+3].force_nack = 1;
    // More refused transfers than entries, so every NACK must free its entry.
    for (int i = 0; i < 150; i++) begin
      int unsigned conn;
      conn = 1 + $urandom % (CONNS_USED - 2);
      add_msg($urandom % 4, conn, 64'h60_0000 + 64'h1_0000 * i, 64'hE000_0000 + 64'h1_0000 * i,
              300 + $urandom % 1500);
    end
  endtask

  // With every CTS held back, issue stops when the 64 entries are taken.
  task automatic rdv_full();
    cts_hold = 1;
    for (int i = 0; i < 100; i++) begin
      add_msg(i % 4, i % (CONNS_USED - 1), 64'h80_0000 + 64'h1000 * i, 64'hF000_0000 + 64'h1000 * i,
              512);
    end
    while (rts_seen < CFG.xfer_entries && cycle < 20000) @(posedge clk);
    repeat (500) @(posedge clk);
    $display("%0d RTS out with every CTS held back", rts_seen);
    if (rts_seen != CFG.xfer_entries)
      fail($sformatf("%0d RTS out, expected one per message entry (%0d)", rts_seen, CFG.xfer_entries
           ));
    if (data_seen != 0) fail("DATA before any CTS");
    cts_hold = 0;
  endtask

  // A CTS that arrives after its transfer timed out is dropped, also while the timed-out message
  // still waits behind an earlier message of its connection, and also after it has completed.
  task automatic rdv_late();
    int unsigned first;
    first = msgs.size();
    add_msg(0, 1, 64'h70_0000, 64'hD100_0000, 16384);
    add_msg(0, 1, 64'h71_0000, 64'hD200_0000, 8192);
    add_msg(0, 1, 64'h72_0000, 64'hD300_0000, 1024);
    add_msg(1, 2, 64'h73_0000, 64'hD400_0000, 8192);
    for (int i = 0; i < 4; i++) msgs[first+i].fixed = 1;
    msgs[first].cts_extra = timeout_cycles - 200;
    msgs[first+1].force_drop = 1;
    msgs[first+1].cts_extra = timeout_cycles + 150;
    msgs[first+3].force_drop = 1;
    msgs[first+3].cts_extra = timeout_cycles + 500;
  endtask

  // ANSWERS THAT FAIL THE CONNECTION CHECK
  // An ACK, a NACK and a CTS arrive from a node other than the connection's, once for each
  // coordinate that differs, and then from the right node on a connection whose enable is
  // clear. Each must be dropped and counted, ACK and NACK on resp_drop and CTS as cts_drop, and
  // must leave its message unanswered. Once the connections are enabled again the answers from
  // the right node complete the messages, and nothing more is dropped.
  localparam int unsigned DROP_LIMIT = 100;  // cycles from an answer to its drop count
  localparam int unsigned DROP_QUIET = 400;  // cycles watched after the last dropped answer

  function automatic ck_xyz_t other_node(input ck_xyz_t node, input int unsigned dimension);
    ck_xyz_t other;
    other = node;
    case (dimension)
      0: other.x = other.x ^ 5'd1;
      1: other.y = other.y ^ 5'd1;
      default: other.z = other.z ^ 5'd1;
    endcase
    return other;
  endfunction

  function automatic answer_t answer_of(input int unsigned id, input ck_ptype_e ptype);
    if (ptype == PT_CTS) return cts_answer(id, 0);
    return answer_for(id, ptype, ptype == PT_NACK ? ST_NACK : ST_OK);
  endfunction

  // Shows one answer at the next falling edge and waits until it has been driven.
  task automatic show_answer(input answer_t a);
    longint unsigned start;
    a.due = cycle;
    answers.push_back(a);
    start = cycle;
    while (answers.size() != 0 && cycle < start + DROP_LIMIT) @(posedge clk);
    if (answers.size() != 0) fail("answer never driven");
    @(posedge clk);
  endtask

  task automatic expect_drop(input answer_t a, input string what);
    int unsigned     resp_before;
    int unsigned     cts_before;
    int unsigned     seen;
    longint unsigned start;
    bit              cts;
    cts = a.resp.ptype == PT_CTS;
    resp_before = resp_drops;
    cts_before = cts_drop_seen;
    show_answer(a);
    start = cycle;
    do begin
      @(posedge clk);
      seen = cts ? cts_drop_seen - cts_before : resp_drops - resp_before;
    end while (seen == 0 && cycle < start + DROP_LIMIT);
    repeat (2) @(posedge clk);
    $display("%0d %s of message %0d, %s: %0d resp_drop, %0d cts_drop", cycle, a.resp.ptype.name(),
             a.id, what, resp_drops - resp_before, cts_drop_seen - cts_before);
    if (resp_drops - resp_before != int'(!cts) || cts_drop_seen - cts_before != int'(cts))
      fail($sformatf("%s of message %0d, %s: %0d resp_drop and %0d cts_drop, expected %0d and %0d",
                     a.resp.ptype.name(), a.id, what, resp_drops - resp_before,
                     cts_drop_seen - cts_before, !cts, cts));
  endtask

  task automatic check_unanswered(input int unsigned ids[6], input int unsigned data_before,
                                  input string what);
    foreach (ids[k]) begin
      if (msgs[ids[k]].completed)
        fail($sformatf("message %0d completed with %s %s", ids[k], msgs[ids[k]].done_status.name(),
                       what));
    end
    if (data_seen != data_before) fail($sformatf("DATA sent %s", what));
  endtask

  // The answer kind of message k in these tests, and its connection and length. Message k and
  // message 3 + k take the same kind.
  localparam ck_ptype_e RESP_KINDS[3] = '{PT_ACK, PT_NACK, PT_CTS};
  localparam int unsigned RESP_CONNS[6] = '{3, 5, 1, 4, 6, 2};
  localparam int unsigned RESP_LENGTHS[6] = '{512, 200, 4096, 300, 64, 2000};

  // Every message waits for its answer: eager ones fully sent, rendezvous ones with the RTS out
  task automatic wait_for_answers(output int unsigned ids[6]);
    longint unsigned start;
    // The gated driver pauses after a burst until the unit is idle, which it never is while a
    // message waits for its answer, so the six commands are offered in one burst.
    if (gated) burst_left = $size(ids);
    foreach (ids[k]) begin
      ids[k] = msgs.size();
      add_msg(k % 4, RESP_CONNS[k], 64'h100_0000 + 64'h10_0000 * k,
              64'hB000_0000 + 64'h10_0000 * k, RESP_LENGTHS[k]);
      msgs[ids[k]].fixed = 1;
      msgs[ids[k]].fate_set = 1;
      msgs[ids[k]].fate = RESP_KINDS[k%3] == PT_NACK ? ST_NACK : ST_OK;
    end

    start = cycle;
    while (cycle < start + 20000) begin
      bit waiting;
      waiting = 1;
      foreach (ids[k]) begin
        if (msgs[ids[k]].rdv != (RESP_KINDS[k%3] == PT_CTS)) waiting = 0;
        else if (msgs[ids[k]].rdv ? !msgs[ids[k]].rts_seen
                                  : msgs[ids[k]].bytes_seen != msgs[ids[k]].length)
          waiting = 0;
      end
      if (waiting) break;
      @(posedge clk);
    end
    foreach (ids[k]) begin
      if (msgs[ids[k]].rdv != (RESP_KINDS[k%3] == PT_CTS))
        fail($sformatf("message %0d of %0d bytes not sent as expected", ids[k], RESP_LENGTHS[k]));
      else if (msgs[ids[k]].rdv ? !msgs[ids[k]].rts_seen
                                : msgs[ids[k]].bytes_seen != msgs[ids[k]].length)
        fail($sformatf("message %0d not waiting for its answer", ids[k]));
      if (msgs[ids[k]].rdv) take_tracker(ids[k]);
    end
  endtask

  // The right answers complete the messages, a CTS after its DATA with an ACK, and nothing more
  // is dropped.
  task automatic answer_from_node(input int unsigned ids[6], input int unsigned data_before);
    longint unsigned answered[6];
    longint unsigned start;
    int unsigned     resp_total;
    int unsigned     cts_total;
    check_unanswered(ids, data_before, "before the answers from the right node");
    resp_total = resp_drops;
    cts_total  = cts_drop_seen;
    foreach (ids[k]) begin
      show_answer(answer_of(ids[k], RESP_KINDS[k%3]));
      answered[k] = cycle;
    end
    foreach (ids[k]) begin
      if (!msgs[ids[k]].rdv) continue;
      start = cycle;
      while (msgs[ids[k]].bytes_seen != msgs[ids[k]].length && cycle < start + 20000)
        @(posedge clk);
      if (msgs[ids[k]].bytes_seen != msgs[ids[k]].length)
        fail($sformatf("message %0d sent %0d of %0d bytes after its CTS", ids[k],
                       msgs[ids[k]].bytes_seen, msgs[ids[k]].length));
      show_answer(answer_of(ids[k], PT_ACK));
      answered[k] = cycle;
    end
    start = cycle;
    while (completions < expected_completions && cycle < start + 20000) @(posedge clk);
    foreach (ids[k]) begin
      if (!msgs[ids[k]].completed) continue;
      $display("message %0d on connection %0d: %s, %0d cycles after the answer from its node",
               ids[k], RESP_CONNS[k], msgs[ids[k]].done_status.name(),
               longint'(msgs[ids[k]].done_cycle - answered[k]));
      if (msgs[ids[k]].done_cycle < answered[k])
        fail($sformatf("message %0d completed before the answer from its node", ids[k]));
    end
    repeat (DROP_QUIET) @(posedge clk);
    if (resp_drops != resp_total || cts_drop_seen != cts_total)
      fail($sformatf("%0d resp_drop and %0d cts_drop for answers from the right node",
                     resp_drops - resp_total, cts_drop_seen - cts_total));
  endtask

  // The drops counted since the given totals, checked after a quiet stretch
  task automatic check_drop_totals(input int unsigned resp_total, input int unsigned cts_total,
                                   input int unsigned resp_expected,
                                   input int unsigned cts_expected, input string what);
    if (resp_drops - resp_total != resp_expected || cts_drop_seen - cts_total != cts_expected)
      fail($sformatf("%0d resp_drop and %0d cts_drop for %s, expected %0d and %0d",
                     resp_drops - resp_total, cts_drop_seen - cts_total, what, resp_expected,
                     cts_expected));
  endtask

  // Message k meets answers from another node and message 3 + k its disabled connection.
  task automatic resp_check();
    int unsigned ids[6];
    int unsigned resp_total;
    int unsigned cts_total;
    int unsigned data_before;
    wait_for_answers(ids);
    if (errors != 0) return;
    resp_total  = resp_drops;
    cts_total   = cts_drop_seen;
    data_before = data_seen;

    // Answers from another node
    for (int k = 0; k < 3; k++) begin
      for (int dimension = 0; dimension < 3; dimension++) begin
        answer_t a;
        a = answer_of(ids[k], RESP_KINDS[k]);
        a.resp.dst = other_node(sconn[RESP_CONNS[k]].dst, dimension);
        a.refused = 1;
        expect_drop(a, $sformatf("source %0d.%0d.%0d instead of %0d.%0d.%0d", a.resp.dst.x,
                                 a.resp.dst.y, a.resp.dst.z, sconn[RESP_CONNS[k]].dst.x,
                                 sconn[RESP_CONNS[k]].dst.y, sconn[RESP_CONNS[k]].dst.z));
      end
    end

    // Answers from the right node on disabled connections
    @(negedge clk);
    for (int k = 3; k < 6; k++) sconn[RESP_CONNS[k]].enable = 1'b0;
    repeat (2) @(posedge clk);
    for (int k = 3; k < 6; k++) begin
      answer_t a;
      a = answer_of(ids[k], RESP_KINDS[k-3]);
      a.refused = 1;
      expect_drop(a, $sformatf("connection %0d disabled", RESP_CONNS[k]));
    end
    repeat (DROP_QUIET) @(posedge clk);
    check_unanswered(ids, data_before, "after answers that fail the connection check");
    check_drop_totals(resp_total, cts_total, 8, 4, "the refused answers");

    // The right answers once every connection is enabled again
    @(negedge clk);
    for (int k = 3; k < 6; k++) sconn[RESP_CONNS[k]].enable = 1'b1;
    repeat (2) @(posedge clk);
    answer_from_node(ids, data_before);
  endtask

  // ANSWERS OF A REPLACED GENERATION
  // Software writes a new generation into the table entry of each waiting message's connection
  // without resetting it. The message keeps the generation it was issued with, so its ACK, NACK
  // or CTS now fails the connection check and must be dropped and counted, and the message must
  // go on waiting. Once the old generation is written back, the same answers pass and complete
  // the messages with their own status.
  task automatic resp_gen();
    int unsigned      ids        [6];
    logic [GEN_W-1:0] issued_gen [6];
    logic [GEN_W-1:0] written_gen[6];
    int unsigned      resp_total;
    int unsigned      cts_total;
    int unsigned      data_before;
    wait_for_answers(ids);
    if (errors != 0) return;
    resp_total  = resp_drops;
    cts_total   = cts_drop_seen;
    data_before = data_seen;

    // Messages 0 to 2 see the next generation and messages 3 to 5 one eight away.
    @(negedge clk);
    foreach (ids[k]) begin
      issued_gen[k] = msgs[ids[k]].gen;
      if (issued_gen[k] != sconn[RESP_CONNS[k]].gen)
        fail($sformatf("message %0d issued with generation %0d, table holds %0d", ids[k],
                       issued_gen[k], sconn[RESP_CONNS[k]].gen));
      written_gen[k] = k < 3 ? issued_gen[k] + 1'b1 : issued_gen[k] ^ GEN_W'(8);
      sconn[RESP_CONNS[k]].gen = written_gen[k];
    end
    repeat (2) @(posedge clk);
    foreach (ids[k]) begin
      answer_t a;
      a = answer_of(ids[k], RESP_KINDS[k%3]);
      if (a.resp.gen != issued_gen[k]) fail("answer not of the message's generation");
      a.refused = 1;
      expect_drop(a, $sformatf("generation %0d, table rewritten to %0d", a.resp.gen,
                               written_gen[k]));
    end
    repeat (DROP_QUIET) @(posedge clk);
    check_unanswered(ids, data_before, "after answers of a replaced generation");
    check_drop_totals(resp_total, cts_total, 4, 2, "answers of a replaced generation");

    // The right answers once the old generations are written back
    @(negedge clk);
    foreach (ids[k]) sconn[RESP_CONNS[k]].gen = issued_gen[k];
    repeat (2) @(posedge clk);
    answer_from_node(ids, data_before);
  endtask

  // REQUEST TYPES ON THE RESPONSE INPUT
  // Each waiting message is shown every request type with the fields of its own answer, as if a
  // request had come on a response VC. Each must be dropped and counted once on resp_drop, never
  // as cts_drop, and must change nothing: no completion, no DATA, no packet sent. The right
  // answers then complete the messages with their own status.
  task automatic resp_type();
    ck_ptype_e   requests[4] = '{PT_EAGER_FIRST, PT_EAGER_NEXT, PT_RTS, PT_DATA};
    int unsigned ids[6];
    int unsigned resp_total;
    int unsigned cts_total;
    int unsigned data_before;
    int unsigned packets_before;
    wait_for_answers(ids);
    if (errors != 0) return;
    resp_total     = resp_drops;
    cts_total      = cts_drop_seen;
    data_before    = data_seen;
    packets_before = packets_seen;

    foreach (requests[r]) begin
      foreach (ids[k]) begin
        answer_t   a;
        ck_ptype_e kind;
        kind = RESP_KINDS[k%3];
        a = answer_of(ids[k], kind);
        a.resp.ptype = requests[r];
        a.refused = 1;
        expect_drop(a, $sformatf("in place of its %s", kind.name()));
      end
    end
    repeat (DROP_QUIET) @(posedge clk);
    check_unanswered(ids, data_before, "after request types on the response input");
    check_drop_totals(resp_total, cts_total, 24, 0, "request types on the response input");
    if (packets_seen != packets_before)
      fail($sformatf("%0d packets sent after request types on the response input",
                     packets_seen - packets_before));

    answer_from_node(ids, data_before);
  endtask

  // A connection is reset while the unit is idle, so its numbering has to restart at zero.
  task automatic idle_reset();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 3; i++) begin
        add_msg(2, 2, 64'h80_0000 + 64'h1_0000 * (3 * round + i), 64'hE000_0000, 100 + 700 * i);
      end
      while (completions < expected_completions && cycle < MAX_CYCLES) @(posedge clk);
      repeat (20) @(posedge clk);
      if (!idle) fail("not idle before the connection reset");
      conn_reset_at.push_back(cycle + 3);
      conn_reset_conn.push_back(2);
      repeat (20) @(posedge clk);
    end
    add_msg(2, 2, 64'h90_0000, 64'hE100_0000, 64);
  endtask

  // Rendezvous and eager messages of several connections on both host ports.
  task automatic rdv_throughput();
    for (int i = 0; i < num_msgs; i++) begin
      int unsigned conn;
      int unsigned length;
      case (i % 4)
        0: begin
          conn   = 1;
          length = 16384;
        end
        1: begin
          conn   = 2;
          length = 2048;
        end
        2: begin
          conn   = 3;
          length = 16384;
        end
        default: begin
          conn   = 5;
          length = 2048;
        end
      endcase
      add_msg(i % 4, conn, 64'h100_0000 + 64'h10_0000 * i, 64'hB000_0000, length);
    end
  endtask

  // RTS on H1 and responses on H0 leave together, two headers a cycle for a long stretch.
  task automatic header_burst();
    for (int i = 0; i < num_msgs; i++) begin
      add_msg(i % 4, (i % 2) ? 2 : 1, 64'h100_0000 + 64'h1000 * i, 64'hB000_0000 + 64'h1000 * i,
              512);
    end
  endtask

  // A short transfer on connection 2 is reset in the cycle after its last DATA packet is cut,
  // while DATA of a long transfer on connection 3 is cut behind it. The short one completes with
  // TIMEOUT once its own last packet has been injected.
  int cut_msg = -1;

  task automatic rdv_cut_queued();
    add_msg(0, 3, 64'h100_0000, 64'hB000_0000, 16384);
    cut_msg = msgs.size();
    add_msg(1, 2, 64'h200_0000, 64'hB100_0000, 512);
  endtask

  always @(posedge clk) begin
    if (rst_n && cut_msg >= 0 && msgs[cut_msg].rts_seen && u_dut.u_fetch.data_done
        && u_dut.u_fetch.data_head.entry == XFER_W'(msgs[cut_msg].xfer)
        && u_dut.u_fetch.data_head.pkt_idx == u_dut.u_fetch.data_head.last_idx) begin
      conn_reset_at.push_back(cycle + 1);
      conn_reset_conn.push_back(msgs[cut_msg].conn);
      cut_msg = -1;
    end
  end

  // A CTS of the old generation, shown again after its connection was reset.
  function automatic void stale_cts(input int unsigned id, input int unsigned extra);
    answers.push_back(cts_answer(id, cycle + 1 + extra));
  endfunction

  // Connection 1 is reset while its message 5, a 1 MiB rendezvous, has over 4,000 DATA packets
  // left, and message 6, eager, waits for an ACK that never comes. New messages 0 to 6 follow
  // and are answered quickly. The old messages complete with TIMEOUT ahead of the new ones,
  // message 5 without sending its remaining DATA.
  task automatic sconn_reset_data();
    int unsigned old_rdv;
    int unsigned old_eager;
    int unsigned new_first;
    longint unsigned reset_at;
    for (int i = 0; i < 5; i++) begin
      add_msg(0, 1, 64'h100_0000 + 64'h1000 * i, 64'hD000_0000 + 64'h1000 * i, 256);
    end
    while (completions < 5) @(posedge clk);
    old_rdv = msgs.size();
    add_msg(0, 1, 64'h200_0000, 64'hD100_0000, 1 << 20);
    old_eager = msgs.size();
    add_msg(0, 1, 64'h300_0000, 64'hD200_0000, 300);
    msgs[old_rdv].fixed = 1;
    msgs[old_eager].fixed = 1;
    msgs[old_eager].fate_set = 1;
    msgs[old_eager].fate = ST_TIMEOUT;
    while (msgs[old_rdv].data_next < 40 * 256
           || msgs[old_eager].bytes_seen != msgs[old_eager].length) begin
      @(posedge clk);
      if (cycle > 50000) begin
        fail("old messages not under way");
        return;
      end
    end
    conn_reset_at.push_back(cycle + 2);
    conn_reset_conn.push_back(1);
    while (!conn_was_reset[1]) @(posedge clk);
    reset_at = cycle;
    if (!msgs[old_rdv].reset_cut) fail("old transfer not cut by the reset");
    stale_cts(old_rdv, 20);
    new_first = msgs.size();
    for (int i = 0; i < 7; i++) begin
      add_msg(0, 1, 64'h400_0000 + 64'h1_0000 * i, 64'hD300_0000 + 64'h1_0000 * i,
              i == 3 ? 4096 : 512);
    end
    while (completions < expected_completions && cycle < reset_at + 20000) @(posedge clk);
    $display("old message 5: %0d DATA packets after the reset, completed %0d cycles after it",
             msgs[old_rdv].data_after_reset, msgs[old_rdv].done_cycle - reset_at);
    if (!msgs[old_rdv].completed || msgs[old_rdv].done_cycle > reset_at + 500)
      fail("old transfer held after its connection reset");
    if (msgs[old_eager].done_cycle < msgs[old_rdv].done_cycle) fail("old messages out of order");
    for (int i = 0; i < 7; i++) begin
      msg_t m;
      m = msgs[new_first+i];
      if (!m.completed) fail($sformatf("new message %0d not completed", i));
      else if (m.seq != i || m.done_cycle <= msgs[old_eager].done_cycle)
        fail($sformatf("new message %0d completed as seq %0d before an old message", i, m.seq));
    end
  endtask

  // COMMAND IN THE FIRST CYCLE AFTER A CONNECTION RESET
  // In the block, SCONN_RESET takes effect with its APB write, whose access phase ends at the edge
  // where PREADY is high, and the register block shows the unit its pulse in the cycle after that
  // edge. A command shown in the first cycle after the write is therefore sampled by the unit at
  // the same edge as the pulse. Here the pulse is driven at the falling edge of cycle r and
  // sampled at the rising edge that ends cycle r. Half the rounds show the command from the same
  // falling edge, so that the unit samples it with the pulse as in the block, and half from the
  // falling edge of cycle r + 1, the first cycle after the pulse. Either way the command is
  // issued after the reset, so it takes the new generation and the numbering from zero, behind
  // any old command still in its queue (Commands). The messages issued before the reset complete
  // with TIMEOUT, in sequence order and ahead of it (Connection reset, Completions), which
  // check_resets_took_effect and the completion checks follow.

  always @(posedge clk) begin
    if (rst_n && first_cmd_id >= 0 && cycle == first_cmd_edge) begin
      if (cmd_req.valid !== 1'b1 || cmd_req.desc.conn != CONN_W'(first_cmd_conn)
          || cmd_req.desc.imm != 32'(first_cmd_id)) begin
        fail($sformatf("message %0d not offered at its edge of the connection reset", first_cmd_id));
      end else begin
        first_cmd_offers++;
        if (cmd_rsp.ready === 1'b1) first_cmd_taken++;
        $display("%0d message %0d sampled %0s the reset pulse of connection %0d%0s", cycle,
                 first_cmd_id, cycle == conn_reset_edge ? "with" : "in the cycle after",
                 first_cmd_conn, cmd_rsp.ready === 1'b1 ? ", taken there" : ", not taken there");
      end
    end
  end

  function automatic string old_outcomes(input int unsigned first, input int unsigned count);
    string text;
    text = "";
    for (int unsigned i = first; i < first + count; i++) begin
      text = {text, $sformatf("%0s%0d:%0s%0s", i == first ? "" : " ", i, msgs[i].done_status.name(),
                              msgs[i].closed_by != 0 ? "(closed)" : "")};
    end
    return text;
  endfunction

  // Connections and queues of the rounds: a window of 1, of 16 and of 4 and 7, the first
  // command in the queue of the old commands or in another one.
  task automatic sconn_first_cycle(input int unsigned rounds);
    int unsigned conns[4] = '{0, 1, 2, 5};
    int unsigned with_partly;  // rounds whose reset cut an old message partly sent
    int unsigned with_behind;  // rounds whose first command waited behind renumbered commands
    int unsigned with_cut;  // rounds whose reset cut a transfer that had its CTS
    with_partly = 0;
    with_behind = 0;
    with_cut = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned     c;
      int unsigned     q_old;
      int unsigned     q_new;
      int unsigned     count;
      int unsigned     first_old;
      int unsigned     id;
      int unsigned     seen_before;
      int unsigned     unseen_before;
      int unsigned     partly_sent;
      int unsigned     renumbered;
      int unsigned     delay;
      int unsigned     waited;
      bit              cut_round;
      int unsigned     last_old;
      int unsigned     offset;  // cycles from the reset pulse to the command
      longint unsigned reset_at;
      longint unsigned base;
      c = conns[round%4];
      q_old = $urandom % 4;
      q_new = round % 2 == 0 ? q_old : (q_old + 1 + $urandom % 3) % 4;
      offset = (round / 4) % 2;
      base = 64'h100_0000 + 64'h10_0000 * round;
      // Old traffic: at most seven commands, so the queue keeps room for the first one
      count = 2 + $urandom % 6;
      first_old = msgs.size();
      cut_round = adaptive && round % 4 == 3;
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned length;
        length = chance(30) ? 1 + $urandom % 64 : 256 + $urandom % 2500;
        if (cut_round && k == count - 1) length = 6000 + $urandom % 3000;
        add_msg(q_old, c, base + 64'h1_0000 * k, 64'hC000_0000 + 64'h10_0000 * round
                + 64'h1_0000 * k, length);
      end
      // Every command is taken, and the reset falls while a message is in flight, after a random
      // wait or once the last old message has been seen, whichever is first.
      while (pending_cmds[q_old].size() != 0 || cmd_req.valid) begin
        @(posedge clk);
        if (cycle > MAX_CYCLES) begin
          fail($sformatf("round %0d: old commands not taken", round));
          return;
        end
      end
      cmd_hold = 1;
      delay = $urandom % 200;
      waited = 0;
      // In a cut round the reset falls while the last old message, a long transfer, sends its
      // DATA.
      last_old = first_old + count - 1;
      while (cut_round ? !(msgs[last_old].cts_live && msgs[last_old].data_next != 0
                           && msgs[last_old].data_next + 256 < msgs[last_old].length
                           && !msgs[last_old].answered)
                       : !(in_flight(c) && (waited >= delay || msgs[last_old].first_seen)))
      begin
        @(posedge clk);
        waited++;
        if (cycle > MAX_CYCLES || msgs[last_old].completed && cut_round) begin
          fail($sformatf("round %0d: no old message in flight to reset", round));
          return;
        end
      end
      // the state of the old messages when the reset is scheduled, two cycles ahead
      seen_before = 0;
      unseen_before = 0;
      partly_sent = 0;
      for (int unsigned i = first_old; i < first_old + count; i++) begin
        if (msgs[i].first_seen && !msgs[i].completed && !msgs[i].answered) seen_before++;
        if (!msgs[i].first_seen && !msgs[i].bad) unseen_before++;
        if (msgs[i].first_seen && msgs[i].bytes_seen < msgs[i].length) partly_sent++;
      end
      reset_at = cycle + 2;
      conn_reset_at.push_back(reset_at);
      conn_reset_conn.push_back(c);
      id = add_timed_msg(q_new, c, base + 64'h8_0000, 64'hC800_0000 + 64'h10_0000 * round,
                         chance(50) ? 1 + $urandom % 64 : 256 + $urandom % 1500,
                         reset_at + offset);
      first_cmd_id = int'(id);
      first_cmd_conn = c;
      first_cmd_edge = reset_at + offset;
      conn_reset_edge = reset_at;
      $display("%0d round %0d: connection %0d, %0d old messages in flight, %0d partly sent, %0d not yet seen; command %0d cycles after the pulse in queue %0d (old commands in %0d)",
               cycle, round, c, seen_before, partly_sent, unseen_before, offset, q_new, q_old);
      while (!msgs[id].completed && cycle < reset_at + 40000) @(posedge clk);
      first_cmd_id = -1;
      cmd_hold = 0;
      while (completions < expected_completions && cycle < reset_at + 40000) @(posedge clk);
      // The first command: new generation, numbered with the messages issued after the reset,
      // completed OK and after every message issued before the reset
      if (!msgs[id].completed) begin
        fail($sformatf("round %0d: first command after the reset never completed", round));
        continue;
      end
      $display("%0d round %0d: first command accepted %0d cycles after the reset, seq %0d, gen %0d (old %0d), %s",
               cycle, round, first_cmd_accepted - reset_at, msgs[id].seq, msgs[id].gen,
               old_gen[c], msgs[id].done_status.name());
      $display("%0d round %0d: old messages %0d to %0d: %s", cycle, round, first_old,
               first_old + count - 1, old_outcomes(first_old, count));
      if (msgs[id].gen != sconn[c].gen || msgs[id].closed_by != 0)
        fail($sformatf("round %0d: first command after the reset sent with generation %0d, expected %0d",
                       round, msgs[id].gen, sconn[c].gen));
      if (msgs[id].done_status != ST_OK)
        fail($sformatf("round %0d: first command after the reset completed with %s", round,
                       msgs[id].done_status.name()));
      // old commands still queued at the reset are issued after it, numbered from zero, and
      // a first command in their queue comes after all of them
      renumbered = 0;
      for (int unsigned i = first_old; i < first_old + count; i++) begin
        if (msgs[i].first_seen && msgs[i].gen == sconn[c].gen && msgs[i].closed_by == 0)
          renumbered++;
      end
      if (partly_sent != 0) with_partly++;
      if (q_new == q_old && renumbered != 0) with_behind++;
      for (int unsigned i = first_old; i < first_old + count; i++) begin
        if (msgs[i].reset_cut) begin
          with_cut++;
          break;
        end
      end
      if (q_new == q_old ? msgs[id].seq != renumbered : msgs[id].seq > renumbered)
        fail($sformatf("round %0d: first command has seq %0d with %0d old commands issued after the reset",
                       round, msgs[id].seq, renumbered));
      for (int unsigned i = first_old; i < first_old + count; i++) begin
        if (msgs[i].closed_by == last_reset[c] && msgs[i].done_cycle >= msgs[id].done_cycle)
          fail($sformatf("round %0d: message %0d issued before the reset completed after the first command",
                         round, i));
      end
    end
    if (adaptive && with_cut < rounds / 4)
      fail($sformatf("%0d resets cut a transfer after its CTS, expected at least %0d", with_cut,
                     rounds / 4));
    if (first_cmd_offers != rounds)
      fail($sformatf("%0d of %0d connection resets met by a command at their edge or in the cycle after",
                     first_cmd_offers, rounds));
    $display("commands with the reset pulse or in the cycle after it: %0d offered, %0d taken there",
             first_cmd_offers, first_cmd_taken);
    $display("resets with an old message partly sent: %0d, with the first command behind renumbered old commands: %0d, cutting a transfer after its CTS: %0d",
             with_partly, with_behind, with_cut);
  endtask

  // Memory, completion and response settings shared by the random tests
  function automatic void random_settings();
    read_latency = 1 + $urandom % 30;
    ar_ready_percent = 60;
    r_valid_percent = 80;
    cpl_ready_percent = 40;
    credit_delay_max = 60;
    resp_delay_max = 200;
    nack_percent = 10;
    error_percent = 10;
    send_resp_percent = 20;
  endfunction

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    gated = $test$plusargs("gated");
    resp_to_h0 = 1'b0;
    headers_seen = 0;
    headers_counted = 0;
    void'($urandom(seed));
    read_latency = 1;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    cpl_ready_percent = 100;
    credit_delay_max = 4;
    resp_delay_max = 20;
    nack_percent = 0;
    drop_percent = 0;
    error_percent = 0;
    send_resp_percent = 0;
    num_msgs = 0;
    timeout_cycles = 0;
    adaptive = 0;
    eager_max = 4096;
    all_windows_full = 0;
    cts_hold = 0;
    cts_reverse = 0;
    cts_drop_expect = 0;
    cts_drop_seen = 0;
    resets_must_close = 0;
    offer_now = 0;
    cmd_hold = 0;
    cmd_at_id = -1;
    cmd_at_cycle = 0;
    first_cmd_id = -1;
    first_cmd_offers = 0;
    first_cmd_taken = 0;
    resets_applied = 0;
    stale_answers = 0;
    resp_drops = 0;
    check_interleave = 0;
    interleave_from = 0;
    next_tracker = 0;
    rts_seen = 0;
    data_seen = 0;
    clear_transfers();
    resp_to_send = 0;
    first_header_latency = 0;
    idle_cycles = 0;
    gated_cycles = 0;
    wakes = '{default: 0};
    burst_left = 0;
    quiet_needed = 0;
    quiet_seen = 0;
    gap_cycles = 0;
    measure_start = 0;
    measure_end = 0;

    case (test_name)
      "random": begin
        random_settings();
        resp_to_send = 300;
        num_msgs = 300;
      end
      "timeout": begin
        read_latency = 5;
        drop_percent = 25;
        nack_percent = 5;
        num_msgs = 120;
      end
      "connreset": begin
        read_latency = 8;
        nack_percent = 5;
        resp_delay_max = 400;
        cpl_ready_percent = 70;
        num_msgs = 250;
      end
      "blockreset": begin
        read_latency = 6;
        ar_ready_percent = 80;
        cpl_ready_percent = 60;
        credit_delay_max = 20;
        resp_delay_max = 60;
        nack_percent = 5;
        error_percent = 5;
        num_msgs = 150;
      end
      "throughput": begin
        read_latency = 40;
        credit_delay_max = 2;
        num_msgs = 24;
      end
      "rdv_random": begin
        adaptive  = 1;
        eager_max = 1024;
        random_settings();
        resp_to_send = 200;
        num_msgs = 250;
      end
      "rdv_timeout": begin
        adaptive = 1;
        eager_max = 512;
        read_latency = 5;
        drop_percent = 25;
        nack_percent = 5;
        num_msgs = 150;
      end
      "rdv_connreset": begin
        adaptive = 1;
        eager_max = 700;
        read_latency = 8;
        nack_percent = 5;
        resp_delay_max = 400;
        cpl_ready_percent = 70;
        num_msgs = 250;
      end
      "sconn_first_cycle": begin
        read_latency = 8;
        resp_delay_max = 400;
        cpl_ready_percent = 70;
      end
      "rdv_sconn_first_cycle": begin
        adaptive = 1;
        eager_max = 700;
        read_latency = 8;
        resp_delay_max = 400;
        cpl_ready_percent = 70;
      end
      "rdv_directed": begin
        adaptive = 1;
        eager_max = 1024;
        read_latency = 3;
        resp_delay_max = 60;
      end
      "rdv_order": begin
        adaptive = 1;
        eager_max = 4096;
        read_latency = 4;
        credit_delay_max = 10;
      end
      "rdv_nack": begin
        adaptive = 1;
        eager_max = 256;
        read_latency = 6;
        nack_percent = 40;
        resp_delay_max = 100;
        cpl_ready_percent = 70;
      end
      "rdv_full": begin
        adaptive = 1;
        eager_max = 256;
        read_latency = 4;
        all_windows_full = 1;
      end
      "rdv_throughput": begin
        adaptive = 1;
        eager_max = 4096;
        read_latency = 40;
        credit_delay_max = 2;
        resp_delay_max = 20;
        num_msgs = 32;
      end
      "rdv_latency": begin
        adaptive = 1;
        eager_max = 128;
        read_latency = 20;
      end
      "responses": begin
        credit_delay_max = 30;
        send_resp_percent = 30;
        resp_to_send = 80;
      end
      "rdv_cut_queued": begin
        adaptive = 1;
        eager_max = 256;
        read_latency = 8;
        credit_delay_max = 0;
        resp_delay_max = 2;
      end
      "header_burst": begin
        adaptive = 1;
        eager_max = 256;
        read_latency = 4;
        credit_delay_max = 0;
        resp_delay_max = 20;
        send_resp_percent = 100;
        resp_to_send = 64;
        resp_to_h0 = 1'b1;
        all_windows_full = 1;
        num_msgs = 40;
      end
      "sconn_reset_data": begin
        adaptive = 1;
        eager_max = 1024;
        read_latency = 8;
        resp_delay_max = 10;
      end
      "rdv_late": begin
        adaptive = 1;
        eager_max = 4096;
        read_latency = 4;
        resp_delay_max = 10;
        timeout_cycles = 3000;
      end
      "resp_check", "resp_gen", "resp_type": begin
        adaptive = 1;
        eager_max = 1024;
        read_latency = 4;
      end
      default: ;
    endcase
    if (drop_percent != 0) timeout_cycles = 3000;

    configure();
    sconn_reset = 1'b0;
    sconn_reset_idx = '0;
    cmd_req = '0;
    resp_valid = 1'b0;
    resp = '0;
    rx_resp_valid = 1'b0;
    rx_resp = '0;
    inj_free_valid = '0;
    inj_free_vc = '0;
    scpl_ready = 1'b0;
    axi_rsp = '0;
    cycle = 0;

    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (cmd_rsp.ready || axi_req.ar_valid || inj_valid != '0 || resp_ready)
      fail("port open in reset");
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": random_mix();
      "timeout": random_mix();
      "connreset": begin
        resets_must_close = 1;
        random_mix();
        reset_in_flight(1500, 0);
        reset_in_flight(2500, 1);
        reset_in_flight(3500, 0);
      end
      "blockreset": begin
        random_mix();
        block_reset_in_flight(2000);
        random_mix();
        block_release();
      end
      "throughput": throughput();
      "rdv_random", "rdv_timeout": random_mix();
      "rdv_connreset": begin
        resets_must_close = 1;
        random_mix();
        reset_in_flight(1500, 0);
        reset_in_flight(2500, 1);
        reset_in_flight(3500, 0);
        reset_in_flight(5000, 3);
      end
      "sconn_first_cycle", "rdv_sconn_first_cycle": begin
        resets_must_close = 1;
        sconn_first_cycle(adaptive ? 32 : 16);
      end
      "rdv_directed": rdv_directed();
      "rdv_order": rdv_order();
      "rdv_nack": rdv_nack();
      "rdv_full": rdv_full();
      "rdv_late": rdv_late();
      "resp_check": resp_check();
      "resp_gen": resp_gen();
      "resp_type": resp_type();
      "rdv_throughput": rdv_throughput();
      "sconn_reset_data": sconn_reset_data();
      "header_burst": header_burst();
      "rdv_cut_queued": rdv_cut_queued();
      "idle_reset": idle_reset();
      "responses": ;
      "latency": add_msg(0, 1, 64'h4_0000, 64'h9000_0000, 256);
      "rdv_latency": add_msg(0, 1, 64'h4_0000, 64'h9000_0000, 256);
      default: directed();
    endcase

    if (test_name == "throughput" || test_name == "rdv_throughput") begin
      measure_start = 2000;
      measure_end   = 6000;
    end

    while (completions < expected_completions || resp_to_send != 0 || resp_expect.size() != 0
           || answers.size() != 0) begin
      @(posedge clk);
      if (cycle > MAX_CYCLES) begin
        fail($sformatf("watchdog: %0d of %0d completions", completions, expected_completions));
        break;
      end
    end
    repeat (20) @(posedge clk);
    while (release_due[0].size() != 0 || release_due[1].size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!idle) fail("not idle after every message completed and every credit came back");
    if (idle_cycles == 0) fail("never idle");
    if (gated) begin
      $display("clock stopped in %0d of %0d cycles", gated_cycles, cycle);
      $display("woken from idle by: command %0d, response to send %0d, response received %0d",
               wakes[0], wakes[1], wakes[2]);
      $display("woken from idle by: connection reset %0d", wakes[3]);
      if (gated_cycles == 0) fail("clock never stopped");
    end

    foreach (port_pkt[h]) if (port_pkt[h].active) fail("packet left unfinished");
    $display("headers at the host inputs: %0d, counted as pkt_injected: %0d", headers_seen,
             headers_counted);
    if (headers_seen != headers_counted) fail("pkt_injected does not count every header");
    if (cts_drop_seen != cts_drop_expect)
      fail($sformatf("%0d CTS dropped and counted, expected %0d", cts_drop_seen, cts_drop_expect));
    if (resets_must_close) check_resets_took_effect();
    foreach (msgs[i]) if (!msgs[i].completed) fail($sformatf("message %0d never completed", i));
    $display("%0d messages, %0d packets, %0d cycles", msgs.size(), packets_seen, cycle);
    $display("gap cycles inside packets: %0d", gap_cycles);
    $display("completions: %0d ok, %0d bad command, %0d read error, %0d nack, %0d timeout",
             status_count[ST_OK], status_count[ST_BAD_CMD], status_count[ST_READ_ERR],
             status_count[ST_NACK], status_count[ST_TIMEOUT]);
    if (test_name == "rdv_latency") begin
      $display("command to RTS at the host input: %0d cycles", first_header_latency);
      if (first_header_latency > 3) fail("RTS late");
    end
    if (test_name == "latency") begin
      $display("command to first header at the host input: %0d cycles (read latency %0d)",
               first_header_latency, read_latency);
      // The AR and R port registers take one cycle each.
      if (first_header_latency > 6 + read_latency) fail("first header late");
    end
    if (adaptive) begin
      $display("rendezvous: %0d RTS, %0d DATA packets, %0d on A0, %0d on A1", rts_seen, data_seen,
               data_vc_count[0], data_vc_count[1]);
    end
    if (test_name == "throughput" || test_name == "rdv_throughput") begin
      real busy;
      busy = 100.0 * r_busy_cycles / (measure_end - measure_start);
      $display("read data channel busy %0.1f %%", busy);
      if (busy < 95.0) fail("read channel below 95 % busy");
      if (gap_cycles != 0) fail("gaps inside packets while the memory keeps up");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) if (rst_n && evt.cts_drop) cts_drop_seen++;

  always @(posedge clk) if (rst_n && resp_drop) resp_drops++;

endmodule
