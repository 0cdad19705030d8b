// Host output side of the ejection unit: packet framing, response sink, credit return.
module ck_eject_rx
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG    = CK_CFG_DEFAULT,
    localparam int unsigned HOLD_W = $clog2(CFG.eject_credits + 1)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // ROUTER HOST OUTPUTS
    input  logic     [NUM_HOSTS-1:0]                                ej_valid,
    input  ck_flit_t [NUM_HOSTS-1:0]                                ej_flit,
    output logic     [NUM_HOSTS-1:0]                                ej_ready,
    output logic     [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit,
    // REQUEST HEADERS AND PAYLOAD
    output logic                                                    hdr_valid,
    input  logic                                                    hdr_ready,
    output ck_flit_t                                                hdr_flit,
    output logic                                                    hdr_host,
    input  logic     [NUM_HOSTS-1:0][ HOLD_W-1:0]                   req_hold,
    output logic                                                    data_valid,
    input  logic                                                    data_ready,
    output ck_flit_t                                                data_flit,
    // RESPONSES RECEIVED
    output logic                                                    rx_resp_valid,
    output ck_resp_t                                                rx_resp,
    // EVENTS
    output logic     [          1:0]                                pkt_ejected,
    output logic                                                    rsp_drop,
    output logic                                                    idle
);

  // PACKET FRAMING
  // Packets are contiguous on a host output, so the class is taken from the head flit.
  logic [NUM_HOSTS-1:0] in_pkt_q;
  logic [NUM_HOSTS-1:0] pkt_rsp_q;
  logic [NUM_HOSTS-1:0] flit_rsp;
  logic [NUM_HOSTS-1:0] rsp_head;
  logic [NUM_HOSTS-1:0] req_head;
  logic [NUM_HOSTS-1:0] take;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_class
    assign flit_rsp[host] = in_pkt_q[host] ? pkt_rsp_q[host] : ck_vc_class(
        ej_flit[host].vc
    ) == CLASS_RSP;
    assign rsp_head[host] = ej_valid[host] && !in_pkt_q[host] && flit_rsp[host];
    assign req_head[host] = ej_valid[host] && !in_pkt_q[host] && !flit_rsp[host];
  end

  // RESPONSE SINK
  // One response header per cycle, taken alternately when both outputs offer one.
  logic                 rsp_turn_q;
  logic [NUM_HOSTS-1:0] rsp_grant;

  always_comb begin
    rsp_grant = rsp_head;
    if (rsp_head == 2'b11) rsp_grant = rsp_turn_q ? 2'b10 : 2'b01;
  end

  // REQUEST HEADERS
  // A header may be taken while the payload of an earlier packet still flows, so the write
  // channel stays busy when both outputs carry requests. Payload is taken in header order.
  logic hdr_turn_q;
  logic hdr_sel;
  logic hdr_take;

  always_comb begin
    if (req_head == 2'b11) hdr_sel = hdr_turn_q;
    else hdr_sel = req_head[1];
  end

  assign hdr_valid = req_head[hdr_sel];
  assign hdr_flit  = ej_flit[hdr_sel];
  assign hdr_host  = hdr_sel;
  assign hdr_take  = hdr_valid && hdr_ready;

  // REQUEST PAYLOAD
  // Each output has at most one request packet whose header is taken and payload is not.
  logic [1:0] order_q;  // output of each waiting payload, oldest in bit 0
  logic [1:0] order_count_q;
  logic       owner;
  logic       data_take;
  logic       data_end;

  assign owner      = order_q[0];
  assign data_valid = order_count_q != '0 && ej_valid[owner];
  assign data_flit  = ej_flit[owner];
  assign data_take  = data_valid && data_ready;
  assign data_end   = data_take && data_flit.tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      unique case ({
        hdr_take && !hdr_flit.tail, data_end
      })
        2'b10: begin
          order_q[order_count_q[0]] <= hdr_sel;
          order_count_q <= order_count_q + 1'b1;
        end
        2'b01: begin
          order_q       <= {1'b0, order_q[1]};
          order_count_q <= order_count_q - 1'b1;
        end
        2'b11: begin
          order_q <= order_count_q == 2'd1 ? {1'b0, hdr_sel} : {hdr_sel, order_q[1]};
        end
        default: ;
      endcase
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_ready
    always_comb begin
      if (in_pkt_q[host] && pkt_rsp_q[host]) ej_ready[host] = 1'b1;
      else if (in_pkt_q[host])
        ej_ready[host] = order_count_q != '0 && owner == 1'(host) && data_ready;
      else if (rsp_head[host]) ej_ready[host] = rsp_grant[host];
      else ej_ready[host] = hdr_sel == 1'(host) && hdr_ready;
    end
    assign take[host] = ej_valid[host] && ej_ready[host];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q   <= '0;
      pkt_rsp_q  <= '0;
      rsp_turn_q <= 1'b0;
      hdr_turn_q <= 1'b0;
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (take[host]) begin
          in_pkt_q[host] <= !ej_flit[host].tail;
          if (!in_pkt_q[host]) pkt_rsp_q[host] <= flit_rsp[host];
        end
      end
      if (rsp_head == 2'b11) rsp_turn_q <= !rsp_turn_q;
      if (hdr_take) hdr_turn_q <= !hdr_sel;
    end
  end

  // RESPONSE OUTPUT
  logic     rsp_take;
  logic     rsp_host;
  ck_hdr_t  rsp_hdr;
  ck_resp_t rsp_next;

  assign rsp_take = (rsp_head & take) != '0;
  assign rsp_host = rsp_grant[1];
  assign rsp_hdr  = ck_hdr_t'(ej_flit[rsp_host].data[$bits(ck_hdr_t)-1:0]);

  always_comb begin
    rsp_next       = '0;
    rsp_next.ptype = rsp_hdr.route.ptype;
    rsp_next.dst   = rsp_hdr.route.src;
    rsp_next.conn  = rsp_hdr.conn;
    rsp_next.gen   = rsp_hdr.gen;
    rsp_next.seq   = rsp_hdr.seq;
    if (rsp_hdr.route.ptype == PT_CTS) begin
      rsp_next.tracker = rsp_hdr.msg.cts.tracker;
      rsp_next.xfer    = rsp_hdr.msg.cts.xfer;
    end else begin
      rsp_next.status = rsp_hdr.msg.ack.status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_resp_valid <= 1'b0;
      rx_resp       <= '0;
      rsp_drop      <= 1'b0;
    end else begin
      rx_resp_valid <= rsp_take && !ej_flit[rsp_host].poison;
      rsp_drop      <= rsp_take && ej_flit[rsp_host].poison;
      if (rsp_take) rx_resp <= rsp_next;
    end
  end

  // CREDITS AND EVENTS
  // A response frees its credit when its tail is taken. A request packet also keeps its credit
  // while its header is in the check stage or its CTS or NACK is in the response queue, so the
  // response queue always has room for every request the router can deliver. The header stage
  // reports those holds per output without telling packets apart, which can only delay a credit.
  localparam ck_vc_t REQ_VC = ck_vc(CLASS_REQ, KIND_D0);

  logic [NUM_HOSTS-1:0][HOLD_W-1:0] req_done_q;  // request tails taken, credit not returned
  logic [NUM_HOSTS-1:0]             req_tail;
  logic [NUM_HOSTS-1:0]             req_return;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_credit
    assign req_tail[host]   = take[host] && ej_flit[host].tail && ej_flit[host].vc == REQ_VC;
    assign req_return[host] = req_done_q[host] > req_hold[host];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ej_credit   <= '0;
      req_done_q  <= '0;
      pkt_ejected <= '0;
    end else begin
      ej_credit <= '0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (take[host] && ej_flit[host].tail && !req_tail[host])
          ej_credit[host][ej_flit[host].vc] <= CREDIT_CNT_W'(1);
        if (req_return[host]) ej_credit[host][REQ_VC] <= CREDIT_CNT_W'(1);
        req_done_q[host] <= req_done_q[host] + HOLD_W'(req_tail[host]) - HOLD_W'(req_return[host]);
      end
      pkt_ejected <= 2'(take[0] && !in_pkt_q[0]) + 2'(take[1] && !in_pkt_q[1]);
    end
  end

  // IDLE
  assign idle = in_pkt_q == '0 && order_count_q == '0 && !rx_resp_valid && !rsp_drop
      && req_done_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Packets held by this side on each VC, against the credits the router started with.
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_check
    logic [NUM_VCS-1:0][3:0] held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_q <= '0;
      else begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          held_q[vc] <= held_q[vc]
              + 4'(take[host] && !in_pkt_q[host] && ej_flit[host].vc == ck_vc_t'(vc))
              - 4'(ej_credit[host][vc]);
        end
      end
    end

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      a_credit_limit :
      assert property (@(posedge clk) disable iff (!rst_n) held_q[vc] <= 4'(CFG.eject_credits));
    end

    // Holds belong to packets taken and not yet credited.
    a_hold_held :
    assert property (@(posedge clk) disable iff (!rst_n) 4'(req_hold[host]) <= held_q[REQ_VC]);
    a_done_held :
    assert property (@(posedge clk) disable iff (!rst_n) 4'(req_done_q[host]) <= held_q[REQ_VC]);

    a_head_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid[host] && !in_pkt_q[host] |-> ej_flit[host].head);
    a_no_head_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid[host] && in_pkt_q[host] |-> !ej_flit[host].head);
    a_eject_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid[host] |-> ej_flit[host].vc == ck_vc(
        CLASS_REQ, KIND_D0
    ) || ej_flit[host].vc == ck_vc(
        CLASS_RSP, KIND_D0
    ));
  end

  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_head & take));
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= 2'd2);
  a_owner_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_count_q != '0 |-> in_pkt_q[owner] && !pkt_rsp_q[owner]);
  a_order_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_count_q == 2'd2 |-> order_q[0] != order_q[1]);
`endif

endmodule
