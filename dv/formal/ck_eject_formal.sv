// Ejection side fed with eager messages of two connections, with any AXI, port and timeout timing.
module ck_eject_formal
  import ck_pkg::*;
(
    input logic                  clk,
    // PACKETS ON H0
    input logic                  pkt_go,
    input logic                  pkt_conn,
    input logic [2:0]            pkt_seq,
    input logic [4:0]            pkt_bytes,
    input logic                  pkt_poison,
    input logic                  payload_go,
    // CONNECTION RESET
    input logic                  reset_go,
    input logic                  reset_conn,
    // AXI WRITE SLAVE
    input logic                  aw_ready,
    input logic                  w_ready,
    input logic                  b_go,
    input logic [1:0]            b_resp,
    // RESPONSES AND COMPLETIONS
    input logic                  resp_ready,
    input logic                  cpl_ready,
    // MSG_TIMEOUT, which software may change at any time
    input logic [1:0]            msg_timeout
);

  // Four tracker entries and two receive connections, the smallest tracker in which entries
  // of both connections complete out of order and one fills it.
  function automatic ck_cfg_t formal_cfg();
    ck_cfg_t cfg;
    cfg                 = CK_CFG_DEFAULT;
    cfg.tracker_entries = 4;
    cfg.recv_conns      = 2;
    return cfg;
  endfunction

  localparam ck_cfg_t CFG = formal_cfg();
  localparam int unsigned CONNS = 2;
  localparam int unsigned COUNT_W = 4;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // CONFIGURATION
  // Both receive connections take messages from one source node. Timeouts of 1 to 3 cycles,
  // or none, let heads time out with their write responses still held.
  ck_route_cfg_t                 route_cfg;
  ck_ni_cfg_t                    ni_cfg;
  ck_rconn_t     [CFG.recv_conns-1:0] rconn;
  ck_xyz_t                       source;

  always_comb begin
    route_cfg = '0;
    ni_cfg    = '0;
    ni_cfg.msg_timeout = 24'(msg_timeout);
    source    = '{x: COORD_W'(1), y: '0, z: '0};
    for (int conn = 0; conn < CONNS; conn++) begin
      rconn[conn] = '{remote_conn: CONN_W'(4 + conn), gen: '0, src: source, enable: 1'b1};
    end
  end

  // PACKETS
  // Every message is one EAGER_FIRST packet of 1 to 32 bytes, so one payload flit, sent on VC 0
  // of H0 only while the router would hold a credit for it.
  logic                                             ej_valid_h0;
  ck_flit_t                                         ej_flit_h0;
  logic     [NUM_HOSTS-1:0]                         ej_ready;
  logic     [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit;
  logic                                             in_packet;
  ck_hdr_flit_t                                     header;
  logic     [COUNT_W-1:0]                           credits_used;

  always_comb begin
    header                       = '0;
    header.hdr.route.dst         = route_cfg.here;
    header.hdr.route.src         = source;
    header.hdr.route.ptype       = PT_EAGER_FIRST;
    header.hdr.route.len         = LEN_W'(1);
    header.hdr.route.la_port     = PORT_H0;
    header.hdr.conn              = CONN_W'(pkt_conn);
    header.hdr.seq               = MSG_SEQ_W'(pkt_seq);
    header.hdr.msg.first.total   = MSG_LEN_W'(pkt_bytes) + 1'b1;
    header.hdr.msg.first.addr    = '0;

    ej_flit_h0        = '0;
    ej_flit_h0.head   = !in_packet;
    ej_flit_h0.tail   = in_packet;
    ej_flit_h0.poison = in_packet && pkt_poison;
    ej_flit_h0.vc     = '0;
    ej_flit_h0.data   = in_packet ? '0 : FLIT_W'(header);
    ej_valid_h0       = in_packet ? payload_go
                                  : pkt_go && credits_used < COUNT_W'(CFG.eject_credits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet    <= 1'b0;
      credits_used <= '0;
    end else begin
      if (ej_valid_h0 && ej_ready[0]) in_packet <= !in_packet;
      credits_used <= credits_used + COUNT_W'(ej_valid_h0 && ej_ready[0] && !in_packet)
                    - COUNT_W'(ej_credit[0][0]);
    end
  end

  // AXI WRITE SLAVE
  // A write response follows a write address already taken, in order.
  ck_axi_req_t        axi_req;
  ck_axi_rsp_t        axi_rsp;
  logic [COUNT_W-1:0] writes_open;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.b_valid  = b_go && writes_open != '0;
    axi_rsp.b.resp   = b_resp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_open <= '0;
    else writes_open <= writes_open + COUNT_W'(axi_req.aw_valid && aw_ready)
                      - COUNT_W'(axi_rsp.b_valid && axi_req.b_ready);
  end

  // UNIT
  logic          resp_valid;
  ck_resp_t      resp;
  logic          rx_resp_valid;
  ck_resp_t      rx_resp;
  logic          scpl_ready;
  ck_cpl_req_t   cpl_req;
  ck_cpl_rsp_t   cpl_rsp;
  ck_eject_evt_t evt;
  logic          idle;
  logic          rconn_reset;
  logic [CONN_W-1:0] rconn_reset_idx;

  // A connection reset is requested only once the previous one has been applied, which is
  // the unit's own rule for its register input.
  always_comb begin
    if (reset_go) assume (!u_eject.u_msg.reset_pending_q);
  end

  assign cpl_rsp.ready   = cpl_ready;
  assign rconn_reset     = reset_go;
  assign rconn_reset_idx = CONN_W'(reset_conn);

  ck_eject #(
      .CFG(CFG)
  ) u_eject (
      .clk            (clk),
      .free_clk       (clk),
      .clk_on         (1'b1),
      .rst_n          (rst_n),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .ej_valid       ({1'b0, ej_valid_h0}),
      .ej_flit        ({ck_flit_t'(0), ej_flit_h0}),
      .ej_ready       (ej_ready),
      .ej_credit      (ej_credit),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rx_resp_valid  (rx_resp_valid),
      .rx_resp        (rx_resp),
      .scpl_valid     (1'b0),
      .scpl_ready     (scpl_ready),
      .scpl           ('0),
      .cpl_req        (cpl_req),
      .cpl_rsp        (cpl_rsp),
      .resp_drop      (1'b0),
      .evt            (evt),
      .idle           (idle)
  );

  // ORDER PER CONNECTION
  // Receive completions of a connection, and its ACKs, leave with rising sequence numbers. A
  // connection reset renumbers from zero, so each reset lets each stream step back once.
  logic [CONNS-1:0][MSG_SEQ_W-1:0] cpl_seq;
  logic [CONNS-1:0]                cpl_seen;
  logic [CONNS-1:0][1:0]           cpl_resets;
  logic [CONNS-1:0][MSG_SEQ_W-1:0] ack_seq;
  logic [CONNS-1:0]                ack_seen;
  logic [CONNS-1:0][1:0]           ack_resets;
  logic                            cpl_out;
  logic                            ack_out;
  logic                            cpl_conn;
  logic                            ack_conn;
  logic                            cpl_back;  // not a rise, allowed once per reset
  logic                            ack_back;

  assign cpl_out  = cpl_req.valid && cpl_ready && cpl_req.cpl.recv;
  assign ack_out  = resp_valid && resp_ready && resp.ptype == PT_ACK;
  assign cpl_conn = cpl_req.cpl.conn[0];
  assign ack_conn = resp.conn == CONN_W'(5);

  always_comb begin
    logic [MSG_SEQ_W-1:0] cpl_step;
    logic [MSG_SEQ_W-1:0] ack_step;
    cpl_step = cpl_req.cpl.seq - cpl_seq[cpl_conn];
    ack_step = resp.seq - ack_seq[ack_conn];
    cpl_back = cpl_seen[cpl_conn] && (cpl_step == '0 || cpl_step[MSG_SEQ_W-1]);
    ack_back = ack_seen[ack_conn] && (ack_step == '0 || ack_step[MSG_SEQ_W-1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_seq    <= '0;
      cpl_seen   <= '0;
      cpl_resets <= '0;
      ack_seq    <= '0;
      ack_seen   <= '0;
      ack_resets <= '0;
    end else begin
      for (int conn = 0; conn < CONNS; conn++) begin
        logic [1:0] cpl_count;
        logic [1:0] ack_count;
        cpl_count = cpl_resets[conn];
        ack_count = ack_resets[conn];
        if (cpl_out && cpl_back && cpl_conn == 1'(conn) && cpl_count != '0) cpl_count--;
        if (ack_out && ack_back && ack_conn == 1'(conn) && ack_count != '0) ack_count--;
        if (rconn_reset && reset_conn == 1'(conn)) begin
          if (cpl_count != '1) cpl_count++;
          if (ack_count != '1) ack_count++;
        end
        cpl_resets[conn] <= cpl_count;
        ack_resets[conn] <= ack_count;
      end
      if (cpl_out) begin
        cpl_seq[cpl_conn]  <= cpl_req.cpl.seq;
        cpl_seen[cpl_conn] <= 1'b1;
      end
      if (ack_out) begin
        ack_seq[ack_conn]  <= resp.seq;
        ack_seen[ack_conn] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (cpl_out) begin
        assert (cpl_req.cpl.conn < CONN_W'(CONNS));
        if (cpl_back) assert (cpl_resets[cpl_conn] != '0);
      end
      if (ack_out) begin
        assert (resp.conn == CONN_W'(4) || resp.conn == CONN_W'(5));
        if (ack_back) assert (ack_resets[ack_conn] != '0);
      end
    end
  end

  // ENTRIES RELEASED ONCE
  // The tracker frees only allocated entries and allocates only free ones, so every entry is
  // released exactly once per allocation.
  logic [CFG.tracker_entries-1:0] allocated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
    end else begin
      if (u_eject.u_msg.u_trk.free_valid) allocated[u_eject.u_msg.u_trk.free_entry] <= 1'b0;
      if (u_eject.u_msg.u_trk.drain_valid) allocated[u_eject.u_msg.u_trk.drain_entry_q] <= 1'b0;
      if (u_eject.u_msg.u_trk.alloc_valid) allocated[u_eject.u_msg.u_trk.free_idx] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (u_eject.u_msg.u_trk.free_valid) begin
        assert (allocated[u_eject.u_msg.u_trk.free_entry]);
      end
      if (u_eject.u_msg.u_trk.drain_valid) begin
        assert (allocated[u_eject.u_msg.u_trk.drain_entry_q]);
        assert (!(u_eject.u_msg.u_trk.free_valid
                  && u_eject.u_msg.u_trk.free_entry == u_eject.u_msg.u_trk.drain_entry_q));
      end
      if (u_eject.u_msg.u_trk.alloc_valid) begin
        assert (!allocated[u_eject.u_msg.u_trk.free_idx]);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (cpl_out && cpl_seen[cpl_conn]);
      cover (ack_out && ack_seen[ack_conn]);
      cover (cpl_out && cpl_req.cpl.status == ST_TIMEOUT);
      cover (u_eject.u_msg.u_trk.drain_valid);
    end
  end

endmodule
