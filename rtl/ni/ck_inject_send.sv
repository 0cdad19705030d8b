// Header and payload injection into the router host inputs H0 and H1.
module ck_inject_send
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    localparam int unsigned STAGE_SLOTS = CFG.axi_max_reads * MAX_PAYLOAD,
    localparam int unsigned SLOT_CNT_W = $clog2(STAGE_SLOTS + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  ck_route_cfg_t                               route_cfg,
    // PACKETS
    input  logic                                        pkt_valid,
    output logic                                        pkt_ready,
    input  ck_pkt_t                                     pkt,
    // RESPONSES TO SEND
    input  logic                                        resp_valid,
    output logic                                        resp_ready,
    input  ck_resp_t                                    resp,
    // STAGING BUFFER
    input  logic          [SLOT_CNT_W-1:0]              stage_filled,
    output logic                                        stage_read,
    input  logic          [    FLIT_W-1:0]              stage_data,
    input  logic                                        stage_poison,
    // CREDITS
    input  logic          [ NUM_HOSTS-1:0][NUM_VCS-1:0] credit_avail,
    output logic          [ NUM_HOSTS-1:0]              credit_take,
    output ck_vc_t        [ NUM_HOSTS-1:0]              credit_take_vc,
    // ROUTER HOST INPUTS
    output logic          [ NUM_HOSTS-1:0]              inj_valid,
    output ck_flit_t      [ NUM_HOSTS-1:0]              inj_flit,
    // PROGRESS
    output logic                                        sent_valid,
    output logic          [    XFER_W-1:0]              sent_entry,
    output logic                                        read_err_valid,
    output logic          [    XFER_W-1:0]              read_err_entry,
    output logic                                        rts_sent_valid,
    output logic          [    XFER_W-1:0]              rts_sent_entry,
    output logic                                        payload_done,    // tail flit injected
    output logic          [           1:0]              pkt_injected,
    output logic                                        idle
);

  localparam int unsigned RESP_DEPTH = 2;
  localparam ck_vc_t REQ_VC = ck_vc(CLASS_REQ, KIND_D0);
  localparam ck_vc_t DATA_VC0 = ck_vc(CLASS_REQ, KIND_A0);
  localparam ck_vc_t DATA_VC1 = ck_vc(CLASS_REQ, KIND_A1);

  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // RESPONSE HEADERS
  ck_rsp_pkt_t                            rsp_in;
  ck_rsp_pkt_t                            rsp_head;
  logic                                   rsp_valid;
  logic                                   rsp_pop;
  logic                                   rsp_room;
  logic                                   rsp_host;
  ck_la_t                                 rsp_la;
  logic        [$clog2(RESP_DEPTH+1)-1:0] rsp_count;

  assign rsp_host = ck_pair_host(route_cfg.here, resp.dst);
  assign rsp_la   = ck_route_la(route_cfg, route_cfg.here, resp.dst, rsp_host);

  // CTS leaves on an adaptive VC, ACK and NACK on the ordered response VC.
  always_comb begin
    rsp_in = '0;
    rsp_in.host = rsp_host;
    rsp_in.vc = resp.ptype == PT_CTS ? ck_vc(CLASS_RSP, KIND_A0) : ck_vc(CLASS_RSP, KIND_D0);
    rsp_in.hdr.route.dst = resp.dst;
    rsp_in.hdr.route.dst_host = rsp_host;
    rsp_in.hdr.route.src = route_cfg.here;
    rsp_in.hdr.route.adaptive = resp.ptype == PT_CTS;
    rsp_in.hdr.route.ptype = resp.ptype;
    rsp_in.hdr.route.len = '0;
    rsp_in.hdr.route.la_port = rsp_la.port;
    rsp_in.hdr.route.la_prod = rsp_la.prod;
    rsp_in.hdr.conn = resp.conn;
    rsp_in.hdr.gen = resp.gen;
    rsp_in.hdr.seq = resp.seq;
    if (resp.ptype == PT_CTS) begin
      rsp_in.hdr.msg.cts.xfer    = resp.xfer;
      rsp_in.hdr.msg.cts.tracker = resp.tracker;
    end else begin
      rsp_in.hdr.msg.ack.status = resp.status;
    end
  end

  assign resp_ready = running && rsp_room;

  logic unused_rsp_count;

  assign unused_rsp_count = ^rsp_count;

  ck_fifo #(
      .data_t(ck_rsp_pkt_t),
      .DEPTH (RESP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (resp_valid && resp_ready),
      .in_ready (rsp_room),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data (rsp_head),
      .count    (rsp_count)
  );

  // PAYLOAD READ
  // A packet header leaves only when the payload reads of the packet before it are done and its
  // own first beat is staged, so its payload follows the header without a gap. The header can
  // still overlap the last payload flit of the other host port.
  typedef struct packed {
    logic                  valid;
    logic                  host;
    ck_vc_t                vc;
    logic [BEAT_CNT_W-1:0] left;
    logic [XFER_W-1:0]     entry;
    logic                  last;
  } pay_t;

  pay_t                   current;
  logic   [NUM_HOSTS-1:0] port_busy;  // header sent, tail not yet out

  // PACKET VC
  // DATA packets of one port take A0 and A1 in turn, and the other one when the turn's VC has
  // no credit.
  logic   [NUM_HOSTS-1:0] data_turn;  // A1 next
  ck_vc_t [NUM_HOSTS-1:0] pkt_vc;
  logic   [NUM_HOSTS-1:0] pkt_credit;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ck_vc_t first;
      ck_vc_t second;
      first  = data_turn[h] ? DATA_VC1 : DATA_VC0;
      second = data_turn[h] ? DATA_VC0 : DATA_VC1;
      if (pkt.data) begin
        pkt_vc[h]     = credit_avail[h][first] ? first : second;
        pkt_credit[h] = credit_avail[h][first] || credit_avail[h][second];
      end else begin
        pkt_vc[h]     = REQ_VC;
        pkt_credit[h] = credit_avail[h][REQ_VC];
      end
    end
  end

  // HEADER CHOICE
  // A response wins its port at a packet boundary. An RTS has no payload, so it may leave on
  // one port while the payload of the packet before it still streams on the other.
  logic [NUM_HOSTS-1:0] rsp_go;
  logic [NUM_HOSTS-1:0] pkt_go;
  logic                 pkt_start;

  assign pkt_start = pkt_valid && (pkt.rts || (!current.valid && stage_filled != '0));

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      rsp_go[h] = rsp_valid && rsp_head.host == 1'(h) && !port_busy[h]
          && credit_avail[h][rsp_head.vc];
      pkt_go[h] = pkt_start && pkt.host == 1'(h) && !port_busy[h] && !rsp_go[h] && pkt_credit[h];
    end
  end

  assign rsp_pop   = rsp_go != '0;
  assign pkt_ready = pkt_go != '0;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      credit_take[h]    = rsp_go[h] || pkt_go[h];
      credit_take_vc[h] = rsp_go[h] ? rsp_head.vc : pkt_vc[h];
    end
  end

  pay_t front;
  pay_t current_next;

  always_comb begin
    front = current;
    if (!current.valid) begin
      front       = '0;
      front.valid = pkt_ready && !pkt.rts;
      front.host  = pkt.host;
      front.vc    = pkt_vc[pkt.host];
      front.left  = pkt.beats;
      front.entry = pkt.entry;
      front.last  = pkt.last;
    end
  end

  assign stage_read = front.valid && stage_filled != '0;

  always_comb begin
    current_next = front;
    if (stage_read) begin
      current_next.left = front.left - 1'b1;
      if (front.left == BEAT_CNT_W'(1)) current_next.valid = 1'b0;
    end
  end

  // OUTPUT STAGE
  logic                out_valid;
  logic                out_host;
  ck_vc_t              out_vc;
  logic                out_tail;
  logic   [XFER_W-1:0] out_entry;
  logic                out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current   <= '0;
      port_busy <= '0;
      out_valid <= 1'b0;
      data_turn <= '0;
    end else begin
      current   <= current_next;
      out_valid <= stage_read;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (pkt_go[h] && pkt.data) data_turn[h] <= pkt_vc[h] == DATA_VC0;
        if (pkt_go[h] && !pkt.rts) port_busy[h] <= 1'b1;
        else if (out_valid && out_tail && out_host == 1'(h)) port_busy[h] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_read) begin
      out_host  <= front.host;
      out_vc    <= front.vc;
      out_tail  <= front.left == BEAT_CNT_W'(1);
      out_entry <= front.entry;
      out_last  <= front.last;
    end
  end

  // HOST INPUTS
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      inj_valid[h] = 1'b0;
      inj_flit[h]  = '0;
      if (out_valid && out_host == 1'(h)) begin
        inj_valid[h]       = 1'b1;
        inj_flit[h].tail   = out_tail;
        inj_flit[h].poison = stage_poison;
        inj_flit[h].vc     = out_vc;
        inj_flit[h].data   = stage_data;
      end else if (rsp_go[h]) begin
        inj_valid[h]     = 1'b1;
        inj_flit[h].head = 1'b1;
        inj_flit[h].tail = 1'b1;
        inj_flit[h].vc   = rsp_head.vc;
        inj_flit[h].data = FLIT_W'(rsp_head.hdr);
      end else if (pkt_go[h]) begin
        inj_valid[h]     = 1'b1;
        inj_flit[h].head = 1'b1;
        inj_flit[h].tail = pkt.rts;
        inj_flit[h].vc   = pkt_vc[h];
        inj_flit[h].data = FLIT_W'(pkt.hdr);
      end
    end
  end

  assign sent_valid     = out_valid && out_tail && out_last;
  assign sent_entry     = out_entry;
  assign read_err_valid = out_valid && stage_poison;
  assign read_err_entry = out_entry;
  assign rts_sent_valid = pkt_ready && pkt.rts;
  assign rts_sent_entry = pkt.entry;
  assign payload_done   = out_valid && out_tail;

  // PACKET EVENTS
  // Two headers can leave in one cycle, so the event is a count. It is registered, because the
  // header choice settles late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pkt_injected <= '0;
    else pkt_injected <= 2'(rsp_pop) + 2'(pkt_ready);
  end

  assign idle = !rsp_valid && !current.valid && !out_valid && port_busy == '0 && pkt_injected == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_staged :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_ready && !pkt.rts |-> stage_read);
  a_rts_header_only :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && pkt.rts |-> pkt.beats == '0);
  a_no_header_on_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !rsp_go[out_host] && !pkt_go[out_host]);
  a_payload_port_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> port_busy[out_host]);
  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_take[0] |-> credit_avail[0][credit_take_vc[0]]);
  a_take_with_credit_h1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_take[1] |-> credit_avail[1][credit_take_vc[1]]);
`endif

endmodule
