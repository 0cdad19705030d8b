// Packet cutting and AXI4 payload reads for messages bound to H0 and H1.
module ck_inject_fetch
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    localparam int unsigned STAGE_SLOTS = CFG.axi_max_reads * MAX_PAYLOAD,
    localparam int unsigned SLOT_CNT_W = $clog2(STAGE_SLOTS + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ck_route_cfg_t                  route_cfg,
    // MESSAGES
    input  logic                           msg_valid,
    input  ck_msg_t                        msg,
    output logic          [ NUM_HOSTS-1:0] msg_room,
    // AXI READ
    output ck_axi_ax_t                     ar,
    output logic                           ar_valid,
    input  logic                           ar_ready,
    input  ck_axi_r_t                      r,
    input  logic                           r_valid,
    output logic                           r_ready,
    // STAGING BUFFER
    input  logic          [SLOT_CNT_W-1:0] stage_free,
    output logic                           reserve_valid,
    output logic          [BEAT_CNT_W-1:0] reserve_beats,
    output logic                           beat_valid,
    output logic          [AXI_DATA_W-1:0] beat_data,
    output logic                           beat_poison,
    // PACKETS
    output logic                           pkt_valid,
    input  logic                           pkt_ready,
    output ck_pkt_t                        pkt,
    output logic                           read_error,
    // RENDEZVOUS DATA
    input  logic                           data_valid,
    input  ck_xfer_t                       data_head,
    output logic                           data_done,
    output logic                           data_busy,
    output logic                           cut_valid,      // packet with payload queued
    output logic                           idle
);

  localparam int unsigned MSG_DEPTH = 2;
  localparam int unsigned PKT_DEPTH = 8;
  localparam int unsigned LINES_4K = 4096 / FLIT_BYTES;
  localparam int unsigned LINE_4K_W = $clog2(LINES_4K);
  localparam int unsigned READS_W = $clog2(CFG.axi_max_reads + 1);

  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // MESSAGE FIFOS
  // One FIFO per host port lets packets of two messages alternate between the ports.
  logic    [NUM_HOSTS-1:0] head_valid;
  ck_msg_t [NUM_HOSTS-1:0] head;
  logic    [NUM_HOSTS-1:0] head_pop;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_msg_fifo
    logic [$clog2(MSG_DEPTH+1)-1:0] count;
    logic                           unused_count;

    assign unused_count = ^count;

    ck_fifo #(
        .data_t(ck_msg_t),
        .DEPTH (MSG_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (msg_valid && msg.host == 1'(h)),
        .in_ready (msg_room[h]),
        .in_data  (msg),
        .out_valid(head_valid[h]),
        .out_ready(head_pop[h]),
        .out_data (head[h]),
        .count    (count)
    );
  end

  // SOURCE SELECTION
  // Sources 0 and 1 are the message FIFOs of H0 and H1, source 2 the rendezvous transfer at the
  // head of the ready ring. A DATA packet takes the host port other than the payload packet cut
  // before it, so the next header never waits for its port. The source is held while a burst
  // waits for AR ready or a packet still owes its second burst.
  localparam int unsigned SOURCES = 3;
  localparam logic [1:0] SRC_DATA = 2'd2;

  logic [1:0] src;
  logic [1:0] src_q;
  logic waiting_q;  // burst shown and not taken
  logic last_host;  // host of the last payload packet cut
  logic data_turn;  // DATA goes first when it competes with a message FIFO
  logic other;
  logic [PKT_IDX_W-1:0] pkt_idx[NUM_HOSTS];
  logic started[NUM_HOSTS];  // next_line holds the head message's address
  logic half[SOURCES];  // second burst of a split packet pending
  logic [LINE_ADDR_W-1:0] next_line[SOURCES];
  logic [BEAT_CNT_W-1:0] rest[SOURCES];  // beats of the second burst

  assign other = !last_host;

  always_comb begin
    if (waiting_q || half[src_q]) src = src_q;
    else if (head_valid[other] && data_valid) src = data_turn ? SRC_DATA : {1'b0, other};
    else if (head_valid[other]) src = {1'b0, other};
    else if (data_valid) src = SRC_DATA;
    else src = {1'b0, last_host};
  end

  // SOURCE VIEW
  logic                      is_data;
  logic                      src_valid;
  logic                      rts;
  logic                      host;
  logic    [  PKT_IDX_W-1:0] idx;
  logic    [  PKT_IDX_W-1:0] last_idx;
  logic    [ BEAT_CNT_W-1:0] last_beats;
  logic    [LINE_ADDR_W-1:0] line;
  ck_msg_t                   m;

  assign is_data = src == SRC_DATA;
  assign m       = head[src[0]];

  always_comb begin
    if (is_data) begin
      src_valid  = data_valid;
      rts        = 1'b0;
      host       = other;
      idx        = data_head.pkt_idx;
      last_idx   = data_head.last_idx;
      last_beats = data_head.last_beats;
      line       = half[SRC_DATA] ? next_line[SRC_DATA] : data_head.line;
    end else begin
      src_valid  = head_valid[src[0]];
      rts        = m.rdv;
      host       = src[0];
      idx        = pkt_idx[src[0]];
      last_idx   = m.last_idx;
      last_beats = m.last_beats;
      line       = started[src[0]] ? next_line[src] : m.local_addr;
    end
  end

  // PACKET CUT
  // Packets are 8 lines of 32 bytes from a 32-byte aligned start, so a packet crosses a 4 KB
  // boundary only when it starts in the last 8 lines of a page.
  logic                  last_pkt;
  logic [BEAT_CNT_W-1:0] beats;
  logic [BEAT_CNT_W-1:0] first_beats;
  logic                  split;
  logic [BEAT_CNT_W-1:0] burst_beats;
  logic                  pkt_done;

  assign last_pkt = idx == last_idx;
  assign beats = last_pkt ? last_beats : BEAT_CNT_W'(MAX_PAYLOAD);
  assign first_beats = BEAT_CNT_W'(MAX_PAYLOAD) - BEAT_CNT_W'(line[2:0]);
  assign split = !half[src] && line[LINE_4K_W-1:3] == '1 && beats > first_beats;
  assign burst_beats = half[src] ? rest[src] : (split ? first_beats : beats);
  assign pkt_done = !split;

  // READ ISSUE
  // An RTS has no payload and is cut without a read.
  ck_axi_ax_t         ar_next;
  logic               ar_next_valid;
  logic               ar_next_ready;
  logic [READS_W-1:0] reads;
  logic               reads_ok;
  logic               pkt_room;
  logic               ar_fire;
  logic               rts_fire;
  logic               pkt_push;
  logic               r_valid_q;  // registered read beat
  ck_axi_r_t          r_q;

  assign reads_ok = 32'(reads) < CFG.axi_max_reads;
  assign ar_next_valid = running && src_valid && !rts && reads_ok
      && (half[src] || (pkt_room && 32'(stage_free) >= 32'(beats)));
  assign ar_fire = ar_next_valid && ar_next_ready;
  assign rts_fire = running && src_valid && rts && pkt_room;
  assign pkt_push = (ar_fire && !half[src]) || rts_fire;

  always_comb begin
    ar_next       = '0;
    ar_next.id    = '0;
    ar_next.addr  = {line, 5'd0};
    ar_next.len   = 8'(burst_beats - 1'b1);
    ar_next.size  = 3'd5;
    ar_next.burst = AXI_BURST_INCR;
  end

  // AR PORT REGISTER
  // The request leaves from flops, because the cut logic behind it is many levels deep from the
  // register block's connection resets and a port keeps only a quarter of the cycle outside.
  logic [1:0] ar_count;

  ck_fifo #(
      .data_t(ck_axi_ax_t),
      .DEPTH (2)
  ) u_ar_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ar_next_valid),
      .in_ready (ar_next_ready),
      .in_data  (ar_next),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (ar),
      .count    (ar_count)
  );

  assign reserve_valid = ar_fire && !half[src];
  assign reserve_beats = beats;

  always_comb begin
    head_pop = '0;
    if (!is_data) head_pop[src[0]] = (ar_fire && pkt_done && last_pkt) || rts_fire;
  end

  assign data_done = is_data && ar_fire && pkt_done;
  assign data_busy = (waiting_q && src_q == SRC_DATA) || half[SRC_DATA];
  assign cut_valid = ar_fire && !half[src];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q     <= '0;
      waiting_q <= 1'b0;
      last_host <= 1'b0;
      data_turn <= 1'b0;
      reads     <= '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        pkt_idx[h] <= '0;
        started[h] <= 1'b0;
      end
      for (int s = 0; s < SOURCES; s++) half[s] <= 1'b0;
    end else begin
      src_q     <= src;
      waiting_q <= ar_next_valid && !ar_next_ready;
      reads     <= reads + READS_W'(ar_fire) - READS_W'(r_valid_q && r_q.last);
      if (ar_fire) begin
        half[src] <= split;
        if (!half[src]) begin
          last_host <= host;
          data_turn <= !is_data;
        end
        if (!is_data) begin
          started[src[0]] <= !(pkt_done && last_pkt);
          if (pkt_done) pkt_idx[src[0]] <= last_pkt ? '0 : pkt_idx[src[0]] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      next_line[src] <= line + LINE_ADDR_W'(burst_beats);
      if (split) rest[src] <= beats - first_beats;
    end
  end

  // PACKET RECORD
  ck_hdr_t              hdr;
  ck_la_t               la;
  ck_xyz_t              dst;
  logic    [XFER_W-1:0] entry;

  assign dst   = is_data ? data_head.dst : m.dst;
  assign la    = ck_route_la(route_cfg, route_cfg.here, dst, host);
  assign entry = is_data ? data_head.entry : m.entry;

  always_comb begin
    hdr                = '0;
    hdr.route.dst      = dst;
    hdr.route.dst_host = host;
    hdr.route.src      = route_cfg.here;
    hdr.route.adaptive = is_data;
    hdr.route.len      = rts ? '0 : LEN_W'(beats);
    if (is_data) begin
      hdr.route.ptype      = PT_DATA;
      hdr.conn             = data_head.remote_conn;
      hdr.gen              = data_head.gen;
      hdr.seq              = data_head.seq;
      hdr.msg.data.offset  = {idx, 8'd0};
      hdr.msg.data.tracker = data_head.tracker;
    end else begin
      hdr.conn = m.remote_conn;
      hdr.gen  = m.gen;
      hdr.seq  = m.seq;
      if (rts) hdr.route.ptype = PT_RTS;
      else if (idx == '0) hdr.route.ptype = PT_EAGER_FIRST;
      else hdr.route.ptype = PT_EAGER_NEXT;
      if (rts || idx == '0) begin
        hdr.msg.first.addr  = {m.remote_addr, 5'd0};
        hdr.msg.first.total = m.length;
        hdr.msg.first.imm   = m.imm;
        if (rts) hdr.msg.first.xfer = m.entry;
      end else begin
        hdr.msg.data.offset = {idx, 8'd0};
      end
    end
    hdr.route.la_port = la.port;
    hdr.route.la_prod = la.prod;
  end

  ck_pkt_t pkt_in;

  always_comb begin
    pkt_in       = '0;
    pkt_in.hdr   = hdr;
    pkt_in.host  = host;
    pkt_in.beats = rts ? '0 : beats;
    pkt_in.entry = entry;
    pkt_in.last  = !rts && last_pkt;
    pkt_in.rts   = rts;
    pkt_in.data  = is_data;
  end

  logic [$clog2(PKT_DEPTH+1)-1:0] pkt_count;

  ck_fifo #(
      .data_t(ck_pkt_t),
      .DEPTH (PKT_DEPTH)
  ) u_pkt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (pkt_push),
      .in_ready (pkt_room),
      .in_data  (pkt_in),
      .out_valid(pkt_valid),
      .out_ready(pkt_ready),
      .out_data (pkt),
      .count    (pkt_count)
  );

  assign idle        = head_valid == '0 && reads == '0 && pkt_count == '0;

  // READ DATA
  // Every beat has a reserved staging slot, so read data is never held off. A beat is registered
  // before it reaches the staging macros, so their write data comes from a flop on the unit's own
  // clock tree. The beat register loads only on a beat taken, so the bus does not toggle it
  // between beats, and its load enable stands between the port and each flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= r_valid && r_ready;
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) r_q <= r;
  end

  assign r_ready     = running;
  assign beat_valid  = r_valid_q;
  assign beat_data   = r_q.data;
  assign beat_poison = r_q.resp != AXI_RESP_OKAY;
  assign read_error  = beat_valid && beat_poison;

  // Every read uses ID 0, so the data returns in order.
  logic unused_r;

  assign unused_r = ^{r_q.id, m.host, ar_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid |-> 13'(ar.addr[11:0]) + 13'({ar.len, 5'd0}) < 13'd4096);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar.len < 8'(MAX_PAYLOAD));
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads) <= CFG.axi_max_reads);
  a_no_unexpected_r :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> reads != '0);
  a_pkt_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_push |-> pkt_room);
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_q && src_q == SRC_DATA |-> data_valid && $stable(
      data_head
  ));
  a_rts_no_half :
  assert property (@(posedge clk) disable iff (!rst_n) rts_fire |-> !half[src] && !waiting_q);
`endif

endmodule
