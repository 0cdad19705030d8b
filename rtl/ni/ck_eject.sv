// Ejection side of the network interface: AXI writes, message tracker, completions.
module ck_eject
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type axi_req_t = ck_axi_req_t,
    parameter type axi_rsp_t = ck_axi_rsp_t,
    parameter type cpl_req_t = ck_cpl_req_t,
    parameter type cpl_rsp_t = ck_cpl_rsp_t
) (
    input  logic                                                              clk,
    input  logic                                                              free_clk,
    input  logic                                                              clk_on,
    input  logic                                                              rst_n,
    input  ck_route_cfg_t                                                     route_cfg,
    input  ck_ni_cfg_t                                                        ni_cfg,
    input  ck_rconn_t     [CFG.recv_conns-1:0]                                rconn,
    input  logic                                                              rconn_reset,
    input  logic          [        CONN_W-1:0]                                rconn_reset_idx,
    // ROUTER HOST OUTPUTS
    input  logic          [     NUM_HOSTS-1:0]                                ej_valid,
    input  ck_flit_t      [     NUM_HOSTS-1:0]                                ej_flit,
    output logic          [     NUM_HOSTS-1:0]                                ej_ready,
    output logic          [     NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit,
    // AXI WRITE
    output axi_req_t                                                          axi_req,
    input  axi_rsp_t                                                          axi_rsp,
    // RESPONSES TO SEND
    output logic                                                              resp_valid,
    input  logic                                                              resp_ready,
    output ck_resp_t                                                          resp,
    // RESPONSES RECEIVED
    output logic                                                              rx_resp_valid,
    output ck_resp_t                                                          rx_resp,
    // COMPLETIONS
    input  logic                                                              scpl_valid,
    output logic                                                              scpl_ready,
    input  ck_cpl_t                                                           scpl,
    output cpl_req_t                                                          cpl_req,
    input  cpl_rsp_t                                                          cpl_rsp,
    // EVENTS
    input  logic                                                              resp_drop,
    output ck_eject_evt_t                                                     evt,
    output logic                                                              idle
);

  localparam int unsigned HOLD_W = $clog2(CFG.eject_credits + 1);

  // HOST OUTPUTS
  logic                                 hdr_valid;
  logic                                 hdr_ready;
  ck_flit_t                             hdr_flit;
  logic                                 hdr_host;
  logic     [NUM_HOSTS-1:0][HOLD_W-1:0] req_hold;
  logic                                 data_valid;
  logic                                 data_ready;
  ck_flit_t                             data_flit;
  logic                                 rsp_drop;
  logic                                 rx_idle;

  ck_eject_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .ej_valid     (ej_valid),
      .ej_flit      (ej_flit),
      .ej_ready     (ej_ready),
      .ej_credit    (ej_credit),
      .hdr_valid    (hdr_valid),
      .hdr_ready    (hdr_ready),
      .hdr_flit     (hdr_flit),
      .hdr_host     (hdr_host),
      .req_hold     (req_hold),
      .data_valid   (data_valid),
      .data_ready   (data_ready),
      .data_flit    (data_flit),
      .rx_resp_valid(rx_resp_valid),
      .rx_resp      (rx_resp),
      .pkt_ejected  (evt.pkt_ejected),
      .rsp_drop     (rsp_drop),
      .idle         (rx_idle)
  );

  // MESSAGES
  logic                    pkt_valid;
  logic                    pkt_ready;
  logic                    pkt_write;
  logic    [TRACKER_W-1:0] pkt_entry;
  logic    [   CONN_W-1:0] pkt_conn;
  logic    [   ADDR_W-1:0] pkt_addr;
  logic    [    LEN_W-1:0] pkt_len;
  logic    [    LEN_W-1:0] pkt_first_beats;
  logic    [          8:0] pkt_bytes;
  logic                    issue_valid;
  logic    [TRACKER_W-1:0] issue_entry;
  logic    [   CONN_W-1:0] issue_conn;
  logic                    poison_valid;
  logic    [TRACKER_W-1:0] poison_entry;
  logic                    b_valid;
  logic    [TRACKER_W-1:0] b_entry;
  logic    [   CONN_W-1:0] b_conn;
  logic                    b_error;
  logic                    rcpl_valid;
  logic                    rcpl_ready;
  ck_cpl_t                 rcpl;
  logic                    msg_drop;
  logic                    msg_nack;
  logic                    msg_seq_gap;
  logic                    msg_timeout;
  logic                    msg_rts;
  logic                    msg_data_drop;
  logic                    msg_idle;
  logic                    wr_idle;

  ck_eject_msg #(
      .CFG(CFG)
  ) u_msg (
      .clk            (clk),
      .free_clk       (free_clk),
      .clk_on         (clk_on),
      .rst_n          (rst_n),
      .ni_cfg         (ni_cfg),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .hdr_valid      (hdr_valid),
      .hdr_ready      (hdr_ready),
      .hdr_flit       (hdr_flit),
      .hdr_host       (hdr_host),
      .req_hold       (req_hold),
      .pkt_valid      (pkt_valid),
      .pkt_ready      (pkt_ready),
      .pkt_write      (pkt_write),
      .pkt_entry      (pkt_entry),
      .pkt_conn       (pkt_conn),
      .pkt_addr       (pkt_addr),
      .pkt_len        (pkt_len),
      .pkt_first_beats(pkt_first_beats),
      .pkt_bytes      (pkt_bytes),
      .issue_valid    (issue_valid),
      .issue_entry    (issue_entry),
      .issue_conn     (issue_conn),
      .poison_valid   (poison_valid),
      .poison_entry   (poison_entry),
      .b_valid        (b_valid),
      .b_entry        (b_entry),
      .b_conn         (b_conn),
      .b_error        (b_error),
      .resp_valid     (resp_valid),
      .resp_ready     (resp_ready),
      .resp           (resp),
      .rcpl_valid     (rcpl_valid),
      .rcpl_ready     (rcpl_ready),
      .rcpl           (rcpl),
      .evt_drop       (msg_drop),
      .evt_nack       (msg_nack),
      .evt_seq_gap    (msg_seq_gap),
      .evt_timeout    (msg_timeout),
      .evt_rts        (msg_rts),
      .evt_data_drop  (msg_data_drop),
      .idle           (msg_idle)
  );

  // PAYLOAD WRITES
  ck_eject_wr #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .data_valid     (data_valid),
      .data_ready     (data_ready),
      .data_flit      (data_flit),
      .pkt_valid      (pkt_valid),
      .pkt_ready      (pkt_ready),
      .pkt_write      (pkt_write),
      .pkt_entry      (pkt_entry),
      .pkt_conn       (pkt_conn),
      .pkt_addr       (pkt_addr),
      .pkt_len        (pkt_len),
      .pkt_first_beats(pkt_first_beats),
      .pkt_bytes      (pkt_bytes),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .issue_valid    (issue_valid),
      .issue_entry    (issue_entry),
      .issue_conn     (issue_conn),
      .poison_valid   (poison_valid),
      .poison_entry   (poison_entry),
      .b_valid        (b_valid),
      .b_entry        (b_entry),
      .b_conn         (b_conn),
      .b_error        (b_error),
      .idle           (wr_idle)
  );

  // COMPLETION PORT
  // Receive and send completions alternate when both wait.
  logic    cpl_turn_q;
  logic [1:0] cpl_count;
  logic    take_recv;
  logic    take_send;
  logic    cpl_in_ready;
  logic    cpl_out_valid;
  ck_cpl_t cpl_out;

  assign take_recv  = rcpl_valid && (!scpl_valid || !cpl_turn_q);
  assign take_send  = scpl_valid && !take_recv;
  assign rcpl_ready = take_recv && cpl_in_ready;
  assign scpl_ready = take_send && cpl_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_turn_q <= 1'b0;
    else if (rcpl_valid && scpl_valid && cpl_in_ready) cpl_turn_q <= take_recv;
  end

  ck_fifo #(
      .data_t(ck_cpl_t),
      .DEPTH (2)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (take_recv || take_send),
      .in_ready (cpl_in_ready),
      .in_data  (take_recv ? rcpl : scpl),
      .out_valid(cpl_out_valid),
      .out_ready(cpl_rsp.ready),
      .out_data (cpl_out),
      .count    (cpl_count)
  );

  always_comb begin
    cpl_req       = '0;
    cpl_req.valid = cpl_out_valid;
    cpl_req.cpl   = cpl_out;
  end

  // EVENTS
  // A response is dropped either here (poisoned) or at the sender's match, never both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt.drop_pkt     <= '0;
      evt.nack_sent    <= 1'b0;
      evt.write_error  <= 1'b0;
      evt.seq_gap      <= 1'b0;
      evt.timeout      <= 1'b0;
      evt.rts_received <= 1'b0;
      evt.data_drop    <= 1'b0;
    end else begin
      evt.drop_pkt     <= 2'(msg_drop) + 2'(rsp_drop) + 2'(resp_drop);
      evt.nack_sent    <= msg_nack;
      evt.write_error  <= b_valid && b_error;
      evt.seq_gap      <= msg_seq_gap;
      evt.timeout      <= msg_timeout;
      evt.rts_received <= msg_rts;
      evt.data_drop    <= msg_data_drop;
    end
  end

  // IDLE
  // Packets offered on ej_valid, send completions offered on scpl_valid and a connection reset
  // request are not included, so a clock gate must also wake on them. Credit returns and event
  // pulses are registered and keep idle low until they clear, because a clock stopped on one
  // would repeat it every cycle.
  assign idle = rx_idle && msg_idle && wr_idle && cpl_count == '0 && ej_credit == '0 && evt == '0;

  // The node coordinates are not needed, because the router ejects only packets for this node.
  logic unused_inputs;

  assign unused_inputs = ^{route_cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_req.valid && !cpl_rsp.ready |=> cpl_req.valid && $stable(
      cpl_req.cpl
  ));
  a_scpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) scpl_valid && !scpl_ready |=> scpl_valid);
  // Without a wake term the unit stays idle, so a gated clock may stay off.
  a_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && ej_valid == '0 && !scpl_valid && !rconn_reset && !axi_rsp.b_valid && !resp_drop
    |=> idle);
`endif

endmodule
