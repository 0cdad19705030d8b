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
    output logic                           read_error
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

  // HOST SELECTION
  // The host is held while a burst waits for AR ready or a packet still owes its second burst.
  logic sel;
  logic sel_q;
  logic waiting_q;  // burst shown and not taken
  logic prefer;
  logic [PKT_IDX_W-1:0] pkt_idx[NUM_HOSTS];
  logic half[NUM_HOSTS];  // second burst of a split packet pending
  logic started[NUM_HOSTS];  // next_line holds the head message's address
  logic [LINE_ADDR_W-1:0] next_line[NUM_HOSTS];
  logic [BEAT_CNT_W-1:0] rest[NUM_HOSTS];  // beats of the second burst

  always_comb begin
    if (waiting_q || half[sel_q]) sel = sel_q;
    else if (head_valid[prefer]) sel = prefer;
    else sel = !prefer;
  end

  // PACKET CUT
  // Packets are 8 lines of 32 bytes from a 32-byte aligned start, so a packet crosses a 4 KB
  // boundary only when it starts in the last 8 lines of a page.
  ck_msg_t                   m;
  logic                      last_pkt;
  logic    [ BEAT_CNT_W-1:0] beats;
  logic    [LINE_ADDR_W-1:0] line;
  logic    [ BEAT_CNT_W-1:0] first_beats;
  logic                      split;
  logic    [ BEAT_CNT_W-1:0] burst_beats;
  logic                      pkt_done;

  assign m = head[sel];
  assign last_pkt = pkt_idx[sel] == m.last_idx;
  assign beats = last_pkt ? m.last_beats : BEAT_CNT_W'(MAX_PAYLOAD);
  assign line = started[sel] ? next_line[sel] : m.local_addr;
  assign first_beats = BEAT_CNT_W'(MAX_PAYLOAD) - BEAT_CNT_W'(line[2:0]);
  assign split = !half[sel] && line[LINE_4K_W-1:3] == '1 && beats > first_beats;
  assign burst_beats = half[sel] ? rest[sel] : (split ? first_beats : beats);
  assign pkt_done = !split;

  // READ ISSUE
  logic [READS_W-1:0] reads;
  logic               reads_ok;
  logic               pkt_room;
  logic               ar_fire;

  assign reads_ok = 32'(reads) < CFG.axi_max_reads;
  assign ar_valid = running && head_valid[sel] && reads_ok
      && (half[sel] || (pkt_room && 32'(stage_free) >= 32'(beats)));
  assign ar_fire = ar_valid && ar_ready;

  always_comb begin
    ar       = '0;
    ar.id    = '0;
    ar.addr  = {line, 5'd0};
    ar.len   = 8'(burst_beats - 1'b1);
    ar.size  = 3'd5;
    ar.burst = AXI_BURST_INCR;
  end

  assign reserve_valid = ar_fire && !half[sel];
  assign reserve_beats = beats;

  always_comb begin
    head_pop = '0;
    head_pop[sel] = ar_fire && pkt_done && last_pkt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q     <= 1'b0;
      waiting_q <= 1'b0;
      prefer    <= 1'b0;
      reads     <= '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        pkt_idx[h] <= '0;
        half[h]    <= 1'b0;
        started[h] <= 1'b0;
      end
    end else begin
      sel_q     <= sel;
      waiting_q <= ar_valid && !ar_ready;
      reads     <= reads + READS_W'(ar_fire) - READS_W'(r_valid && r_ready && r.last);
      if (ar_fire) begin
        half[sel]    <= split;
        started[sel] <= !(pkt_done && last_pkt);
        if (pkt_done) begin
          prefer       <= !sel;
          pkt_idx[sel] <= last_pkt ? '0 : pkt_idx[sel] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      next_line[sel] <= line + LINE_ADDR_W'(burst_beats);
      if (split) rest[sel] <= beats - first_beats;
    end
  end

  // PACKET RECORD
  ck_hdr_t hdr;
  ck_la_t  la;

  assign la = ck_route_la(route_cfg, route_cfg.here, m.dst, m.host);

  always_comb begin
    hdr                = '0;
    hdr.route.dst      = m.dst;
    hdr.route.dst_host = m.host;
    hdr.route.src      = route_cfg.here;
    hdr.route.adaptive = 1'b0;
    hdr.route.ptype    = pkt_idx[sel] == '0 ? PT_EAGER_FIRST : PT_EAGER_NEXT;
    hdr.route.len      = LEN_W'(beats);
    hdr.route.la_port  = la.port;
    hdr.route.la_prod  = la.prod;
    hdr.conn           = m.remote_conn;
    hdr.gen            = m.gen;
    hdr.seq            = m.seq;
    if (pkt_idx[sel] == '0) begin
      hdr.msg.first.addr  = {m.remote_addr, 5'd0};
      hdr.msg.first.total = m.length;
      hdr.msg.first.imm   = m.imm;
    end else begin
      hdr.msg.data.offset = {pkt_idx[sel], 8'd0};
    end
  end

  ck_pkt_t pkt_in;

  always_comb begin
    pkt_in       = '0;
    pkt_in.hdr   = hdr;
    pkt_in.host  = m.host;
    pkt_in.beats = beats;
    pkt_in.entry = m.entry;
    pkt_in.last  = last_pkt;
  end

  logic [$clog2(PKT_DEPTH+1)-1:0] pkt_count;

  ck_fifo #(
      .data_t(ck_pkt_t),
      .DEPTH (PKT_DEPTH)
  ) u_pkt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (reserve_valid),
      .in_ready (pkt_room),
      .in_data  (pkt_in),
      .out_valid(pkt_valid),
      .out_ready(pkt_ready),
      .out_data (pkt),
      .count    (pkt_count)
  );

  // READ DATA
  // Every beat has a reserved staging slot, so read data is never held off.
  assign r_ready     = running;
  assign beat_valid  = r_valid && r_ready;
  assign beat_data   = r.data;
  assign beat_poison = r.resp != AXI_RESP_OKAY;
  assign read_error  = beat_valid && beat_poison;

  // Every read uses ID 0, so the data returns in order.
  logic unused_r;

  assign unused_r = ^{r.id, pkt_count};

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
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> pkt_room);
`endif

endmodule
