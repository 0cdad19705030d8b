// Unit testbench of the injection side with memory, router input and responder models.
module ck_inject_tb;
  import ck_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam ck_cfg_t CFG = CK_CFG_DEFAULT;
  localparam int unsigned CONNS_USED = 8;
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

  ck_inject #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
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
      .evt            (evt)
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
    bit               answered;     // answer shown on rx_resp
    bit               counted;      // held in the window count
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
  longint unsigned gap_cycles;
  longint unsigned accept_cycle[$];
  longint unsigned first_header_latency;
  int unsigned completions;
  int unsigned status_count[8];
  int unsigned expected_completions;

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
    m = '{default: 0, fate: ST_OK};
    m.id = msgs.size();
    m.qid = qid;
    m.conn = conn;
    m.local_addr = local_addr;
    m.remote_addr = remote_addr;
    m.length = length;
    m.tag = 16'($urandom);
    m.bad = cmd_is_bad(m);
    msgs.push_back(m);
    pending_cmds[qid].push_back(m.id);
    expected_completions++;
  endfunction

  // COMMAND DRIVER
  int unsigned cmd_turn;
  bit          cmd_taken;

  always @(posedge clk) begin
    cmd_taken = 0;
    if (rst_n && cmd_req.valid && cmd_rsp.ready) begin
      int unsigned id;
      cmd_taken = 1;
      id = pending_cmds[cmd_req.qid].pop_front();
      accept_cycle.push_back(cycle);
      if (msgs[id].bad) bad_expect.push_back(id);
    end
  end

  // A command stays offered, unchanged, until it is taken.
  always @(negedge clk) begin
    if (!rst_n || !cmd_req.valid || cmd_taken) cmd_req.valid <= 1'b0;
    if (rst_n && (!cmd_req.valid || cmd_taken)) begin
      for (int k = 0; k < 4; k++) begin
        int unsigned q;
        q = (cmd_turn + k) % 4;
        if (pending_cmds[q].size() != 0 && chance(80)) begin
          msg_t m;
          m = msgs[pending_cmds[q][0]];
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
  } answer_t;

  answer_t answers[$];

  function automatic void schedule(input int unsigned id, input ck_ptype_e ptype,
                                   input ck_status_e status, input int unsigned extra = 0);
    answer_t a;
    int unsigned c;
    c = msgs[id].conn;
    a.due = cycle + 1 + extra + ($urandom % (resp_delay_max + 1));
    a.id = id;
    a.resp = '0;
    a.resp.ptype = ptype;
    a.resp.conn = CONN_W'(c);
    a.resp.gen = msgs[id].gen;
    a.resp.seq = MSG_SEQ_W'(msgs[id].seq);
    a.resp.status = status;
    answers.push_back(a);
  endfunction

  always @(negedge clk) begin
    rx_resp_valid <= 1'b0;
    rx_resp <= '0;
    for (int i = 0; i < answers.size(); i++) begin
      int unsigned c;
      c = answers[i].resp.conn;
      // Answers of a connection are held back around its reset, so each lands clearly before or after.
      if (answers[i].due <= cycle && !(conn_was_reset[c] && cycle + 3 >= reset_cycle[c]
                                       && cycle <= reset_cycle[c] + 3)) begin
        int unsigned id;
        id = answers[i].id;
        rx_resp_valid <= 1'b1;
        rx_resp <= answers[i].resp;
        msgs[id].answered = 1;
        if (msgs[id].counted) begin
          msgs[id].counted = 0;
          outstanding[c]--;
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
    la   = ck_route_la(route_cfg, route_cfg.here, hdr.route.dst, host);
    if (flit.data[255:192] != '0) fail("link region not zero");
    if (hdr.route.src != route_cfg.here) fail("header source");
    if (hdr.route.dst_host != host || h != int'(host))
      fail("host port does not follow the pair rule");
    if (hdr.route.la_port != la.port || hdr.route.la_prod != la.prod) fail("lookahead route");
    held[h][flit.vc]++;
    if (held[h][flit.vc] > 10) fail("host input VC over its credits");

    if (ck_ptype_class(hdr.route.ptype) == CLASS_RSP) begin
      ck_resp_t r;
      if (flit.vc != ck_vc(CLASS_RSP, KIND_D0)) fail("response VC");
      if (!flit.tail || hdr.route.len != 0) fail("response not header only");
      if (resp_expect.size() == 0) begin
        fail("unexpected response packet");
        return;
      end
      r = resp_expect.pop_front();
      if (hdr.route.ptype != r.ptype || hdr.route.dst != r.dst || hdr.conn != r.conn
          || hdr.gen != r.gen || hdr.seq != r.seq || hdr.msg.ack.status != r.status) begin
        fail("response fields");
      end
      packets_seen++;
      release_due[h].push_back(cycle + 1 + ($urandom % (credit_delay_max + 1)));
      release_vc[h].push_back(flit.vc);
      return;
    end

    if (flit.vc != ck_vc(CLASS_REQ, KIND_D0)) fail("request VC");
    if (hdr.route.adaptive) fail("eager packet marked adaptive");
    port_pkt[h].active = 1;
    port_pkt[h].hdr = hdr;
    port_pkt[h].vc = flit.vc;
    port_pkt[h].flits = 0;
    port_pkt[h].last_cycle = cycle;
    if (hdr.route.ptype == PT_EAGER_FIRST) begin
      int unsigned id;
      int unsigned c;
      id = hdr.msg.first.imm;
      if (id >= msgs.size() || msgs[id].bad || msgs[id].first_seen) begin
        fail("first packet of no pending message");
        port_pkt[h].active = 0;
        return;
      end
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
      end else begin
        msgs[id].counted = 1;
        outstanding[c]++;
        if (drop_percent == 0 && outstanding[c] > sconn[c].window) fail("window exceeded");
      end
      if (hdr.route.dst != sconn[c].dst) fail("destination");
      if (hdr.msg.first.addr != ADDR_W'(msgs[id].remote_addr)) fail("remote address");
      if (hdr.msg.first.total != MSG_LEN_W'(msgs[id].length)) fail("total length");
      port_pkt[h].msg = id;
      port_pkt[h].offset = 0;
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
    end else if (hdr.route.ptype == PT_EAGER_NEXT) begin
      int unsigned c;
      int unsigned id;
      c  = conn_of_remote(hdr.conn);
      id = 0;
      if (c < CONNS_USED) begin
        foreach (conn_order[c][i]) begin
          if (msgs[conn_order[c][i]].seq == hdr.seq) id = conn_order[c][i];
        end
      end
      if (c >= CONNS_USED || msgs[id].seq != hdr.seq || !msgs[id].first_seen) begin
        fail("next packet of no message");
        port_pkt[h].active = 0;
        return;
      end
      port_pkt[h].msg = id;
      port_pkt[h].offset = hdr.msg.data.offset;
      if (hdr.msg.data.offset != msgs[id].bytes_seen) fail("packet offset out of order");
    end else begin
      fail("unexpected packet type");
    end
    begin
      int unsigned id;
      int unsigned left;
      id   = port_pkt[h].msg;
      left = msgs[id].length - port_pkt[h].offset;
      if (hdr.route.len != LEN_W'(left >= 256 ? 8 : (left + 31) / 32)) fail("packet length");
    end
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
        r.ptype = chance(50) ? PT_ACK : PT_NACK;
        r.dst = '{x: 5'($urandom % 4), y: 5'($urandom % 4), z: 5'($urandom % 2)};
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
                 "completion status %s, expected %s", scpl.status.name(), msgs[id].fate.name()));
          end
          if (msgs[id].counted) begin
            msgs[id].counted = 0;
            outstanding[c]--;
          end
          msgs[id].completed = 1;
        end
      end
    end
  end

  // CONNECTION RESETS
  longint unsigned conn_reset_at  [$];
  int unsigned     conn_reset_conn[$];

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
      foreach (msgs[i]) begin
        if (msgs[i].conn == c && msgs[i].first_seen && !msgs[i].answered && !msgs[i].completed
            && !msgs[i].bad) begin
          msgs[i].fate_set = 1;
          msgs[i].fate = ST_TIMEOUT;
          msgs[i].counted = 0;
          flushed++;
        end
      end
      $display("%0d connection %0d reset, %0d messages closed", cycle, c, flushed);
    end
  end

  // BLOCK RESET
  // Everything in flight is forgotten, as the router and the memory are reset with the block.
  task automatic block_reset();
    @(negedge clk);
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
    repeat (4) begin
      @(posedge clk);
      if (cmd_rsp.ready || axi_req.ar_valid || inj_valid != '0 || resp_ready || scpl_valid) begin
        fail("port open in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CONFIGURATION
  task automatic configure();
    route_cfg = '0;
    route_cfg.here = '{x: 5'd1, y: 5'd2, z: 5'd1};
    route_cfg.ring = {6'd2, 6'd4, 6'd4};
    route_cfg.dateline = {5'd1, 5'd3, 5'd3};
    ni_cfg = '0;
    ni_cfg.eager_max = 21'd4096;
    ni_cfg.msg_timeout = drop_percent != 0 ? 24'd3000 : 24'd0;
    sconn = '0;
    for (int c = 0; c < CONNS_USED; c++) begin
      seq_gen[c] = GEN_W'(c ^ 5);
      sconn[c].enable = c != CONNS_USED - 1;
      sconn[c].dst = '{x: 5'(c % 4), y: 5'((c / 2) % 4), z: 5'((c / 4) % 2)};
      sconn[c].remote_conn = CONN_W'(c + 20);
      sconn[c].window = 5'(c == 0 ? 1 : (c == 1 ? 16 : 2 + c));
      sconn[c].gen = GEN_W'(c ^ 5);
    end
  endtask

  // SCENARIOS
  task automatic directed();
    int unsigned lengths[] = '{1, 32, 33, 256, 257, 8192, 4000, 100};
    foreach (lengths[i]) begin
      add_msg(i % 4, i % (CONNS_USED - 1), 64'h1_0000 + 64'h3000 * i + 64'h0fe0 * (i % 2),
              64'h8000_0000 + 64'h4000 * i, lengths[i]);
    end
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

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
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
    resp_to_send = 0;
    first_header_latency = 0;
    gap_cycles = 0;
    measure_start = 0;
    measure_end = 0;

    case (test_name)
      "random": begin
        read_latency = 1 + $urandom % 30;
        ar_ready_percent = 60;
        r_valid_percent = 80;
        cpl_ready_percent = 40;
        credit_delay_max = 60;
        resp_delay_max = 200;
        nack_percent = 10;
        error_percent = 10;
        send_resp_percent = 20;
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
      default: ;
    endcase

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
        conn_reset_at   = '{1500, 2500, 3500};
        conn_reset_conn = '{0, 1, 0};
        random_mix();
      end
      "blockreset": begin
        random_mix();
        while (cycle < 2000) @(posedge clk);
        block_reset();
        random_mix();
      end
      "throughput": throughput();
      "latency": add_msg(0, 1, 64'h4_0000, 64'h9000_0000, 256);
      default: directed();
    endcase

    if (test_name == "throughput") begin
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

    foreach (port_pkt[h]) if (port_pkt[h].active) fail("packet left unfinished");
    foreach (msgs[i]) if (!msgs[i].completed) fail($sformatf("message %0d never completed", i));
    $display("%0d messages, %0d packets, %0d cycles", msgs.size(), packets_seen, cycle);
    $display("gap cycles inside packets: %0d", gap_cycles);
    $display("completions: %0d ok, %0d bad command, %0d read error, %0d nack, %0d timeout",
             status_count[ST_OK], status_count[ST_BAD_CMD], status_count[ST_READ_ERR],
             status_count[ST_NACK], status_count[ST_TIMEOUT]);
    if (test_name == "latency") begin
      $display("command to first header at the host input: %0d cycles (read latency %0d)",
               first_header_latency, read_latency);
      if (first_header_latency > 4 + read_latency) fail("first header late");
    end
    if (test_name == "throughput") begin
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

endmodule
