// Unit testbench of ck_eject with a byte-level model of placement and completions.
module ck_eject_tb;
  import ck_pkg::*;

`ifdef CK_REDUCED
  localparam ck_cfg_t CFG = ck_reduced_pkg::CK_EJECT_REDUCED_CFG;
`else
  localparam ck_cfg_t CFG = CK_CFG_DEFAULT;
`endif
  localparam int NCONN = CFG.recv_conns;
  localparam int WATCHDOG = 400_000;
  localparam int CPL_DELAY = 5;  // expiry to completion taken, port ready, nothing else waiting

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  ck_route_cfg_t route_cfg;
  ck_ni_cfg_t ni_cfg;
  ck_rconn_t [NCONN-1:0] rconn;
  logic rconn_reset;
  logic [CONN_W-1:0] rconn_reset_idx;
  logic [NUM_HOSTS-1:0] ej_valid;
  ck_flit_t [NUM_HOSTS-1:0] ej_flit;
  logic [NUM_HOSTS-1:0] ej_ready;
  logic [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit;
  ck_axi_req_t axi_req;
  ck_axi_rsp_t axi_rsp;
  logic resp_valid;
  logic resp_ready;
  ck_resp_t resp;
  logic rx_resp_valid;
  ck_resp_t rx_resp;
  logic scpl_valid;
  logic scpl_ready;
  ck_cpl_t scpl;
  ck_cpl_req_t cpl_req;
  ck_cpl_rsp_t cpl_rsp;
  ck_eject_evt_t evt;
  logic idle;
  logic resp_drop;

  ck_eject #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .free_clk       (clk),
      .clk_on         (1'b1),
      .rst_n          (rst_n),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .ej_valid       (ej_valid),
      .ej_flit        (ej_flit),
      .ej_ready       (ej_ready),
      .ej_credit      (ej_credit),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl           (scpl),
      .cpl_req        (cpl_req),
      .cpl_rsp        (cpl_rsp),
      .resp_drop      (resp_drop),
      .evt            (evt),
      .idle           (idle)
  );

  // REGISTER BLOCK
  // The unit's events also feed a register block of their own, so that counts and interrupt
  // bits can be read as software sees them.
  localparam logic [15:0] REG_IRQ_STATUS = 16'h024;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h028;
  localparam logic [15:0] REG_NI_CNT = 16'hB00;
  localparam int unsigned NI_PKT_EJECTED = 4;
  localparam int unsigned NI_DROP_PKT = 5;
  localparam int unsigned NI_DATA_DROP = 11;
  localparam int unsigned IRQ_DROP_PKT = 7;

  ck_apb_req_t apb_req;
  ck_apb_rsp_t apb_rsp;
  ck_route_cfg_t csr_route_cfg;
  ck_ni_cfg_t csr_ni_cfg;
  logic [NUM_LINKS-1:0] csr_link_enable;
  ck_sconn_t [CK_CFG_DEFAULT.send_conns-1:0] csr_sconn;
  logic csr_sconn_reset;
  logic [CONN_W-1:0] csr_sconn_reset_idx;
  ck_rconn_t [CK_CFG_DEFAULT.recv_conns-1:0] csr_rconn;
  logic csr_rconn_reset;
  logic [CONN_W-1:0] csr_rconn_reset_idx;
  logic csr_cfg_written;
  ck_pwr_cfg_t csr_pwr_cfg;
  ck_pwr_state_e [NUM_PORTS-1:0] csr_pwr_state;
  logic irq;

  ck_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .route_cfg      (csr_route_cfg),
      .ni_cfg         (csr_ni_cfg),
      .link_enable    (csr_link_enable),
      .link_status    ('0),
      .sconn          (csr_sconn),
      .sconn_reset    (csr_sconn_reset),
      .sconn_reset_idx(csr_sconn_reset_idx),
      .rconn          (csr_rconn),
      .rconn_reset    (csr_rconn_reset),
      .rconn_reset_idx(csr_rconn_reset_idx),
      .cfg_written    (csr_cfg_written),
      .link_evt       ('0),
      .router_evt     ('0),
      .inject_evt     ('0),
      .eject_evt      (evt),
      .pwr_cfg        (csr_pwr_cfg),
      .pwr_state      (csr_pwr_state),
      .pwr_evt        ('0),
      .irq            (irq)
  );

  initial begin
    apb_req = '0;
    csr_pwr_state = '{default: PWR_ON};
  end

  // SETTINGS
  int unsigned seed;
  string test_name;
  int unsigned valid_pct = 80;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 80;
  int unsigned cpl_ready_pct = 70;
  int unsigned resp_ready_pct = 70;
  bit hold_cpl = 1'b0;
  bit hold_resp = 1'b0;
  int unsigned b_latency = 6;
  int errors = 0;
  longint unsigned cycle = 0;

  function automatic int unsigned urand(int unsigned limit);
    return $urandom % limit;
  endfunction

  // A fault that fails in every cycle ends the run here rather than at the watchdog.
  task automatic fail(string text);
    $display("%%Error: t=%0d %s", cycle, text);
    errors++;
    if (errors == 200) begin
      $display("TEST FAILED with %0d errors, stopped", errors);
      $finish;
    end
  endtask

  // CONNECTION TABLE MODEL
  function automatic ck_xyz_t conn_src(int conn);
    return '{z: 5'(conn % 3), y: 5'(conn % 5), x: 5'(conn % 7 + 1)};
  endfunction

  function automatic ck_rconn_t conn_entry(int conn);
    ck_rconn_t entry;
    entry.remote_conn = CONN_W'(conn ^ 21);
    entry.gen         = GEN_W'(conn + 3);
    entry.src         = conn_src(conn);
    entry.enable      = 1'b1;
    return entry;
  endfunction

  // Payload byte k of a message, a pattern the design cannot derive from anything else.
  function automatic logic [7:0] pattern(int conn, int seq, int k);
    return 8'((conn * 131 + seq * 71 + k * 13 + (k >> 8) * 5) ^ 8'h5A);
  endfunction

  // HOST OUTPUT DRIVERS
  // Like the router, each output holds requests and responses apart, switches between them only
  // at packet boundaries and starts a packet only with a credit for its VC.
  bit offer_in_reset = 1'b0;  // present the first flit while in reset, so it meets the first cycle
  ck_flit_t port_queue[NUM_HOSTS][$];  // request packets
  ck_flit_t rsp_queue[NUM_HOSTS][$];  // response packets
  int unsigned packets_sent[NUM_HOSTS][NUM_VCS];
  int unsigned credits_back[NUM_HOSTS][NUM_VCS];
  int credits_left[NUM_HOSTS][NUM_VCS];
  bit drive_rsp[NUM_HOSTS];  // the packet on the output is a response
  bit drive_inside[NUM_HOSTS];  // a packet has started and its tail is not taken

  initial begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) credits_left[host][vc] = CFG.eject_credits;
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        // offer the first header from the reset on, a request or else a response, taking its
        // credit once; with nothing to offer the output shows nothing, so no flit from before a
        // reset is left on it
        if (offer_in_reset && !drive_inside[host] && port_queue[host].size() > 0
            && credits_left[host][port_queue[host][0].vc] > 0) begin
          drive_rsp[host]    = 1'b0;
          drive_inside[host] = 1'b1;
          credits_left[host][port_queue[host][0].vc]--;
          ej_flit[host]  <= port_queue[host][0];
          ej_valid[host] <= 1'b1;
        end else if (offer_in_reset && !drive_inside[host] && rsp_queue[host].size() > 0
                     && credits_left[host][rsp_queue[host][0].vc] > 0) begin
          drive_rsp[host]    = 1'b1;
          drive_inside[host] = 1'b1;
          credits_left[host][rsp_queue[host][0].vc]--;
          ej_flit[host]  <= rsp_queue[host][0];
          ej_valid[host] <= 1'b1;
        end else if (!offer_in_reset || !drive_inside[host]) begin
          ej_valid[host] <= 1'b0;
          ej_flit[host]  <= '0;
        end
      end else begin
        if (ej_valid[host] && ej_ready[host]) begin
          if (drive_rsp[host]) void'(rsp_queue[host].pop_front());
          else void'(port_queue[host].pop_front());
          drive_inside[host] = !ej_flit[host].tail;
        end
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          credits_back[host][vc] += ej_credit[host][vc];
          credits_left[host][vc] += ej_credit[host][vc];
        end
        if (ej_valid[host] && !ej_ready[host]) begin
          ej_valid[host] <= 1'b1;
        end else if (urand(100) >= valid_pct) begin
          ej_valid[host] <= 1'b0;
        end else if (drive_inside[host]) begin
          if (drive_rsp[host] ? rsp_queue[host].size() > 0 : port_queue[host].size() > 0) begin
            ej_valid[host] <= 1'b1;
            ej_flit[host]  <= drive_rsp[host] ? rsp_queue[host][0] : port_queue[host][0];
          end else begin
            ej_valid[host] <= 1'b0;
          end
        end else begin
          bit req_ok;
          bit rsp_ok;
          req_ok = port_queue[host].size() > 0 && credits_left[host][port_queue[host][0].vc] > 0;
          rsp_ok = rsp_queue[host].size() > 0 && credits_left[host][rsp_queue[host][0].vc] > 0;
          if (req_ok || rsp_ok) begin
            drive_rsp[host] = rsp_ok && (!req_ok || urand(2) == 0);
            ej_flit[host]  <= drive_rsp[host] ? rsp_queue[host][0] : port_queue[host][0];
            ej_valid[host] <= 1'b1;
            drive_inside[host] = 1'b1;
            if (drive_rsp[host]) credits_left[host][rsp_queue[host][0].vc]--;
            else credits_left[host][port_queue[host][0].vc]--;
          end else begin
            ej_valid[host] <= 1'b0;
          end
        end
      end
    end
  end

  // IDLE CHECK
  // With idle high the clock may stop, so nothing may be held that a stopped clock would lose
  // or repeat: a credit or event pulse, a packet not yet credited, a write, a response or a
  // completion.
  int unsigned heads_taken[NUM_HOSTS][NUM_VCS];
  int unsigned credits_seen[NUM_HOSTS][NUM_VCS];
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      heads_taken  = '{default: '{default: 0}};
      credits_seen = '{default: '{default: 0}};
    end else begin
      if (idle) begin
        idle_cycles++;
        if (ej_credit != '0) fail("idle high with a credit return on ej_credit");
        if (evt != '0) fail("idle high with an event pulse");
        if (axi_req.aw_valid || axi_req.w_valid || aw_queue.size() != 0 || w_queue.size() != 0
            || b_due.size() != 0)
          fail("idle high with a write outstanding");
        if (resp_valid || cpl_req.valid || rx_resp_valid)
          fail("idle high with a response or completion");
        for (int host = 0; host < NUM_HOSTS; host++) begin
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            if (heads_taken[host][vc] != credits_seen[host][vc])
              fail($sformatf(
                   "idle high with %0d packets of output %0d VC %0d not credited",
                   heads_taken[host][vc] - credits_seen[host][vc],
                   host,
                   vc
                   ));
          end
        end
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (ej_valid[host] && ej_ready[host] && ej_flit[host].head)
          heads_taken[host][ej_flit[host].vc]++;
        for (int vc = 0; vc < NUM_VCS; vc++) credits_seen[host][vc] += ej_credit[host][vc];
      end
    end
  end

  // A queued response must be taken within rsp_bound cycles of the previous one on its output.
  int rsp_bound = 0;
  int rsp_wait[NUM_HOSTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (ej_valid[host] && ej_ready[host] && drive_rsp[host] || rsp_queue[host].size() == 0)
          rsp_wait[host] = 0;
        else rsp_wait[host]++;
        if (rsp_bound > 0 && rsp_wait[host] == rsp_bound)
          fail($sformatf("response on output %0d not taken for %0d cycles", host, rsp_bound));
      end
    end
  end

  function automatic int queued_flits();
    return port_queue[0].size() + port_queue[1].size() + rsp_queue[0].size() + rsp_queue[1].size();
  endfunction

  function automatic ck_flit_t header_flit(ck_hdr_t hdr, bit tail, bit poison = 1'b0);
    ck_flit_t flit;
    flit                           = '0;
    flit.head                      = 1'b1;
    flit.tail                      = tail;
    flit.poison                    = poison;
    flit.vc                        = ck_vc(ck_ptype_class(hdr.route.ptype), KIND_D0);
    flit.data[$bits(ck_hdr_t)-1:0] = hdr;
    return flit;
  endfunction

  // EXPECTATIONS
  typedef struct {
    int          conn;
    int          seq;
    int          length;
    logic [31:0] imm;
    ck_status_e  status;
  } cpl_exp_t;

  typedef struct {
    ck_ptype_e  ptype;
    int         conn;
    int         seq;
    ck_status_e status;
  } resp_exp_t;

  typedef struct {
    int              conn;
    int              seq;
    longint unsigned base;
    int              total;
    int              poison_beat;  // beat index within the message, -1 for none
  } placed_t;

  cpl_exp_t exp_cpl[NCONN][$];
  resp_exp_t exp_resp[$];
  placed_t placed[$];
  ck_cpl_t exp_scpl[$];
  ck_resp_t exp_rx[NUM_HOSTS][$];
  bit allow_nack = 1'b0;
  int exp_drop = 0;
  int exp_nack = 0;
  int exp_gap = 0;
  int exp_write_err = 0;
  int exp_timeout = 0;
  int seen_drop = 0;
  int seen_nack = 0;
  int seen_gap = 0;
  int seen_write_err = 0;
  int seen_timeout = 0;
  int seen_ejected = 0;
  int exp_rts = 0;
  int exp_data_drop = 0;
  int seen_rts = 0;
  int seen_data_drop = 0;
  int last_ack[int];  // newest ACK sequence number per connection
  longint unsigned last_rcpl_cycle = 0;  // cycle of the newest receive completion taken
  bit ack_restart[int];  // a connection reset lets the ACK stream step back once
  int sent_packets = 0;
  int nack_seen_seq[int];  // conn * 65536 + seq
  logic [1:0] error_bursts[longint unsigned];  // burst address to its error response

  // Packets of one message as the sender forms them.
  task automatic send_message(int host, int conn, int seq, longint unsigned base, int total,
                              logic [31:0] imm, int poison_beat = -1, bit drop_rest = 0,
                              int gen_delta = 0, bit bad_src = 0, bit skip_next = 0);
    int packets;
    packets = (total + 255) / 256;
    for (int packet = 0; packet < packets; packet++) begin
      ck_hdr_t hdr;
      int bytes;
      int len;
      if (packet > 0 && skip_next) break;
      bytes = total - 256 * packet > 256 ? 256 : total - 256 * packet;
      len   = (bytes + 31) / 32;
      hdr   = request_header(conn, seq, packet == 0 ? PT_EAGER_FIRST : PT_EAGER_NEXT, len);
      if (bad_src) hdr.route.src.x = hdr.route.src.x + 1'b1;
      hdr.route.dst_host = host[0];
      hdr.gen = GEN_W'(conn + 3 + gen_delta);
      if (packet == 0) begin
        hdr.msg.first.addr  = ADDR_W'(base);
        hdr.msg.first.total = MSG_LEN_W'(total);
        hdr.msg.first.imm   = imm;
      end else begin
        hdr.msg.data.offset = OFFSET_W'(256 * packet);
      end
      port_queue[host].push_back(header_flit(hdr, 1'b0));
      for (int beat = 0; beat < len; beat++) begin
        ck_flit_t flit;
        int beat_index;
        flit = '0;
        flit.vc = ck_vc(CLASS_REQ, KIND_D0);
        flit.tail = beat == len - 1;
        beat_index = packet * 8 + beat;
        flit.poison = beat_index == poison_beat;
        for (int k = 0; k < 32; k++) begin
          int offset;
          offset = 256 * packet + 32 * beat + k;
          flit.data[8*k+:8] = offset < total ? pattern(conn, seq, offset) : 8'hEE;
        end
        port_queue[host].push_back(flit);
      end
      packets_sent[host][0]++;
      sent_packets++;
    end
  endtask

  task automatic expect_message(int conn, int seq, longint unsigned base, int total,
                                logic [31:0] imm, ck_status_e status, int poison_beat = -1);
    placed_t entry;
    exp_cpl[conn].push_back('{conn, seq, total, imm, status});
    exp_resp.push_back('{PT_ACK, conn, seq, status});
    entry.conn = conn;
    entry.seq = seq;
    entry.base = base;
    entry.total = total;
    entry.poison_beat = poison_beat;
    placed.push_back(entry);
  endtask

  // AXI WRITE SLAVE
  // Write data may arrive ahead of its address, as AXI4 allows, and waits here for it. With
  // aw_waits_w the slave takes an address only together with the first beat of its burst, so
  // it waits for WVALID before AWREADY and for AWVALID before WREADY, as AXI4 also allows.
  logic [7:0] memory[longint unsigned];
  ck_axi_ax_t aw_queue[$];
  ck_axi_w_t w_queue[$];
  bit aw_waits_w = 1'b0;
  int aw_open = 0;  // addresses taken whose bursts still take beats
  int w_beat = 0;
  longint unsigned b_due[$];
  logic [1:0] b_resp[$];
  localparam longint unsigned B_HELD = 64'h7FFF_FFFF_FFFF_FFFF;
  bit b_hold = 1'b0;  // responses wait until a test gives them a due cycle
  bit record_handshakes = 1'b0;
  longint unsigned aw_cycles[$];  // cycle of each AW handshake, while recording
  longint unsigned b_cycles[$];  // cycle of each B handshake, while recording

  logic aw_ready_q;
  logic w_ready_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_q;
    axi_rsp.w_ready  = w_ready_q;
    if (aw_waits_w) begin
      axi_rsp.aw_ready = aw_ready_q && w_ready_q && axi_req.w_valid && aw_open == 0;
      axi_rsp.w_ready  = w_ready_q && (aw_open != 0 || (axi_req.aw_valid && axi_rsp.aw_ready));
    end
    axi_rsp.b_valid  = b_valid_q;
    axi_rsp.b.resp   = b_resp_q;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= '0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_queue.push_back(axi_req.aw);
        if (record_handshakes) aw_cycles.push_back(cycle);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) w_queue.push_back(axi_req.w);
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        longint unsigned address;
        ck_axi_w_t beat;
        beat = w_queue.pop_front();
        address = aw_queue[0].addr + 32 * w_beat;
        if (aw_queue[0].size != 3'd5 || aw_queue[0].burst != AXI_BURST_INCR)
          fail("AW size or burst type");
        if ((aw_queue[0].addr & 'hFFF) + 32 * (aw_queue[0].len + 1) > 4096)
          fail($sformatf("burst at %h crosses 4 KB", aw_queue[0].addr));
        for (int k = 0; k < 32; k++) begin
          if (beat.strb[k]) memory[address+k] = beat.data[8*k+:8];
        end
        if (beat.last != (w_beat == aw_queue[0].len)) fail("WLAST on the wrong beat");
        if (beat.last) begin
          longint unsigned due;
          due = cycle + b_latency + urand(4);
          b_due.push_back(b_hold ? B_HELD : due);
          b_resp.push_back(error_bursts.exists(aw_queue[0].addr
                           ) ? error_bursts[aw_queue[0].addr] : AXI_RESP_OKAY);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      aw_open <= aw_queue.size();
      // B responses in order, each no earlier than its due cycle
      if (!b_valid_q || axi_req.b_ready) begin
        if (b_valid_q) begin
          void'(b_due.pop_front());
          void'(b_resp.pop_front());
          if (record_handshakes) b_cycles.push_back(cycle);
        end
        if (b_due.size() > 0 && b_due[0] <= cycle) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= b_resp[0];
        end else begin
          b_valid_q <= 1'b0;
        end
      end
      aw_ready_q <= urand(100) < aw_ready_pct;
      w_ready_q  <= urand(100) < w_ready_pct;
    end
  end

  // COMPLETION AND RESPONSE SINKS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cpl_rsp.ready <= 1'b0;
      resp_ready    <= 1'b0;
    end else begin
      if (cpl_req.valid && cpl_rsp.ready) begin
        if (!cpl_req.cpl.recv) begin
          if (exp_scpl.size() == 0 || exp_scpl[0] != cpl_req.cpl)
            fail("unexpected send completion");
          else void'(exp_scpl.pop_front());
        end else begin
          int conn;
          conn = int'(cpl_req.cpl.conn);
          last_rcpl_cycle = cycle;
          if (exp_cpl[conn].size() == 0) begin
            fail($sformatf("unexpected receive completion conn %0d seq %0d", conn, cpl_req.cpl.seq
                 ));
          end else begin
            cpl_exp_t expected;
            expected = exp_cpl[conn].pop_front();
            if (int'(cpl_req.cpl.seq) != expected.seq || int'(cpl_req.cpl.length) != expected.length
                || cpl_req.cpl.status != expected.status || cpl_req.cpl.imm != expected.imm) begin
              fail($sformatf(
                   "completion conn %0d: seq %0d len %0d st %0d imm %h, expected seq %0d len %0d st %0d imm %h",
                   conn,
                   cpl_req.cpl.seq,
                   cpl_req.cpl.length,
                   cpl_req.cpl.status,
                   cpl_req.cpl.imm,
                   expected.seq,
                   expected.length,
                   expected.status,
                   expected.imm
                   ));
            end
          end
        end
      end
      if (resp_valid && resp_ready && resp.ptype == PT_CTS) begin
        take_cts(resp);
      end else if (resp_valid && resp_ready) begin
        int found;
        int conn;
        found = -1;
        conn  = int'(resp.conn) ^ 21;
        if (resp.ptype == PT_ACK) begin
          if (last_ack.exists(conn) && int'(resp.seq) <= last_ack[conn]) begin
            if (ack_restart.exists(conn)) ack_restart.delete(conn);
            else
              fail($sformatf("ACK conn %0d seq %0d after seq %0d", conn, resp.seq, last_ack[conn]));
          end
          last_ack[conn] = int'(resp.seq);
        end
        for (int index = 0; index < exp_resp.size(); index++) begin
          if (found < 0 && exp_resp[index].ptype == resp.ptype && exp_resp[index].conn == conn
              && exp_resp[index].seq == int'(resp.seq))
            found = index;
        end
        if (found < 0 && allow_nack && resp.ptype == PT_NACK) begin
          nack_seen_seq[conn*65536+int'(resp.seq)] = 1;
        end else if (found < 0) begin
          fail($sformatf(
               "unexpected response %s conn %0d seq %0d", resp.ptype.name(), conn, resp.seq));
        end else begin
          if (resp.status != exp_resp[found].status || resp.dst != conn_src(
                  conn
              ) || resp.gen != GEN_W'(conn + 3))
            fail($sformatf("response fields for conn %0d seq %0d", conn, resp.seq));
          if (resp.ptype == PT_NACK) nack_seen_seq[conn*65536+int'(resp.seq)] = 1;
          exp_resp.delete(found);
        end
      end
      if (rx_resp_valid) begin
        if (exp_rx[0].size() != 0 && exp_rx[0][0] == rx_resp) void'(exp_rx[0].pop_front());
        else if (exp_rx[1].size() != 0 && exp_rx[1][0] == rx_resp) void'(exp_rx[1].pop_front());
        else fail($sformatf("unexpected received response %p", rx_resp));
      end
      cpl_rsp.ready <= !hold_cpl && urand(100) < cpl_ready_pct;
      resp_ready    <= !hold_resp && urand(100) < resp_ready_pct;
      seen_drop += int'(evt.drop_pkt);
      seen_nack += int'(evt.nack_sent);
      seen_gap += int'(evt.seq_gap);
      seen_write_err += int'(evt.write_error);
      seen_timeout += int'(evt.timeout);
      seen_ejected += int'(evt.pkt_ejected);
      seen_rts += int'(evt.rts_received);
      seen_data_drop += int'(evt.data_drop);
    end
  end

  // SEND COMPLETIONS FROM THE INJECTION SIDE
  ck_cpl_t scpl_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      scpl_valid <= 1'b0;
      scpl       <= '0;
    end else begin
      if (scpl_valid && scpl_ready) void'(scpl_queue.pop_front());
      if (scpl_valid && !scpl_ready) scpl_valid <= 1'b1;
      else if (scpl_queue.size() > 0 && urand(4) == 0) begin
        scpl_valid <= 1'b1;
        scpl       <= scpl_queue[0];
      end else scpl_valid <= 1'b0;
    end
  end

  task automatic add_scpl(int tag);
    ck_cpl_t record;
    record        = '0;
    record.recv   = 1'b0;
    record.tag    = TAG_W'(tag);
    record.conn   = CONN_W'(tag % 64);
    record.seq    = MSG_SEQ_W'(tag);
    record.status = ST_OK;
    scpl_queue.push_back(record);
    exp_scpl.push_back(record);
  endtask

  // RESPONSE PACKETS TO THE INJECTION SIDE
  task automatic send_response(int host, ck_ptype_e ptype, int conn, int seq, ck_status_e status);
    ck_hdr_t  hdr;
    ck_resp_t expected;
    hdr = '0;
    hdr.route.src = conn_src(conn);
    hdr.route.ptype = ptype;
    hdr.conn = CONN_W'(conn);
    hdr.gen = GEN_W'(conn);
    hdr.seq = MSG_SEQ_W'(seq);
    if (ptype == PT_CTS) begin
      hdr.msg.cts.tracker = TRACKER_W'(seq);
      hdr.msg.cts.xfer    = XFER_W'(conn);
    end else begin
      hdr.msg.ack.status = status;
    end
    rsp_queue[host].push_back(header_flit(hdr, 1'b1));
    packets_sent[host][5]++;
    sent_packets++;
    expected = '0;
    expected.ptype = ptype;
    expected.dst = conn_src(conn);
    expected.conn = CONN_W'(conn);
    expected.gen = GEN_W'(conn);
    expected.seq = MSG_SEQ_W'(seq);
    expected.status = ptype == PT_CTS ? ST_OK : status;
    expected.tracker = ptype == PT_CTS ? TRACKER_W'(seq) : '0;
    expected.xfer = ptype == PT_CTS ? XFER_W'(conn) : '0;
    // The two outputs may deliver in either order, so order is kept per output only.
    exp_rx[host].push_back(expected);
  endtask

  // RENDEZVOUS SENDER MODEL
  // A pending rendezvous waits for its CTS. DATA then follows at once, in a random packet order
  // spread over both outputs, unless the test sends it later itself.
  typedef struct {
    int              conn;
    int              seq;
    longint unsigned base;
    int              total;
    int              xfer;
    bit              auto_data;
    int              poison_beat;
  } rdv_t;

  rdv_t rdv_pending[int];  // conn * 65536 + seq, waiting for the CTS
  int cts_tracker[int];  // tracker index from the CTS, by the same key
  int cts_open[int];  // tracker entries handed out and not yet completed, to their key
  bit data_sent[int];  // every DATA packet of the message is queued
  int rts_sent = 0;
  int cts_seen = 0;

  function automatic int msg_key(int conn, int seq);
    return conn * 65536 + (seq & 16'hFFFF);
  endfunction

  function automatic ck_hdr_t request_header(int conn, int seq, ck_ptype_e ptype, int len);
    ck_hdr_t hdr;
    hdr = '0;
    hdr.route.dst = '{z: 5'd1, y: 5'd2, x: 5'd3};
    hdr.route.src = conn_src(conn);
    hdr.route.len = LEN_W'(len);
    hdr.route.ptype = ptype;
    hdr.route.adaptive = ptype == PT_DATA;
    hdr.conn = CONN_W'(conn);
    hdr.gen = GEN_W'(conn + 3);
    hdr.seq = MSG_SEQ_W'(seq);
    return hdr;
  endfunction

  function automatic void send_rts(int host, int conn, int seq, longint unsigned base, int total,
                                   logic [31:0] imm, bit auto_data = 1'b1, int poison_beat = -1);
    ck_hdr_t hdr;
    int key;
    hdr = request_header(conn, seq, PT_RTS, 0);
    hdr.route.dst_host = host[0];
    hdr.msg.first.addr = ADDR_W'(base);
    hdr.msg.first.total = MSG_LEN_W'(total);
    hdr.msg.first.imm = imm;
    hdr.msg.first.xfer = XFER_W'((conn * 7 + seq) % 251);
    key = msg_key(conn, seq);
    rdv_pending[key] = '{conn, seq, base, total, (conn * 7 + seq) % 251, auto_data, poison_beat};
    port_queue[host].push_back(header_flit(hdr, 1'b1));
    packets_sent[host][0]++;
    sent_packets++;
    rts_sent++;
  endfunction

  // One DATA packet, optionally with faults, payload from the message pattern or filler.
  function automatic void send_data_packet(int host, int conn, int seq, int tracker, int offset,
                                           int total, int len = -1, int gen_delta = 0,
                                           bit junk = 1'b0, int poison_beat = -1);
    ck_hdr_t hdr;
    int bytes;
    bytes = total - offset > 256 ? 256 : total - offset;
    if (bytes < 1) bytes = 32;
    if (len < 0) len = (bytes + 31) / 32;
    hdr = request_header(conn, seq, PT_DATA, len);
    hdr.route.dst_host = host[0];
    hdr.gen = GEN_W'(conn + 3 + gen_delta);
    hdr.msg.data.offset = OFFSET_W'(offset);
    hdr.msg.data.tracker = TRACKER_W'(tracker);
    port_queue[host].push_back(header_flit(hdr, 1'b0));
    for (int beat = 0; beat < len; beat++) begin
      ck_flit_t flit;
      flit = '0;
      flit.vc = ck_vc(CLASS_REQ, KIND_D0);
      flit.tail = beat == len - 1;
      flit.poison = offset / 32 + beat == poison_beat;
      for (int k = 0; k < 32; k++) begin
        int byte_offset;
        byte_offset = offset + 32 * beat + k;
        flit.data[8*k+:8] = !junk && byte_offset < total ? pattern(conn, seq, byte_offset) : 8'hEE;
      end
      port_queue[host].push_back(flit);
    end
    packets_sent[host][0]++;
    sent_packets++;
  endfunction

  // Every DATA packet of a message, in a random order over both outputs.
  function automatic void send_all_data(int key, int skip_packet = -1);
    rdv_t m;
    int   order[$];
    m = rdv_pending[key];
    data_sent[key] = 1'b1;
    for (int packet = 0; packet < (m.total + 255) / 256; packet++) begin
      if (packet != skip_packet) order.push_back(packet);
    end
    order.shuffle();
    foreach (order[index]) begin
      send_data_packet(urand(2), m.conn, m.seq, cts_tracker[key], 256 * order[index], m.total, -1,
                       0, 1'b0, m.poison_beat);
    end
  endfunction

  task automatic take_cts(ck_resp_t cts);
    int conn;
    int key;
    conn = int'(cts.conn) ^ 21;
    key  = msg_key(conn, int'(cts.seq));
    cts_seen++;
    if (!rdv_pending.exists(key)) begin
      fail($sformatf("CTS for conn %0d seq %0d without an RTS", conn, cts.seq));
    end else if (cts_tracker.exists(key)) begin
      fail($sformatf("second CTS for conn %0d seq %0d", conn, cts.seq));
    end else begin
      if (cts.dst != conn_src(
              conn
          ) || cts.gen != GEN_W'(conn + 3) || cts.status != ST_OK ||
              int'(cts.xfer) != rdv_pending[key].xfer)
        fail($sformatf("CTS fields for conn %0d seq %0d: %p", conn, cts.seq, cts));
      if (int'(cts.tracker) >= CFG.tracker_entries)
        fail($sformatf("CTS tracker %0d out of range", cts.tracker));
      // An entry is freed when its completion is queued, which the testbench sees later, so only
      // an entry whose DATA has not all been sent is certainly still in use.
      if (cts_open.exists(int'(cts.tracker)) && !data_sent.exists(cts_open[int'(cts.tracker)]))
        fail($sformatf("CTS tracker %0d already open", cts.tracker));
      cts_open[int'(cts.tracker)] = key;
      cts_tracker[key] = int'(cts.tracker);
      if (rdv_pending[key].auto_data) send_all_data(key);
    end
  endtask

  // A receive completion closes the tracker entry of a rendezvous message.
  always @(posedge clk) begin
    if (rst_n && cpl_req.valid && cpl_rsp.ready && cpl_req.cpl.recv) begin
      int key;
      key = msg_key(int'(cpl_req.cpl.conn), int'(cpl_req.cpl.seq));
      if (cts_tracker.exists(key)) cts_open.delete(cts_tracker[key]);
    end
  end

  // A rendezvous message expected to complete.
  task automatic expect_rdv(int host, int conn, int seq, longint unsigned base, int total,
                            logic [31:0] imm, bit auto_data = 1'b1, int poison_beat = -1);
    expect_message(conn, seq, base, total, imm, poison_beat >= 0 ? ST_READ_ERR : ST_OK,
                   poison_beat);
    send_rts(host, conn, seq, base, total, imm, auto_data, poison_beat);
    exp_rts++;
  endtask

  task automatic wait_cts(int conn, int seq, int limit = 20_000);
    int waited;
    waited = 0;
    while (!cts_tracker.exists(
        msg_key(conn, seq)
    ) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!cts_tracker.exists(msg_key(conn, seq)))
      fail($sformatf("no CTS for conn %0d seq %0d", conn, seq));
  endtask

  task automatic wait_quiet(int limit = 20_000);
    int waited;
    waited = 0;
    while ((queued_flits() != 0 || b_due.size() != 0
            || aw_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
  endtask

  // WAITING AND FINAL CHECKS
  function automatic bit all_done();
    if (queued_flits() != 0 || exp_resp.size() != 0) return 0;
    if (exp_scpl.size() != 0 || b_due.size() != 0 || aw_queue.size() != 0) return 0;
    if (exp_rx[0].size() != 0 || exp_rx[1].size() != 0) return 0;
    for (int conn = 0; conn < NCONN; conn++) if (exp_cpl[conn].size() != 0) return 0;
    return 1;
  endfunction

  task automatic wait_done(int limit = 100_000);
    int waited;
    waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!all_done()) fail("traffic did not drain");
  endtask

  task automatic check_memory();
    longint unsigned expected_bytes;
    expected_bytes = 0;
    foreach (placed[index]) begin
      for (int k = 0; k < placed[index].total; k++) begin
        longint unsigned address;
        address = placed[index].base + k;
        if (placed[index].poison_beat == k / 32) begin
          if (memory.exists(address)) fail($sformatf("poisoned byte written at %h", address));
        end else begin
          expected_bytes++;
          if (!memory.exists(address)) begin
            fail(
                $sformatf(
                "byte %0d of conn %0d seq %0d not written", k, placed[index].conn, placed[index].seq
                ));
            break;
          end else if (memory[address] != pattern(placed[index].conn, placed[index].seq, k)) begin
            fail($sformatf(
                 "byte %0d of conn %0d seq %0d wrong", k, placed[index].conn, placed[index].seq));
            break;
          end
        end
      end
    end
    if (longint'(memory.size()) != expected_bytes)
      fail($sformatf("%0d bytes written, %0d expected", memory.size(), expected_bytes));
  endtask

  task automatic check_counts();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (packets_sent[host][vc] != credits_back[host][vc])
          fail($sformatf(
               "host %0d vc %0d: %0d packets, %0d credits",
               host,
               vc,
               packets_sent[host][vc],
               credits_back[host][vc]
               ));
      end
    end
    if (seen_ejected != sent_packets)
      fail($sformatf("pkt_ejected %0d of %0d", seen_ejected, sent_packets));
    if (seen_drop != exp_drop) fail($sformatf("drop_pkt %0d, expected %0d", seen_drop, exp_drop));
    if (seen_nack != exp_nack) fail($sformatf("nack_sent %0d, expected %0d", seen_nack, exp_nack));
    if (seen_gap != exp_gap) fail($sformatf("seq_gap %0d, expected %0d", seen_gap, exp_gap));
    if (seen_write_err != exp_write_err)
      fail($sformatf("write_error %0d, expected %0d", seen_write_err, exp_write_err));
    if (seen_timeout != exp_timeout)
      fail($sformatf("timeout %0d, expected %0d", seen_timeout, exp_timeout));
    if (seen_rts != exp_rts) fail($sformatf("rts_received %0d, expected %0d", seen_rts, exp_rts));
    if (seen_data_drop != exp_data_drop)
      fail($sformatf("data_drop %0d, expected %0d", seen_data_drop, exp_data_drop));
    if (cts_open.size() != 0) fail($sformatf("%0d tracker entries still open", cts_open.size()));
    repeat (4) @(posedge clk);
    if (!idle) fail("idle low with no work");
  endtask

  // TESTS
  int next_seq[NCONN];
  longint unsigned nack_base[int];

  // Bases never overlap, so every byte written belongs to one message.
  longint unsigned next_base = 64'h0000_1234_5000;

  function automatic longint unsigned random_base(int total);
    longint unsigned base;
    base = next_base + 32 * urand(128);
    next_base = (base + total + 4096 + 32 * urand(64)) & ~64'h1F;
    return base;
  endfunction

  // A message that must complete with ST_OK, at a fresh address
  task automatic send_ok(int host, int conn, int seq, int total, logic [31:0] imm);
    longint unsigned base;
    base = random_base(total);
    expect_message(conn, seq, base, total, imm, ST_OK);
    send_message(host, conn, seq, base, total, imm);
  endtask

  // Messages of many sizes on many connections, over both outputs.
  task automatic test_random(int messages);
    int sizes[] = '{1, 31, 32, 33, 255, 256, 257, 1000, 4096, 4097, 8192};
    for (int index = 0; index < messages; index++) begin
      int conn;
      int total;
      int seq;
      longint unsigned base;
      logic [31:0] imm;
      conn  = urand(12) * 5;
      total = urand(3) == 0 ? 1 + urand(3000) : sizes[urand(sizes.size())];
      base  = random_base(total);
      seq   = next_seq[conn]++;
      imm   = $urandom;
      expect_message(conn, seq, base, total, imm, ST_OK);
      send_message(conn % 2, conn, seq, base, total, imm);
      if (urand(8) == 0) add_scpl(index);
      if (urand(6) == 0) send_response(urand(2), urand(2) ? PT_ACK : PT_CTS, conn, seq, ST_OK);
      while (port_queue[conn%2].size() + rsp_queue[conn%2].size() > 200) @(posedge clk);
    end
    wait_done();
  endtask

  // Poisoned beats, write errors and packets that match no state.
  task automatic test_errors();
    longint unsigned base;
    // poisoned beat 3 of the first packet
    base = random_base(600);
    expect_message(2, 0, base, 600, 32'h1, ST_READ_ERR, 3);
    send_message(0, 2, 0, base, 600, 32'h1, 3);
    // poisoned beat in the second packet
    base = random_base(600);
    expect_message(2, 1, base, 600, 32'h2, ST_READ_ERR, 9);
    send_message(0, 2, 1, base, 600, 32'h2, 9);
    // a write error on the second burst
    base = (random_base(512 + 4096) + 64'hFFF) & ~64'hFFF;
    error_bursts[base+256] = AXI_RESP_SLVERR;
    expect_message(3, 0, base, 512, 32'h3, ST_WRITE_ERR);
    send_message(1, 3, 0, base, 512, 32'h3);
    exp_write_err++;
    // a decode error on the first burst
    base = (random_base(512 + 4096) + 64'hFFF) & ~64'hFFF;
    error_bursts[base] = AXI_RESP_DECERR;
    expect_message(3, 1, base, 512, 32'h5, ST_WRITE_ERR);
    send_message(1, 3, 1, base, 512, 32'h5);
    exp_write_err++;
    // wrong generation, wrong source, disabled connection: every packet dropped
    send_message(0, 4, 0, random_base(300), 300, 0, -1, 0, 1);
    exp_drop += 2;
    send_message(0, 4, 0, random_base(300), 300, 0, -1, 0, 0, 1);
    exp_drop += 2;
    rconn[6].enable = 1'b0;
    send_message(0, 6, 0, random_base(40), 40, 0);
    exp_drop += 1;
    // the connection still works afterwards
    send_ok(0, 4, 0, 70, 32'h4);
    // a packet past the end of that message finds it closed
    begin
      ck_hdr_t hdr;
      hdr = request_header(4, 0, PT_EAGER_NEXT, 1);
      hdr.msg.data.offset = OFFSET_W'(70);
      port_queue[0].push_back(header_flit(hdr, 1'b0));
      port_queue[0].push_back('{head: 1'b0, tail: 1'b1, poison: 1'b0, vc: '0, data: '1});
      packets_sent[0][0]++;
      sent_packets++;
      exp_drop++;
    end
    // sequence gap: seq 1 missing, then an old seq 1 arrives and is dropped
    send_ok(1, 8, 0, 64, 32'h10);
    exp_cpl[8].push_back('{8, 1, 0, 32'h0, ST_SEQ_GAP});
    exp_gap++;
    send_ok(1, 8, 2, 300, 32'h12);
    send_message(1, 8, 1, random_base(300), 300, 0);
    exp_drop += 2;
    send_ok(1, 8, 3, 33, 32'h13);
    wait_done();
  endtask

  // Completions held back until the tracker is full, so later messages are refused.
  task automatic test_nack();
    int accepted;
    hold_cpl = 1'b1;
    allow_nack = 1'b1;
    resp_ready_pct = 100;
    for (int seq = 0; seq < CFG.tracker_entries + 20; seq++) nack_base[seq] = random_base(300);
    // the first tracker_entries messages always find an entry
    for (int seq = 0; seq < CFG.tracker_entries; seq++) begin
      exp_cpl[seq%4].push_back('{seq % 4, seq / 4, 300, 32'(seq), ST_OK});
      exp_resp.push_back('{PT_ACK, seq % 4, seq / 4, ST_OK});
    end
    for (int seq = 0; seq < CFG.tracker_entries + 20; seq++) begin
      int conn;
      conn = seq % 4;
      send_message(conn % 2, conn, seq / 4, nack_base[seq], 300, 32'(seq));
      if (seq < CFG.tracker_entries) placed.push_back('{conn, seq / 4, nack_base[seq], 300, -1});
    end
    while (queued_flits() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (seen_nack == 0) fail("no NACK with the tracker full");
    exp_nack = seen_nack;
    // Refused messages get no receive completion and no ACK, every other one both.
    accepted = CFG.tracker_entries;
    for (int seq = CFG.tracker_entries; seq < CFG.tracker_entries + 20; seq++) begin
      int conn;
      conn = seq % 4;
      if (!nack_seen_seq.exists(conn * 65536 + seq / 4)) begin
        placed.push_back('{conn, seq / 4, nack_base[seq], 300, -1});
        exp_cpl[conn].push_back('{conn, seq / 4, 300, 32'(seq), ST_OK});
        exp_resp.push_back('{PT_ACK, conn, seq / 4, ST_OK});
        accepted++;
      end
    end
    if (accepted + seen_nack != CFG.tracker_entries + 20) fail("NACK for an accepted message");
    hold_cpl = 1'b0;
    wait_done();
  endtask

  // A message missing its second packet times out; its late packet is dropped.
  task automatic test_timeout();
    longint unsigned base;
    ni_cfg.msg_timeout = 24'd300;
    base = random_base(400);
    send_message(0, 10, 0, base, 400, 32'hAA, -1, 0, 0, 0, 1);
    placed.push_back('{10, 0, base, 256, -1});
    exp_cpl[10].push_back('{10, 0, 400, 32'hAA, ST_TIMEOUT});
    exp_timeout++;
    wait_done(2000);
    // late second packet of the timed-out message
    begin
      ck_hdr_t hdr;
      hdr = '0;
      hdr.route.src = conn_src(10);
      hdr.route.len = 5;
      hdr.route.ptype = PT_EAGER_NEXT;
      hdr.conn = 10;
      hdr.gen = GEN_W'(13);
      hdr.seq = 0;
      hdr.msg.data.offset = 256;
      port_queue[0].push_back(header_flit(hdr, 1'b0));
      for (int beat = 0; beat < 5; beat++) begin
        ck_flit_t flit;
        flit = '0;
        flit.tail = beat == 4;
        port_queue[0].push_back(flit);
      end
      packets_sent[0][0]++;
      sent_packets++;
      exp_drop++;
    end
    send_ok(0, 10, 1, 100, 32'hAB);
    wait_done();
  endtask

  // A connection reset discards the open message, and the connection restarts at seq 0.
  task automatic test_reset();
    longint unsigned base;
    base = random_base(600);
    send_message(1, 11, 0, base, 600, 32'h1, -1, 0, 0, 0, 1);
    placed.push_back('{11, 0, base, 256, -1});
    repeat (300) @(posedge clk);
    @(posedge clk);
    rconn_reset     <= 1'b1;
    rconn_reset_idx <= 11;
    @(posedge clk);
    rconn_reset <= 1'b0;
    repeat (5) @(posedge clk);
    send_ok(1, 11, 0, 200, 32'h2);
    wait_done();
  endtask

  // RCONN_RESET with writes outstanding. An entry that has taken all its blocks at the reset is
  // complete and released with its completion and ACK once its writes are back. Any other entry
  // is closed: DATA after the reset is dropped and counted, and the entry is freed with neither.
  task automatic pulse_rconn_reset(int conn);
    rconn_reset     <= 1'b1;
    rconn_reset_idx <= CONN_W'(conn);
    ack_restart[conn] = 1'b1;
    @(posedge clk);
    rconn_reset <= 1'b0;
  endtask

  // Pairs of connection resets two cycles apart, the closest that two APB writes can come, while
  // the headers of two other connections pass the check stage. Every reset must take effect, so
  // connections that had reached sequence 2 take sequence 0 again afterwards. Each connection
  // keeps to one output, as eager messages do in the network, because the two outputs may
  // deliver in either order.
  task automatic test_reset_pair();
    for (int conn = 50; conn < 54; conn++) begin
      for (int seq = 0; seq < 2; seq++) begin
        send_ok(conn % 2, conn, seq, 200, 32'(4 * conn + seq));
      end
    end
    wait_done();
    for (int seq = 0; seq < 32; seq++) begin
      send_ok(seq % 2, 12 + seq % 2, seq / 2, 100, 32'(seq));
    end
    for (int pair = 0; pair < 8; pair++) begin
      repeat (3 + pair) @(posedge clk);
      pulse_rconn_reset(50 + 2 * (pair % 2));
      @(posedge clk);
      pulse_rconn_reset(51 + 2 * (pair % 2));
    end
    wait_done();
    for (int conn = 50; conn < 54; conn++) begin
      send_ok(conn % 2, conn, 0, 200, 32'(conn));
    end
    wait_done();
  endtask

  // An entry complete at RCONN_RESET is released once its writes are back, after software has
  // moved the connection to a new generation. Its ACK must carry the message's own generation,
  // so that the sender drops it rather than take it for a new message of the same number. With
  // move_source the connection is also given to another source and send connection before the
  // old entry's writes are back, and the ACK still goes to the sender of the message.
  task automatic test_reset_ack(int host, int conn, logic [31:0] imm, bit move_source);
    b_latency = 200;
    send_ok(host, conn, 0, 300, imm);
    wait_bytes(300);
    repeat (20) @(posedge clk);
    if (b_due.size() == 0) fail("write responses back before the reset");
    if (move_source) begin
      rconn[conn].src = conn_src(7);
      rconn[conn].remote_conn = CONN_W'(7 ^ 21);
    end
    rconn[conn].gen = GEN_W'(conn + 4);
    pulse_rconn_reset(conn);
    wait_done();
    b_latency = 6;
  endtask

  // The numbering restarts at zero, so the sender model drops the old messages' keys.
  function automatic void forget_rdv(int conn, int seq);
    int key;
    key = msg_key(conn, seq);
    if (cts_tracker.exists(key)) cts_open.delete(cts_tracker[key]);
    cts_tracker.delete(key);
    rdv_pending.delete(key);
    data_sent.delete(key);
  endfunction

  task automatic wait_bytes(int count, int limit = 20_000);
    int waited;
    waited = 0;
    while ((memory.size() < count || aw_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (memory.size() < count)
      fail($sformatf("%0d bytes written, %0d expected", memory.size(), count));
  endtask

  task automatic test_rcv_reset();
    longint unsigned base[3];
    int tracker;
    int written;

    // Write responses held 200 cycles: seq 0 and 2 are complete at the reset, seq 1 is not.
    b_latency = 200;
    base[0]   = random_base(600);
    expect_rdv(0, 40, 0, base[0], 600, 32'h400);
    base[1] = random_base(1000);
    send_rts(0, 40, 1, base[1], 1000, 32'h401, 1'b0);
    exp_rts++;
    base[2] = random_base(300);
    expect_message(40, 2, base[2], 300, 32'h402, ST_OK);
    send_message(0, 40, 2, base[2], 300, 32'h402);
    wait_cts(40, 0);
    wait_cts(40, 1);
    tracker = cts_tracker[msg_key(40, 1)];
    send_data_packet(1, 40, 1, tracker, 0, 1000);
    send_data_packet(0, 40, 1, tracker, 256, 1000);
    placed.push_back('{40, 1, base[1], 512, -1});
    wait_bytes(600 + 512 + 300);
    repeat (20) @(posedge clk);
    if (b_due.size() == 0) fail("write responses back before the reset");
    pulse_rconn_reset(40);
    send_data_packet(1, 40, 1, tracker, 512, 1000);
    send_data_packet(0, 40, 1, tracker, 768, 1000);
    exp_drop += 2;
    exp_data_drop += 2;
    // the new numbering waits behind the messages from before the reset
    base[0] = random_base(100);
    expect_message(40, 0, base[0], 100, 32'h410, ST_OK);
    send_message(0, 40, 0, base[0], 100, 32'h410);
    repeat (50) @(posedge clk);
    if (exp_cpl[40].size() != 3) fail("conn 40 released before its writes were back");
    forget_rdv(40, 1);
    wait_done();
    forget_rdv(40, 0);
    b_latency = 6;

    // Reset between the DATA packets of a message: the rest arrives after it and is dropped.
    base[0]   = random_base(2048);
    send_rts(1, 41, 0, base[0], 2048, 32'h411, 1'b0);
    exp_rts++;
    wait_cts(41, 0);
    tracker = cts_tracker[msg_key(41, 0)];
    for (int packet = 0; packet < 4; packet++)
      send_data_packet(packet % 2, 41, 0, tracker, 256 * packet, 2048);
    placed.push_back('{41, 0, base[0], 1024, -1});
    wait_quiet();
    rconn_reset     <= 1'b1;
    rconn_reset_idx <= CONN_W'(41);
    for (int packet = 4; packet < 8; packet++)
      send_data_packet(packet % 2, 41, 0, tracker, 256 * packet, 2048);
    exp_drop += 4;
    exp_data_drop += 4;
    @(posedge clk);
    rconn_reset <= 1'b0;
    forget_rdv(41, 0);
    wait_quiet();
    if (exp_cpl[41].size() != 0) fail("conn 41 expects nothing");
    base[0] = random_base(300);
    expect_rdv(1, 41, 0, base[0], 300, 32'h412);
    wait_done();

    // Reset in the cycle after the last write response: the message is complete.
    written = memory.size() + 512;
    base[0] = random_base(512);
    expect_rdv(0, 42, 0, base[0], 512, 32'h420);
    wait_cts(42, 0);
    do
      @(negedge clk);
    while (!(axi_rsp.b_valid && axi_req.b_ready && b_due.size() == 1 && memory.size() == written &&
             aw_queue.size() == 0 && queued_flits() == 0));
    @(posedge clk);
    pulse_rconn_reset(42);
    wait_done();
  endtask

  // An EAGER_NEXT that arrives after the last packet of its message, at the offset that would
  // follow it, continues no open message and must be dropped without a write.
  task automatic send_stray_next(int host, int conn, int seq, int offset, int len);
    ck_hdr_t hdr;
    hdr = request_header(conn, seq, PT_EAGER_NEXT, len);
    hdr.route.dst_host = host[0];
    hdr.msg.data.offset = OFFSET_W'(offset);
    port_queue[host].push_back(header_flit(hdr, 1'b0));
    for (int beat = 0; beat < len; beat++) begin
      ck_flit_t flit;
      flit = '0;
      flit.vc = ck_vc(CLASS_REQ, KIND_D0);
      flit.tail = beat == len - 1;
      for (int k = 0; k < 32; k++) flit.data[8*k+:8] = 8'hC3;
      port_queue[host].push_back(flit);
    end
    packets_sent[host][0]++;
    sent_packets++;
    exp_drop++;
  endtask

  task automatic test_stray_next();
    int totals[] = '{512, 100, 300, 256};
    for (int round = 0; round < 8; round++) begin
      int host;
      int conn;
      int seq;
      int total;
      longint unsigned base;
      host  = round % 2;
      conn  = 20 + round % 4;
      total = totals[round%4];
      seq   = next_seq[conn]++;
      base  = random_base(total + 512);
      expect_message(conn, seq, base, total, 32'(round), ST_OK);
      send_message(host, conn, seq, base, total, 32'(round));
      if (round >= 4) wait_done();
      send_stray_next(host, conn, seq, 256 * ((total + 255) / 256), 1 + round % 3);
      wait_done();
    end
    // the connections still take messages
    for (int conn = 20; conn < 24; conn++) begin
      int seq;
      seq = next_seq[conn]++;
      send_ok(conn % 2, conn, seq, 600, 32'(conn));
    end
    wait_done();
  endtask

  // FIRST CYCLE AFTER A BLOCK RESET
  // The unit takes rst_n as it comes, so the first cycle after a reset is the one that ends at
  // the first rising edge with rst_n high. The specification holds off only the command port and
  // APB in that cycle, and clocks the interface units in it (Clock and reset, Clock enables), so
  // a header offered at a host output then may be taken in that cycle or later, and what becomes
  // of it is the model's to check. The monitor below checks, at that edge, that every header
  // the test named for the reset is on its output, and counts what was taken there.
  bit first_watch = 1'b0;  // count the releases from here on
  bit rst_seen = 1'b0;  // rst_n at the rising edge before
  bit first_named[NUM_HOSTS];
  ck_flit_t first_flit[NUM_HOSTS];
  int first_releases = 0;  // releases while watching
  int first_offered = 0;  // releases with every named header on its output in the first cycle
  int first_req = 0;  // request headers named, and taken in the first cycle
  int first_req_taken = 0;
  int first_rsp = 0;  // response headers named, and taken in the first cycle
  int first_rsp_taken = 0;
  int first_alone = 0;  // releases with one header, and taken in the first cycle
  int first_alone_taken = 0;

  always @(posedge clk) begin
    if (rst_n && !rst_seen && first_watch) begin
      int named;
      int taken;
      bit offered;
      first_releases++;
      named   = 0;
      taken   = 0;
      offered = 1'b1;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (!first_named[host]) continue;
        named++;
        if (first_flit[host].vc == ck_vc(CLASS_RSP, KIND_D0)) first_rsp++;
        else first_req++;
        if (ej_valid[host] !== 1'b1 || ej_flit[host] !== first_flit[host]) begin
          offered = 1'b0;
          fail($sformatf("reset %0d: the header named for output %0d is not offered in the first cycle after it",
                         first_releases, host));
        end else if (ej_ready[host] === 1'b1) begin
          taken++;
          if (first_flit[host].vc == ck_vc(CLASS_RSP, KIND_D0)) first_rsp_taken++;
          else first_req_taken++;
        end
      end
      if (named == 0) begin
        offered = 1'b0;
        fail($sformatf("reset %0d: no header named for the first cycle after it", first_releases));
      end
      if (offered) first_offered++;
      if (named == 1) begin
        first_alone++;
        first_alone_taken += taken;
      end
      first_named = '{default: 1'b0};
    end
    rst_seen = rst_n;
  end

  // Flits of an eager message of total bytes: a header and up to eight payload flits per packet.
  function automatic int message_flits(int total);
    int flits;
    flits = 0;
    for (int offset = 0; offset < total; offset += 256) begin
      flits += 1 + ((total - offset > 256 ? 256 : total - offset) + 31) / 32;
    end
    return flits;
  endfunction

  // Names the header at the front of an output's request or response queue for the first cycle
  // after the reset under way. The queue must have held nothing before it.
  task automatic name_first(int host, bit response, int flits);
    int size;
    size = response ? rsp_queue[host].size() : port_queue[host].size();
    if (size != flits) fail($sformatf("output %0d holds more than the first message", host));
    first_named[host] = 1'b1;
    first_flit[host]  = response ? rsp_queue[host][0] : port_queue[host][0];
  endtask

  // A block reset in mid-traffic loses every packet inside the node. The router and the memory
  // are reset with the unit, so the outputs start again empty with all their credits, writes in
  // flight are gone, and every message without its receive completion is forgotten with the
  // bytes it wrote. Events counted up to the reset stand as they were seen.
  task automatic forget_in_flight();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      port_queue[host].delete();
      rsp_queue[host].delete();
      exp_rx[host].delete();
      drive_inside[host] = 1'b0;
      drive_rsp[host] = 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credits_left[host][vc] = CFG.eject_credits;
        packets_sent[host][vc] = credits_back[host][vc];
      end
    end
    for (int conn = 0; conn < NCONN; conn++) begin
      for (int k = 0; k < exp_cpl[conn].size(); k++) begin
        // numbering restarts at every reset, so the newest entry of its number is the open one
        for (int index = placed.size() - 1; index >= 0; index--) begin
          if (placed[index].conn == conn && placed[index].seq == exp_cpl[conn][k].seq) begin
            for (int b = 0; b < placed[index].total; b++) begin
              if (memory.exists(placed[index].base + b)) memory.delete(placed[index].base + b);
            end
            placed.delete(index);
            break;
          end
        end
      end
      exp_cpl[conn].delete();
      next_seq[conn] = 0;
    end
    exp_resp.delete();
    exp_scpl.delete();
    scpl_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    b_due.delete();
    b_resp.delete();
    w_beat = 0;
    last_ack.delete();
    ack_restart.delete();
    rdv_pending.delete();
    cts_tracker.delete();
    cts_open.delete();
    data_sent.delete();
    sent_packets   = seen_ejected;
    exp_drop       = seen_drop;
    exp_nack       = seen_nack;
    exp_gap        = seen_gap;
    exp_write_err  = seen_write_err;
    exp_timeout    = seen_timeout;
    exp_rts        = seen_rts;
    exp_data_drop  = seen_data_drop;
  endtask

  // Messages of several connections, each on the output its number gives, and a wait until part
  // of them has been taken and the traffic is in flight: packets still to deliver, a receive
  // completion due and a write outstanding.
  task automatic first_cycle_traffic(int conn, output bit in_flight);
    int count;
    int flits;
    int target;
    int waited;
    count = 2 + urand(4);
    flits = 0;
    for (int k = 0; k < count; k++) begin
      int c;
      int total;
      c = (conn + 3 * k) % NCONN;
      total = 256 + urand(1800);
      send_ok(c % 2, c, next_seq[c]++, total, 32'h1000 + 32'(k));
      flits += message_flits(total);
    end
    // from one packet to half the flits taken
    target = 10 + urand(flits / 2 > 10 ? flits / 2 - 9 : 1);
    waited = 0;
    do begin
      in_flight = flits - queued_flits() >= target && queued_flits() != 0 && !all_done()
          && (aw_queue.size() != 0 || b_due.size() != 0 || axi_req.aw_valid || axi_req.w_valid);
      if (!in_flight) @(posedge clk);
      waited++;
    end while (!in_flight && waited < 5000);
  endtask

  // Block resets, one per connection, each followed by a message of 1,000 bytes on that
  // connection whose header is offered from the reset on. Every fourth reset also offers the
  // first header of a message of the next connection on the other output, and every fourth a
  // response there. The connection reset index points at the connection throughout, without a
  // reset request. The reset lasts one to four rising edges. With mid_traffic each reset falls
  // while messages of several connections are in flight, and the message after it waits until
  // the last one has drained.
  bit mid_traffic = 1'b0;

  task automatic test_first_cycle();
    int resets_made;
    int in_traffic;
    valid_pct = 100;
    offer_in_reset = 1'b1;
    first_watch = 1'b1;
    resets_made = 0;
    in_traffic = 0;
    for (int conn = 0; conn < NCONN; conn++) begin
      int host;
      int other;
      bit in_flight;
      host  = conn % 2;
      other = (conn + 1) % NCONN;
      wait_done();
      in_flight = 1'b0;
      if (mid_traffic) begin
        first_cycle_traffic(conn, in_flight);
        if (in_flight) in_traffic++;
        else fail($sformatf("no traffic in flight for reset %0d", resets_made + 1));
      end
      @(posedge clk);
      rst_n <= 1'b0;
      rconn_reset_idx <= CONN_W'(conn);
      resets_made++;
      // the models change between edges, after everything the reset edge sampled
      @(negedge clk);
      if (mid_traffic) forget_in_flight();
      // a block reset starts every connection again at sequence number zero
      last_ack.delete();
      for (int c = 0; c < NCONN; c++) next_seq[c] = 0;
      send_ok(host, conn, next_seq[conn]++, 1000, 32'(conn));
      name_first(host, 1'b0, message_flits(1000));
      case (conn % 4)
        2: begin
          send_ok(1 - host, other, next_seq[other]++, 1000, 32'(other));
          name_first(1 - host, 1'b0, message_flits(1000));
        end
        3: begin
          send_response(1 - host, PT_ACK, other, conn, ST_OK);
          name_first(1 - host, 1'b1, 1);
        end
        default: ;
      endcase
      repeat (1 + urand(4)) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
    end
    wait_done();
    first_watch = 1'b0;
    $display("first_cycle: %0d resets%s, %0d with every named header offered in the first cycle after",
             resets_made, mid_traffic ? $sformatf(" (%0d with traffic in flight)", in_traffic) : "",
             first_offered);
    $display("first_cycle: taken in that cycle: %0d of %0d request headers, %0d of %0d responses, %0d of %0d headers offered alone",
             first_req_taken, first_req, first_rsp_taken, first_rsp, first_alone_taken,
             first_alone);
    if (first_releases != resets_made)
      fail($sformatf("%0d releases seen for %0d resets", first_releases, resets_made));
    if (first_offered != resets_made)
      fail($sformatf("only %0d of %0d resets were followed by their headers in the first cycle",
                     first_offered, resets_made));
  endtask

  // A connection reset requested in the first cycle after a block reset, with a message on
  // another connection offered from the reset on and taken in the same cycle.
  task automatic test_reset_first();
    valid_pct = 100;
    offer_in_reset = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int conn;
      conn = 40 + round;
      wait_done();
      @(posedge clk);
      rst_n <= 1'b0;
      last_ack.delete();
      send_ok(round % 2, conn, 0, 700, 32'(round));
      repeat (3) @(posedge clk);
      rst_n           <= 1'b1;
      rconn_reset     <= 1'b1;
      rconn_reset_idx <= CONN_W'(conn + 8);
      @(posedge clk);
      rconn_reset <= 1'b0;
    end
    wait_done();
  endtask

  // Every kind of work alone, so that idle rises right after each one and the idle check sees
  // the last cycles of each: a dropped response, a response, dropped requests with and without
  // payload, an eager message, a rendezvous, a send completion and a connection reset.
  task automatic wait_idle();
    int waited;
    wait_done();
    waited = 0;
    while (!idle && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) fail("idle stays low after the work is done");
    repeat (10) @(posedge clk);
  endtask

  task automatic test_idle();
    longint unsigned base;
    ck_hdr_t hdr;
    valid_pct = 100;
    resp_ready_pct = 100;
    cpl_ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      int host;
      int conn;
      host = round % 2;
      conn = 30 + round;
      hdr = '0;
      hdr.route.src = conn_src(conn);
      hdr.route.ptype = PT_ACK;
      hdr.conn = CONN_W'(conn);
      rsp_queue[host].push_back(header_flit(hdr, 1'b1, 1'b1));
      packets_sent[host][5]++;
      sent_packets++;
      exp_drop++;
      wait_idle();
      send_response(host, PT_ACK, conn, round, ST_OK);
      wait_idle();
      send_message(host, conn, 0, random_base(300), 300, 0, -1, 0, 1);
      exp_drop += 2;
      wait_idle();
      hdr = request_header(conn, 0, PT_RTS, 0);
      hdr.gen = hdr.gen + 1'b1;
      port_queue[host].push_back(header_flit(hdr, 1'b1));
      packets_sent[host][0]++;
      sent_packets++;
      exp_drop++;
      wait_idle();
      base = random_base(300);
      expect_message(conn, next_seq[conn], base, 300, 32'(round), ST_OK);
      send_message(host, conn, next_seq[conn]++, base, 300, 32'(round));
      wait_idle();
      base = random_base(600);
      expect_rdv(host, conn, next_seq[conn]++, base, 600, 32'(round));
      wait_idle();
      add_scpl(round);
      wait_idle();
      @(posedge clk);
      rconn_reset     <= 1'b1;
      rconn_reset_idx <= CONN_W'(conn);
      @(posedge clk);
      rconn_reset <= 1'b0;
      next_seq[conn] = 0;
      wait_idle();
    end
    $display("idle: %0d cycles with idle high", idle_cycles);
  endtask

  // Responses on both outputs in the same cycles.
  task automatic test_responses();
    valid_pct = 100;
    for (int index = 0; index < 40; index++) begin
      send_response(0, PT_ACK, index % 64, index, ck_status_e'(index % 4));
      send_response(1, PT_NACK, index % 64, index, ST_NACK);
    end
    wait_done();
  endtask

  // Both outputs loaded with maximum packets and every channel ready: W beats per cycle.
  longint unsigned w_beats_seen = 0;
  longint unsigned first_w = 0;
  longint unsigned last_w = 0;

  always @(posedge clk) begin
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (w_beats_seen == 0) first_w = cycle;
      last_w = cycle;
      w_beats_seen++;
    end
  end

  task automatic test_throughput();
    real busy;
    valid_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    cpl_ready_pct = 100;
    resp_ready_pct = 100;
    b_latency = 20;
    for (int index = 0; index < 40; index++) begin
      for (int conn = 0; conn < 2; conn++) begin
        send_ok(conn, conn, index, 2048, 32'(index));
      end
    end
    wait_done();
    busy = real'(w_beats_seen) / real'(last_w - first_w + 1);
    $display("write channel busy %0.3f (%0d beats in %0d cycles)", busy, w_beats_seen,
             last_w - first_w + 1);
    if (busy < 0.95) fail("write channel below 95 % with both outputs loaded");
  endtask

  // Eager and rendezvous messages mixed on many connections, DATA out of order on both outputs.
  task automatic test_rendezvous(int messages);
    int sizes[] = '{1, 32, 255, 256, 257, 1000, 4096, 4097, 8192, 12000};
    for (int index = 0; index < messages; index++) begin
      int conn;
      int total;
      int seq;
      longint unsigned base;
      logic [31:0] imm;
      conn  = urand(16) * 4 + urand(2);
      total = urand(3) == 0 ? 1 + urand(9000) : sizes[urand(sizes.size())];
      base  = random_base(total);
      seq   = next_seq[conn]++;
      imm   = $urandom;
      if (urand(2) == 0) begin
        expect_message(conn, seq, base, total, imm, ST_OK);
        send_message(conn % 2, conn, seq, base, total, imm);
      end else begin
        expect_rdv(conn % 2, conn, seq, base, total, imm, 1'b1, urand(20) == 0 ? int'(urand(
                   (total + 31) / 32)) : -1);
      end
      while (queued_flits() > 300) @(posedge clk);
    end
    wait_done();
    if (cts_seen != rts_sent) fail($sformatf("%0d CTS for %0d RTS", cts_seen, rts_sent));
  endtask

  // An eager message that completes first waits behind the earlier rendezvous of its connection.
  task automatic test_rdv_order();
    longint unsigned base;
    int held_key;
    base = random_base(4100);
    expect_rdv(0, 30, 0, base, 4100, 32'h300, 1'b0);
    send_ok(0, 30, 1, 300, 32'h301);
    send_ok(0, 30, 2, 64, 32'h302);
    // another connection is not held up
    send_ok(1, 31, 0, 500, 32'h310);
    wait_cts(30, 0);
    wait_quiet();
    repeat (200) @(posedge clk);
    if (exp_cpl[30].size() != 3) fail("completion of conn 30 released before its first message");
    if (last_ack.exists(30)) fail("ACK of conn 30 sent before its first message completed");
    if (exp_cpl[31].size() != 0) fail("conn 31 held up by conn 30");
    held_key = msg_key(30, 0);
    send_all_data(held_key);
    wait_done();
  endtask

  // DATA that does not match an open entry is dropped and counted, and writes nothing.
  task automatic test_rdv_drop();
    longint unsigned base;
    int key;
    int tracker;
    int other;
    base = random_base(1000);
    expect_rdv(0, 20, 0, base, 1000, 32'h200, 1'b0);
    key = msg_key(20, 0);
    wait_cts(20, 0);
    tracker = cts_tracker[key];
    // first three packets, placed before the faulty ones so that a wrong write would show
    for (int packet = 0; packet < 3; packet++)
      send_data_packet(packet % 2, 20, 0, tracker, 256 * packet, 1000);
    wait_quiet();
    // generation of the header differs from the connection's
    send_data_packet(0, 20, 0, tracker, 0, 1000, -1, 1, 1'b1);
    // sequence number of another message
    send_data_packet(1, 20, 5, tracker, 256, 1000, -1, 0, 1'b1);
    // offset inside a 256-byte block, and offset past the message
    send_data_packet(0, 20, 0, tracker, 128, 1000, 4, 0, 1'b1);
    send_data_packet(1, 20, 0, tracker, 1024, 1000, 8, 0, 1'b1);
    // length that does not match the block at the offset
    send_data_packet(0, 20, 0, tracker, 512, 1000, 4, 0, 1'b1);
    // an entry that is not in use
    other = (tracker + 1) % CFG.tracker_entries;
    send_data_packet(1, 20, 0, other, 0, 1000, -1, 0, 1'b1);
    // a tracker index beyond the tracker
    if (CFG.tracker_entries < 256) begin
      send_data_packet(1, 20, 0, CFG.tracker_entries, 0, 1000, -1, 0, 1'b1);
      exp_drop++;
      exp_data_drop++;
    end
    // the entry of connection 20 named by a packet of connection 21
    send_data_packet(0, 21, 0, tracker, 256, 1000, -1, 0, 1'b1);
    // a DATA packet for a disabled connection
    rconn[23].enable = 1'b0;
    send_data_packet(1, 23, 0, tracker, 0, 1000, -1, 0, 1'b1);
    exp_drop += 8;
    exp_data_drop += 8;
    wait_quiet();
    if (exp_cpl[20].size() != 1) fail("message completed before its last DATA");
    // the last packet completes the message
    send_data_packet(1, 20, 0, tracker, 768, 1000);
    wait_done();
    // the closed entry takes no more DATA
    send_data_packet(0, 20, 0, tracker, 0, 1000, -1, 0, 1'b1);
    exp_drop++;
    exp_data_drop++;
    wait_quiet();
    // a completed entry waiting behind an earlier message takes no more DATA either
    base = random_base(200);
    expect_rdv(1, 24, 0, base, 200, 32'h240, 1'b0);
    base = random_base(300);
    expect_rdv(1, 24, 1, base, 300, 32'h241);
    wait_cts(24, 1);
    wait_quiet();
    send_data_packet(1, 24, 1, cts_tracker[msg_key(24, 1)], 0, 300, -1, 0, 1'b1);
    exp_drop++;
    exp_data_drop++;
    wait_quiet();
    send_all_data(msg_key(24, 0));
    wait_done();
  endtask

  // RTS and EAGER_FIRST to a full tracker are answered with NACK, and the connection goes on.
  task automatic test_rdv_full();
    int per_conn;
    per_conn = CFG.tracker_entries / 4;
    resp_ready_pct = 100;
    for (int seq = 0; seq < per_conn; seq++) begin
      for (int conn = 0; conn < 4; conn++) begin
        longint unsigned base;
        base = random_base(300);
        expect_rdv(conn % 2, conn, seq, base, 300, 32'(seq), 1'b0);
      end
      while (queued_flits() > 100) @(posedge clk);
    end
    for (int seq = 0; seq < per_conn; seq++) begin
      for (int conn = 0; conn < 4; conn++) wait_cts(conn, seq);
    end
    // tracker full
    send_rts(0, 4, 0, random_base(5000), 5000, 32'h400, 1'b0);
    exp_resp.push_back('{PT_NACK, 4, 0, ST_NACK});
    exp_rts++;
    send_message(1, 5, 0, random_base(600), 600, 32'h500);
    exp_resp.push_back('{PT_NACK, 5, 0, ST_NACK});
    exp_nack += 2;
    wait_quiet();
    if (cts_tracker.exists(msg_key(4, 0))) fail("CTS with the tracker full");
    // DATA for every entry, then the refused connection starts again with its next message
    for (int seq = 0; seq < per_conn; seq++) begin
      for (int conn = 0; conn < 4; conn++) send_all_data(msg_key(conn, seq));
      while (queued_flits() > 200) @(posedge clk);
    end
    wait_done();
    begin
      longint unsigned base;
      base = random_base(5000);
      expect_rdv(0, 4, 1, base, 5000, 32'h401);
      send_ok(1, 5, 1, 600, 32'h501);
    end
    wait_done();
  endtask

  // With the completion port blocked, every header is still taken, DATA is placed, CTS and NACK
  // leave, and the tracker fills. Completions follow once the port opens.
  int extra_nack_conn = -1;

  task automatic test_rdv_stall();
    int count;
    hold_cpl = 1'b1;
    count = 0;
    for (int seq = 0; count < CFG.tracker_entries; seq++) begin
      for (int conn = 32; conn < 40 && count < CFG.tracker_entries; conn++) begin
        longint unsigned base;
        int total;
        total = 1 + urand(1500);
        base  = random_base(total);
        if (urand(2) == 0) begin
          expect_message(conn, seq, base, total, 32'(count), ST_OK);
          send_message(conn % 2, conn, seq, base, total, 32'(count));
        end else begin
          expect_rdv(conn % 2, conn, seq, base, total, 32'(count));
        end
        next_seq[conn] = seq + 1;
        count++;
      end
      while (queued_flits() > 200) @(posedge clk);
    end
    // Entries whose completions sit in the completion queues are free again, so further RTSs
    // are sent one at a time until one finds the tracker full. An EAGER_FIRST is then refused too.
    wait_quiet(50_000);
    allow_nack = 1'b1;
    for (int conn = 40; conn < 48 && !nack_seen_seq.exists(msg_key(conn - 1, 0)); conn++) begin
      longint unsigned base;
      int waited;
      base = random_base(3000);
      send_rts(0, conn, 0, base, 3000, 32'(conn));
      exp_rts++;
      waited = 0;
      while (!cts_tracker.exists(
          msg_key(conn, 0)
      ) && !nack_seen_seq.exists(
          msg_key(conn, 0)
      ) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (cts_tracker.exists(msg_key(conn, 0))) begin
        expect_message(conn, 0, base, 3000, 32'(conn), ST_OK);
      end else if (nack_seen_seq.exists(msg_key(conn, 0))) begin
        exp_nack++;
        extra_nack_conn = conn;
      end else begin
        fail($sformatf("no CTS or NACK for the RTS of conn %0d", conn));
      end
      wait_quiet();
    end
    if (extra_nack_conn < 0) fail("no NACK after eight more RTSs");
    send_message(1, 49, 0, random_base(100), 100, 32'h4900);
    exp_nack++;
    wait_quiet(50_000);
    if (!nack_seen_seq.exists(msg_key(49, 0))) fail("no NACK for the EAGER_FIRST");
    if (queued_flits() != 0) fail("host outputs stalled behind the blocked completion port");
    if (b_due.size() != 0 || aw_queue.size() != 0) fail("writes stalled");
    if (seen_nack != 2) fail($sformatf("nack_sent %0d before the port opened", seen_nack));
    allow_nack = 1'b0;
    hold_cpl   = 1'b0;
    wait_done();
  endtask

  // A rendezvous without DATA times out, and a reset connection frees its open entry. Late DATA
  // of either message is dropped, and both connections go on.
  task automatic test_rdv_timeout();
    longint unsigned base;
    int tracker;
    ni_cfg.msg_timeout = 24'd400;
    base = random_base(2000);
    send_rts(0, 12, 0, base, 2000, 32'hC0, 1'b0);
    exp_rts++;
    exp_cpl[12].push_back('{12, 0, 2000, 32'hC0, ST_TIMEOUT});
    exp_timeout++;
    wait_cts(12, 0);
    tracker = cts_tracker[msg_key(12, 0)];
    // one block arrives in time, the rest never does
    send_data_packet(1, 12, 0, tracker, 0, 2000);
    placed.push_back('{12, 0, base, 256, -1});
    wait_done(3000);
    send_data_packet(1, 12, 0, tracker, 512, 2000, -1, 0, 1'b1);
    exp_drop++;
    exp_data_drop++;
    wait_quiet();
    base = random_base(700);
    expect_rdv(0, 12, 1, base, 700, 32'hC1);
    wait_done();
    ni_cfg.msg_timeout = '0;
    // connection reset with an open rendezvous entry
    base = random_base(1500);
    send_rts(1, 13, 0, base, 1500, 32'hD0, 1'b0);
    exp_rts++;
    wait_cts(13, 0);
    tracker = cts_tracker[msg_key(13, 0)];
    cts_open.delete(tracker);
    rdv_pending.delete(msg_key(13, 0));
    cts_tracker.delete(msg_key(13, 0));
    // software disables the connection, changes its generation and resets it
    rconn[13].gen = rconn[13].gen + 1'b1;
    @(posedge clk);
    rconn_reset     <= 1'b1;
    rconn_reset_idx <= 13;
    @(posedge clk);
    rconn_reset <= 1'b0;
    send_data_packet(0, 13, 0, tracker, 0, 1500, -1, 0, 1'b1);
    exp_drop++;
    exp_data_drop++;
    wait_quiet();
    // the testbench's sender names the first generation, so the table goes back to it
    rconn[13].gen = rconn[13].gen - 1'b1;
    base = random_base(900);
    expect_rdv(1, 13, 0, base, 900, 32'hD1);
    wait_done();
  endtask

  // Requests are driven until output 0 has no request credit left
  task automatic wait_request_credits_used();
    int waited;
    waited = 0;
    while ((credits_left[0][0] != 0 || drive_inside[0]) && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (credits_left[0][0] != 0) fail("request credits not used up");
  endtask

  task automatic wait_responses_taken(string what);
    int waited;
    waited = 0;
    while (exp_rx[0].size() != 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (exp_rx[0].size() != 0) fail(what);
  endtask

  // With the response queue held, four RTSs take the four request credits of output 0 and
  // their CTSs wait in the queue. An ACK queued behind them must still be taken, because the
  // interface withholds the credits and not the output.
  task automatic test_rsp_behind_req();
    valid_pct = 100;
    rsp_bound = 200;
    hold_resp = 1'b1;
    repeat (2) @(posedge clk);
    for (int index = 0; index < 8; index++) begin
      longint unsigned base;
      base = random_base(600);
      expect_rdv(0, 20 + index, 0, base, 600, 32'(index));
    end
    wait_request_credits_used();
    if (credits_back[0][0] != 0)
      fail($sformatf("%0d request credits returned with the CTSs held", credits_back[0][0]));
    if (port_queue[0].size() != 4) fail($sformatf("%0d RTSs waiting", port_queue[0].size()));
    if (!resp_valid) fail("no CTS waiting in the response queue");
    send_response(0, PT_ACK, 30, 0, ST_OK);
    send_response(0, PT_NACK, 31, 0, ST_NACK);
    wait_responses_taken("responses behind the RTSs not taken");
    if (credits_back[0][0] != 0) fail("request credits returned with the CTSs held");
    repeat (200) @(posedge clk);
    if (seen_rts != 4) fail($sformatf("%0d RTSs taken with the credits held", seen_rts));
    hold_resp = 1'b0;
    wait_done();
    if (cts_seen != 8) fail($sformatf("%0d CTS for 8 RTS", cts_seen));
  endtask

  // The same with NACKs: the tracker is full with the completion port held, and every refused
  // EAGER_FIRST holds its request credit until its NACK leaves.
  task automatic test_rsp_behind_nack();
    int credits_before;
    hold_cpl = 1'b1;
    resp_ready_pct = 100;
    valid_pct = 100;
    for (int index = 0; index < CFG.tracker_entries + 4; index++) begin
      int conn;
      conn = index % 4;
      send_ok(conn % 2, conn, index / 4, 32, 32'(index));
      while (queued_flits() > 200) @(posedge clk);
      // the last four wait for the completions that free their entries
      if (index == CFG.tracker_entries - 1) wait_quiet(50_000);
    end
    wait_quiet(50_000);
    if (seen_nack != 0) fail("NACK before the tracker was full");
    rsp_bound  = 200;
    allow_nack = 1'b1;
    hold_resp  = 1'b1;
    repeat (2) @(posedge clk);
    credits_before = credits_back[0][0];
    for (int seq = 0; seq < 8; seq++) send_message(0, 8, seq, random_base(64), 64, 32'(seq));
    exp_nack = 8;
    wait_request_credits_used();
    if (credits_back[0][0] != credits_before) fail("request credits returned with the NACKs held");
    if (seen_nack != 4) fail($sformatf("%0d NACKs with the credits held", seen_nack));
    send_response(0, PT_ACK, 30, 0, ST_OK);
    wait_responses_taken("response behind the refused messages not taken");
    hold_resp = 1'b0;
    wait_quiet(50_000);
    for (int seq = 0; seq < 8; seq++)
      if (!nack_seen_seq.exists(msg_key(8, seq))) fail($sformatf("no NACK for seq %0d", seq));
    allow_nack = 1'b0;
    hold_cpl   = 1'b0;
    wait_done();
  endtask

  // Rendezvous and eager messages on both outputs with responses mixed in, while the response
  // queue is held for long stretches. Responses keep sinking and every message completes.
  bit stall_running = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (stall_running) begin
        hold_resp = 1'b1;
        repeat (300 + urand(700)) @(posedge clk);
        hold_resp = 1'b0;
        repeat (20 + urand(150)) @(posedge clk);
      end
    end
  end

  task automatic test_rsp_stall();
    int sizes[] = '{1, 256, 1000, 2048, 4097};
    rsp_bound = 400;
    stall_running = 1'b1;
    for (int index = 0; index < 240; index++) begin
      int conn;
      int total;
      int seq;
      longint unsigned base;
      conn  = urand(16) * 4 + urand(2);
      total = sizes[urand(sizes.size())];
      base  = random_base(total);
      seq   = next_seq[conn]++;
      if (urand(4) == 0) begin
        expect_message(conn, seq, base, total, 32'(index), ST_OK);
        send_message(conn % 2, conn, seq, base, total, 32'(index));
      end else begin
        expect_rdv(conn % 2, conn, seq, base, total, 32'(index));
      end
      if (urand(2) == 0)
        send_response(urand(2), urand(2) ? PT_ACK : PT_CTS, urand(64), index, ST_OK);
      while (queued_flits() > 150) @(posedge clk);
    end
    wait_done(300_000);
    stall_running = 1'b0;
    hold_resp = 1'b0;
    if (cts_seen != rts_sent) fail($sformatf("%0d CTS for %0d RTS", cts_seen, rts_sent));
  endtask

  // The receive timer measures inactivity: DATA every 50 cycles keeps a 40-block rendezvous
  // alive past a timeout of 1,000, and a message whose DATA stops times out 1,000 cycles after
  // its last accepted packet.
  task automatic test_timeout_progress();
    longint unsigned base;
    int tracker;
    longint unsigned last_cycle;
    int waited;
    ni_cfg.msg_timeout = 24'd1000;
    valid_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    resp_ready_pct = 100;
    cpl_ready_pct = 100;
    base = random_base(40 * 256);
    expect_rdv(0, 14, 0, base, 40 * 256, 32'hE0, 1'b0);
    wait_cts(14, 0);
    tracker = cts_tracker[msg_key(14, 0)];
    data_sent[msg_key(14, 0)] = 1'b1;
    for (int packet = 0; packet < 40; packet++) begin
      repeat (50) @(posedge clk);
      send_data_packet(packet % 2, 14, 0, tracker, 256 * packet, 40 * 256);
    end
    wait_done(5000);
    if (seen_timeout != 0) fail("rendezvous still receiving DATA timed out");
    // ten blocks of twenty, then nothing
    base = random_base(20 * 256);
    send_rts(1, 14, 1, base, 20 * 256, 32'hE1, 1'b0);
    exp_rts++;
    exp_cpl[14].push_back('{14, 1, 20 * 256, 32'hE1, ST_TIMEOUT});
    exp_timeout++;
    placed.push_back('{14, 1, base, 10 * 256, -1});
    wait_cts(14, 1);
    tracker = cts_tracker[msg_key(14, 1)];
    data_sent[msg_key(14, 1)] = 1'b1;
    for (int packet = 0; packet < 10; packet++) begin
      repeat (80) @(posedge clk);
      send_data_packet(packet % 2, 14, 1, tracker, 256 * packet, 20 * 256);
    end
    while (port_queue[0].size() + port_queue[1].size() != 0) @(posedge clk);
    last_cycle = cycle;
    waited = 0;
    while (seen_timeout == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (seen_timeout == 0) fail("stalled rendezvous did not time out");
    else if (cycle - last_cycle < 1000 - 20 || cycle - last_cycle > 1000 + 66 + 20)
      fail($sformatf(
           "timeout %0d cycles after the last DATA, expected about 1,000 to 1,066",
           cycle - last_cycle
           ));
    wait_done(5000);
  endtask

  // WRITE RESPONSES AROUND A TIMEOUT
  // A head's timer restarts at the AW handshake of each of its bursts, so a message whose writes
  // were all issued times out MSG_TIMEOUT cycles after its last AW handshake unless its last
  // write response is taken by then. Cycles are counted at the edges that sample handshakes.
  task automatic all_ready();
    valid_pct      = 100;
    aw_ready_pct   = 100;
    w_ready_pct    = 100;
    cpl_ready_pct  = 100;
    resp_ready_pct = 100;
  endtask

  task automatic wait_bursts(int count, int limit = 5000);
    int waited;
    waited = 0;
    while ((aw_cycles.size() < count || b_due.size() < count || queued_flits() != 0
            || aw_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (aw_cycles.size() != count || b_due.size() != count)
      fail($sformatf("%0d bursts issued and %0d complete, expected %0d", aw_cycles.size(),
                     b_due.size(), count));
  endtask

  // Gives held response index its handshake in cycle when, or at once if when is zero.
  task automatic release_response(int index, longint unsigned when);
    @(negedge clk);
    if (index >= b_due.size()) fail($sformatf("no held response %0d", index));
    else b_due[index] = when == 0 ? cycle : when - 1;
  endtask

  function automatic longint unsigned page_base(int total);
    return (random_base(total + 4096) + 64'hFFF) & ~64'hFFF;
  endfunction

  task automatic wait_cpl_count(int conn, int left, output longint unsigned when, input int limit);
    int waited;
    waited = 0;
    while (exp_cpl[conn].size() > left && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    when = last_rcpl_cycle;
    if (exp_cpl[conn].size() > left) fail($sformatf("conn %0d: completion missing", conn));
  endtask

  // Responses held far past the timeout. The head completes with TIMEOUT, without an ACK and
  // without waiting for them, the message behind it becomes the head and completes once its own
  // response is back, and the timed-out entry stays in use until its responses return.
  task automatic test_timeout_held();
    localparam int TIMEOUT = 200;
    longint unsigned base[2];
    longint unsigned last_aw;
    longint unsigned released;
    all_ready();
    ni_cfg.msg_timeout = 24'(TIMEOUT);
    b_hold = 1'b1;
    record_handshakes = 1'b1;
    base[0] = page_base(300);
    base[1] = page_base(64);
    placed.push_back('{30, 0, base[0], 300, -1});
    exp_cpl[30].push_back('{30, 0, 300, 32'h300, ST_TIMEOUT});
    exp_timeout++;
    expect_message(30, 1, base[1], 64, 32'h301, ST_OK);
    send_message(0, 30, 0, base[0], 300, 32'h300);
    send_message(0, 30, 1, base[1], 64, 32'h301);
    wait_bursts(3);
    last_aw = aw_cycles[1];
    wait_cpl_count(30, 1, released, 2 * TIMEOUT);
    $display("timeout_held: last AW in cycle %0d, TIMEOUT completion taken in cycle %0d", last_aw,
             released);
    if (released != last_aw + TIMEOUT + CPL_DELAY)
      fail($sformatf("TIMEOUT completion %0d cycles after the last AW, expected %0d",
                     released - last_aw, TIMEOUT + CPL_DELAY));
    if (b_cycles.size() != 0) fail("a held response was taken");
    if (32'(u_dut.u_msg.free_count) != CFG.tracker_entries - 2)
      fail($sformatf("%0d entries free with one held and one listed", u_dut.u_msg.free_count));

    // the held entry is freed by its own responses, and nothing is released for it
    repeat (50) @(posedge clk);
    release_response(0, 0);
    release_response(1, 0);
    while (b_cycles.size() < 2) @(posedge clk);
    repeat (20) @(posedge clk);
    if (32'(u_dut.u_msg.free_count) != CFG.tracker_entries - 1)
      fail($sformatf("%0d entries free after the held responses", u_dut.u_msg.free_count));
    if (exp_cpl[30].size() != 1) fail("the message behind the timed-out head completed early");
    release_response(0, 0);
    wait_done();
    b_hold = 1'b0;
  endtask

  // The last write response of a message taken in the last cycle that counts (late 0), or one
  // cycle later (late 1), which times the message out.
  task automatic test_timeout_edge(bit late);
    localparam int TIMEOUT = 150;
    longint unsigned base;
    longint unsigned last_aw;
    longint unsigned released;
    int conn;
    all_ready();
    ni_cfg.msg_timeout = 24'(TIMEOUT);
    b_hold = 1'b1;
    record_handshakes = 1'b1;
    conn = 31 + late;
    base = page_base(300);
    if (late) begin
      placed.push_back('{conn, 0, base, 300, -1});
      exp_cpl[conn].push_back('{conn, 0, 300, 32'h310, ST_TIMEOUT});
      exp_timeout++;
    end else begin
      expect_message(conn, 0, base, 300, 32'h310, ST_OK);
    end
    send_message(1, conn, 0, base, 300, 32'h310);
    wait_bursts(2);
    last_aw = aw_cycles[1];
    release_response(0, 0);
    release_response(1, last_aw + TIMEOUT + late);
    while (b_cycles.size() < 2) @(posedge clk);
    if (b_cycles[1] != last_aw + TIMEOUT + late)
      fail($sformatf("last response taken %0d cycles after the last AW, wanted %0d",
                     b_cycles[1] - last_aw, TIMEOUT + late));
    wait_cpl_count(conn, 0, released, 100);
    $display("timeout_edge: last AW in cycle %0d, response in cycle %0d, completion in cycle %0d",
             last_aw, b_cycles[1], released);
    if (late && released != last_aw + TIMEOUT + CPL_DELAY)
      fail($sformatf("TIMEOUT completion %0d cycles after the last AW, expected %0d",
                     released - last_aw, TIMEOUT + CPL_DELAY));
    wait_done();
    repeat (200) @(posedge clk);
    b_hold = 1'b0;
  endtask

  // A timed-out rendezvous that cannot be released while the completion queue is full. DATA
  // that arrives in that time is dropped without a write, and the TIMEOUT completion follows
  // once the port takes records again.
  task automatic test_timeout_late_data();
    localparam int TIMEOUT = 100;
    longint unsigned base;
    int tracker;
    all_ready();
    ni_cfg.msg_timeout = 24'(TIMEOUT);
    hold_cpl = 1'b1;
    for (int conn = 33; conn < 37; conn++) begin
      send_ok(conn % 2, conn, 0, 64, 32'(conn));
    end
    wait_quiet();
    base = random_base(1000);
    send_rts(0, 37, 0, base, 1000, 32'h370, 1'b0);
    exp_rts++;
    exp_cpl[37].push_back('{37, 0, 1000, 32'h370, ST_TIMEOUT});
    exp_timeout++;
    wait_cts(37, 0);
    tracker = cts_tracker[msg_key(37, 0)];
    data_sent[msg_key(37, 0)] = 1'b1;
    send_data_packet(1, 37, 0, tracker, 0, 1000);
    placed.push_back('{37, 0, base, 256, -1});
    wait_quiet();
    repeat (2 * TIMEOUT) @(posedge clk);
    if (seen_timeout != 0) fail("TIMEOUT released with the completion queue full");
    send_data_packet(0, 37, 0, tracker, 256, 1000);
    exp_drop++;
    exp_data_drop++;
    wait_quiet();
    hold_cpl = 1'b0;
    wait_done();
  endtask

  // A closed entry whose writes are held leaves its list at once, so the new message behind it
  // becomes the head and times out while the closed entry still waits for its responses.
  task automatic test_timeout_behind_closed();
    localparam int TIMEOUT = 200;
    longint unsigned base;
    longint unsigned last_aw;
    longint unsigned released;
    int tracker;
    all_ready();
    ni_cfg.msg_timeout = 24'(TIMEOUT);
    b_hold = 1'b1;
    record_handshakes = 1'b1;
    base = page_base(1000);
    send_rts(0, 38, 0, base, 1000, 32'h380, 1'b0);
    exp_rts++;
    wait_cts(38, 0);
    tracker = cts_tracker[msg_key(38, 0)];
    send_data_packet(1, 38, 0, tracker, 0, 1000);
    placed.push_back('{38, 0, base, 256, -1});
    wait_bursts(1);
    pulse_rconn_reset(38);
    forget_rdv(38, 0);
    repeat (10) @(posedge clk);
    base = page_base(64);
    placed.push_back('{38, 0, base, 64, -1});
    exp_cpl[38].push_back('{38, 0, 64, 32'h381, ST_TIMEOUT});
    exp_timeout++;
    send_message(0, 38, 0, base, 64, 32'h381);
    wait_bursts(2);
    last_aw = aw_cycles[1];
    wait_cpl_count(38, 0, released, 2 * TIMEOUT);
    if (released != last_aw + TIMEOUT + CPL_DELAY)
      fail($sformatf("TIMEOUT completion %0d cycles after the last AW, expected %0d",
                     released - last_aw, TIMEOUT + CPL_DELAY));
    if (32'(u_dut.u_msg.free_count) != CFG.tracker_entries - 2)
      fail($sformatf("%0d entries free with two held", u_dut.u_msg.free_count));
    release_response(0, 0);
    release_response(1, 0);
    wait_done();
    b_hold = 1'b0;
  endtask

  // REGISTER ACCESS
  task automatic csr_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= write;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= write ? 4'hF : 4'h0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_rsp.pready !== 1'b1 && waited < 20);
    if (apb_rsp.pready !== 1'b1 || apb_rsp.pslverr !== 1'b0)
      fail($sformatf("register access at %h: PREADY %b PSLVERR %b", addr, apb_rsp.pready,
                     apb_rsp.pslverr));
    rdata = apb_rsp.prdata;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic csr_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] value;
    csr_access(1'b0, addr, '0, value);
    if (value !== expected) fail($sformatf("%s reads %0d (%h), expected %0d", what, value, value,
                                           expected));
  endtask

  // RESPONSE DROPS FROM THE INJECTION SIDE
  // resp_drop is not one of the inputs that open the unit's clock, so it is driven only while
  // idle is low.
  bit resp_drop_on = 1'b0;
  int unsigned resp_drop_pct = 90;
  int resp_drops_sent = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_drop <= 1'b0;
    end else begin
      if (resp_drop) begin
        resp_drops_sent++;
        exp_drop++;
      end
      if (resp_drop_on && !idle) resp_drop <= urand(100) < resp_drop_pct;
      else resp_drop <= 1'b0;
    end
  end

  // DROP RATE
  // The backlog is what a counter taking one drop a cycle would hold pending at each point.
  int unsigned drop_cycles_two = 0;
  int unsigned drop_cycles_three = 0;
  int drop_backlog = 0;
  int drop_backlog_peak = 0;
  int backlog_run = 0;
  int backlog_run_longest = 0;
  longint unsigned first_drop_cycle = 0;
  bit first_drop_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.drop_pkt >= 2) drop_cycles_two++;
      if (evt.drop_pkt == 3) drop_cycles_three++;
      drop_backlog = drop_backlog + int'(evt.drop_pkt) - 1;
      if (drop_backlog < 0) drop_backlog = 0;
      if (drop_backlog > drop_backlog_peak) drop_backlog_peak = drop_backlog;
      backlog_run = drop_backlog > 0 ? backlog_run + 1 : 0;
      if (backlog_run > backlog_run_longest) backlog_run_longest = backlog_run;
      if (evt.drop_pkt != '0 && !first_drop_seen) begin
        first_drop_seen  = 1'b1;
        first_drop_cycle = cycle;
      end
    end
  end

  // Packets that match no receive state, on one output
  function automatic void send_unmatched_request(int host, int kind);
    ck_hdr_t hdr;
    int conn;
    conn = urand(48);
    case (kind)
      0: begin
        hdr = request_header(conn, urand(1000), PT_RTS, 0);
        hdr.gen = hdr.gen + 1'b1;
      end
      1: begin
        hdr = request_header(conn, urand(1000), PT_RTS, 0);
        hdr.route.src.x = hdr.route.src.x + 1'b1;
      end
      2: hdr = request_header(56 + urand(4), urand(1000), PT_RTS, 0);
      default: begin
        hdr = request_header(conn, urand(1000), PT_DATA, 1);
        hdr.msg.data.tracker = TRACKER_W'(urand(CFG.tracker_entries));
        hdr.msg.data.offset = OFFSET_W'(256 * urand(4));
      end
    endcase
    hdr.route.dst_host = host[0];
    if (kind < 3) begin
      hdr.msg.first.total = MSG_LEN_W'(512);
      port_queue[host].push_back(header_flit(hdr, 1'b1));
    end else begin
      ck_flit_t flit;
      flit = '0;
      flit.vc = ck_vc(CLASS_REQ, KIND_D0);
      flit.tail = 1'b1;
      flit.data = '1;
      port_queue[host].push_back(header_flit(hdr, 1'b0));
      port_queue[host].push_back(flit);
      exp_data_drop++;
    end
    packets_sent[host][0]++;
    sent_packets++;
    exp_drop++;
  endfunction

  // A poisoned response, dropped at ejection whatever it names
  function automatic void send_poisoned_response(int host, int kind);
    ck_hdr_t hdr;
    ck_ptype_e types[3] = '{PT_ACK, PT_NACK, PT_CTS};
    hdr = '0;
    hdr.route.src = conn_src(urand(64));
    hdr.route.ptype = types[kind%3];
    hdr.conn = CONN_W'(urand(64));
    hdr.gen = GEN_W'(urand(16));
    hdr.seq = MSG_SEQ_W'(urand(65536));
    rsp_queue[host].push_back(header_flit(hdr, 1'b1, 1'b1));
    packets_sent[host][5]++;
    sent_packets++;
    exp_drop++;
  endfunction

  // Each phase keeps both outputs loaded with the named sources and runs the response drop
  // input in almost every cycle. Eager messages on connections 0 to 3 go through meanwhile.
  task automatic drop_phase(string name, int requests, int responses);
    int req_left;
    int rsp_left;
    longint unsigned start;
    int drops_before;
    req_left = requests;
    rsp_left = responses;
    start = cycle;
    drops_before = seen_drop;
    while (req_left > 0 || rsp_left > 0) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        while (req_left > 0 && port_queue[host].size() < 24) begin
          send_unmatched_request(host, urand(4));
          req_left--;
        end
        while (rsp_left > 0 && rsp_queue[host].size() < 24) begin
          send_poisoned_response(host, urand(3));
          rsp_left--;
        end
      end
      if (urand(64) == 0) begin
        int conn;
        conn = urand(4);
        send_ok(conn % 2, conn, next_seq[conn]++, 1 + urand(600), $urandom);
      end
      @(posedge clk);
    end
    while (queued_flits() != 0) @(posedge clk);
    $display("%s: %0d drops in %0d cycles", name, seen_drop - drops_before, cycle - start);
  endtask

  localparam int DROP_MIN_TOTAL = 4000;
  localparam int DROP_MIN_BACKLOG = 100;  // well past the 11 pending drops of an earlier design

  task automatic test_drop_load();
    valid_pct = 100;
    resp_ready_pct = 100;
    cpl_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    for (int conn = 56; conn < 60; conn++) rconn[conn].enable = 1'b0;
    begin
      logic [31:0] unused;
      csr_access(1'b1, REG_IRQ_ENABLE, 32'(1) << IRQ_DROP_PKT, unused);
    end
    csr_check(REG_IRQ_STATUS, '0, "IRQ_STATUS before any drop");
    csr_check(REG_NI_CNT + 16'(4 * NI_DROP_PKT), '0, "drop_pkt before any drop");
    if (irq !== 1'b0) fail("irq high before any drop");

    resp_drop_on = 1'b1;
    drop_phase("all three sources", 1200, 2800);
    drop_phase("responses and response drops", 0, 1200);
    drop_phase("requests and response drops", 600, 0);
    resp_drop_on = 1'b0;
    wait_done();
    repeat (10) @(posedge clk);

    $display("drops: %0d expected, %0d reported (%0d requests and responses, %0d response drops)",
             exp_drop, seen_drop, exp_drop - resp_drops_sent, resp_drops_sent);
    $display("cycles with two or more drops %0d, with three %0d", drop_cycles_two,
             drop_cycles_three);
    $display("backlog at one drop a cycle: peak %0d, longest run %0d cycles", drop_backlog_peak,
             backlog_run_longest);
    if (exp_drop < DROP_MIN_TOTAL) fail($sformatf("only %0d drops driven", exp_drop));
    if (drop_backlog_peak < DROP_MIN_BACKLOG)
      fail($sformatf("drop backlog peaked at %0d, the run did not stay above one a cycle",
                     drop_backlog_peak));

    // Register view
    csr_check(REG_NI_CNT + 16'(4 * NI_DROP_PKT), 32'(exp_drop), "drop_pkt counter");
    csr_check(REG_NI_CNT + 16'(4 * NI_DATA_DROP), 32'(exp_data_drop), "data_drop counter");
    csr_check(REG_NI_CNT + 16'(4 * NI_PKT_EJECTED), 32'(sent_packets), "pkt_ejected counter");
    csr_check(REG_IRQ_STATUS, 32'(1) << IRQ_DROP_PKT, "IRQ_STATUS after the drops");
    if (irq !== 1'b1) fail("irq low with drop_pkt set and enabled");
    begin
      logic [31:0] unused;
      csr_access(1'b1, REG_IRQ_STATUS, 32'(1) << IRQ_DROP_PKT, unused);
      csr_access(1'b1, REG_NI_CNT + 16'(4 * NI_DROP_PKT), '0, unused);
    end
    csr_check(REG_IRQ_STATUS, '0, "IRQ_STATUS after its clear");
    csr_check(REG_NI_CNT + 16'(4 * NI_DROP_PKT), '0, "drop_pkt counter after its clear");
    if (irq !== 1'b0) fail("irq high after drop_pkt was cleared");
  endtask

  // The first drop sets IRQ_STATUS at the edge that ends the next cycle, and irq follows it.
  always @(posedge clk) begin
    if (rst_n && first_drop_seen && test_name == "drop_load") begin
      if (cycle == first_drop_cycle + 1 && irq !== 1'b0)
        fail("irq high in the cycle after the first drop");
      if (cycle == first_drop_cycle + 2 && irq !== 1'b1)
        fail("irq low two cycles after the first drop");
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    aw_waits_w = $test$plusargs("aw_waits_w");
    mid_traffic = $test$plusargs("mid_traffic");
    void'($urandom(seed));
    route_cfg = '0;
    ni_cfg = '0;
    ni_cfg.eager_max = 21'd4096;
    for (int conn = 0; conn < NCONN; conn++) begin
      rconn[conn] = conn_entry(conn);
      next_seq[conn] = 0;
    end
    rconn_reset = 1'b0;
    rconn_reset_idx = '0;
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    case (test_name)
      "random": test_random(300);
      "errors": test_errors();
      "nack": test_nack();
      "timeout": test_timeout();
      "reset": test_reset();
      "responses": test_responses();
      "throughput": test_throughput();
      "rendezvous": test_rendezvous(300);
      "rdv_order": test_rdv_order();
      "rdv_drop": test_rdv_drop();
      "rdv_full": test_rdv_full();
      "rdv_stall": test_rdv_stall();
      "stray_next": test_stray_next();
      "first_cycle": test_first_cycle();
      "rdv_timeout": test_rdv_timeout();
      "rsp_behind_req": test_rsp_behind_req();
      "rsp_behind_nack": test_rsp_behind_nack();
      "rsp_stall": test_rsp_stall();
      "timeout_progress": test_timeout_progress();
      "idle": test_idle();
      "reset_first": test_reset_first();
      "rcv_reset": test_rcv_reset();
      "reset_pair": test_reset_pair();
      "reset_ack_gen": test_reset_ack(0, 42, 32'h420, 1'b0);
      "reset_ack_dst": test_reset_ack(1, 43, 32'h430, 1'b1);
      "timeout_held": test_timeout_held();
      "timeout_edge": test_timeout_edge(1'b0);
      "timeout_edge_late": test_timeout_edge(1'b1);
      "timeout_late_data": test_timeout_late_data();
      "timeout_behind_closed": test_timeout_behind_closed();
      "drop_load": test_drop_load();
      default: fail({"unknown test ", test_name});
    endcase
    // received responses on output 1 are not queued, so only output 0 is checked in order
    check_memory();
    check_counts();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // NO-PROGRESS WATCHDOG
  // A hang ends the test long before the global watchdog. Held ports count as progress.
  localparam int STALL_LIMIT = 20_000;
  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n || idle || hold_cpl || hold_resp || (ej_valid & ej_ready) != '0
        || (axi_req.w_valid && axi_rsp.w_ready) || (cpl_req.valid && cpl_rsp.ready))
      last_progress <= cycle;
    else if (cycle - last_progress > STALL_LIMIT) begin
      $display("%%Error: t=%0d no progress for %0d cycles", cycle, STALL_LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    #(2 * WATCHDOG);
    $display("%%Error: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
