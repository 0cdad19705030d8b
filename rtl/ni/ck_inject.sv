// Injection side of the network interface: command queues, AXI reads, packetization.
module ck_inject
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type axi_req_t = ck_axi_req_t,
    parameter type axi_rsp_t = ck_axi_rsp_t,
    parameter type cmd_req_t = ck_cmd_req_t,
    parameter type cmd_rsp_t = ck_cmd_rsp_t
) (
    input  logic                                clk,
    input  logic                                free_clk,         // ungated, for the RAM gates
    input  logic                                clk_on,           // enable of the gate of clk
    input  logic                                rst_n,
    input  ck_route_cfg_t                       route_cfg,
    input  ck_ni_cfg_t                          ni_cfg,
    input  ck_sconn_t      [CFG.send_conns-1:0] sconn,
    input  logic                                sconn_reset,      // connection state cleared
    input  logic           [        CONN_W-1:0] sconn_reset_idx,
    // COMMANDS
    input  cmd_req_t                            cmd_req,
    output cmd_rsp_t                            cmd_rsp,
    // AXI READ
    output axi_req_t                            axi_req,
    input  axi_rsp_t                            axi_rsp,
    // ROUTER HOST INPUTS
    output logic           [     NUM_HOSTS-1:0] inj_valid,
    output ck_flit_t       [     NUM_HOSTS-1:0] inj_flit,
    input  logic           [     NUM_HOSTS-1:0] inj_free_valid,
    input  ck_vc_t         [     NUM_HOSTS-1:0] inj_free_vc,
    // RESPONSES TO SEND
    input  logic                                resp_valid,
    output logic                                resp_ready,
    input  ck_resp_t                            resp,
    // RESPONSES RECEIVED
    input  logic                                rx_resp_valid,
    input  ck_resp_t                            rx_resp,
    // SEND COMPLETIONS
    output logic                                scpl_valid,
    input  logic                                scpl_ready,
    output ck_cpl_t                             scpl,
    // EVENTS
    output ck_inject_evt_t                      evt,
    output logic                                resp_drop,        // counted as drop_pkt by ejection
    output logic                                idle              // nothing held or in flight
);

  import ck_inject_pkg::*;

  localparam int unsigned QUEUES = 4;
  localparam int unsigned STAGE_SLOTS = CFG.axi_max_reads * MAX_PAYLOAD;
  localparam int unsigned SLOT_CNT_W = $clog2(STAGE_SLOTS + 1);

  logic unused_cfg;

  assign unused_cfg = ^{route_cfg.dateline, axi_rsp.aw_ready, axi_rsp.w_ready, axi_rsp.b,
      axi_rsp.b_valid};

  // COMMAND QUEUES
  ck_cmd_t [   QUEUES-1:0] head_cmd;
  logic    [   QUEUES-1:0] head_ready;
  logic    [   QUEUES-1:0] head_window_ok;
  logic    [   QUEUES-1:0] head_host;
  logic                    issue_valid;
  logic                    issue_ready;
  logic                    issue_fire;
  ck_cmd_t                 issue_cmd;
  ck_msg_t                 issue_msg;
  logic                    bad_valid;
  logic                    bad_ready;
  ck_cpl_t                 bad_cpl;
  logic    [NUM_HOSTS-1:0] msg_room;
  logic                    cmdq_idle;

  ck_inject_cmdq #(
      .CFG      (CFG),
      .cmd_req_t(cmd_req_t),
      .cmd_rsp_t(cmd_rsp_t)
  ) u_cmdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .sconn      (sconn),
      .adaptive_en(route_cfg.adaptive_en),
      .eager_max  (ni_cfg.eager_max),
      .cmd_req    (cmd_req),
      .cmd_rsp    (cmd_rsp),
      .head_cmd   (head_cmd),
      .head_ready (head_ready),
      .issue_valid(issue_valid),
      .issue_cmd  (issue_cmd),
      .issue_ready(issue_ready),
      .bad_valid  (bad_valid),
      .bad_ready  (bad_ready),
      .bad_cpl    (bad_cpl),
      .cmd_error  (evt.cmd_error),
      .idle       (cmdq_idle)
  );

  // A head issues once its connection has a window slot and its host port has message room.
  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    assign head_ready[q] = head_window_ok[q] && msg_room[head_host[q]];
  end

  assign issue_fire = issue_valid && issue_ready;

  // CONNECTIONS AND COMPLETIONS
  logic                        sent_valid;
  logic [          XFER_W-1:0] sent_entry;
  logic                        read_err_valid;
  logic [          XFER_W-1:0] read_err_entry;
  logic                        rts_sent_valid;
  logic [          XFER_W-1:0] rts_sent_entry;
  logic                        cts_valid;
  logic [          XFER_W-1:0] cts_entry;
  logic [       TRACKER_W-1:0] cts_tracker;
  logic                        cut_valid;
  logic                        payload_done;
  logic                        msg_idle;

  logic [CFG.xfer_entries-1:0] xfer_stop;
  logic [CFG.xfer_entries-1:0] xfer_active;
  logic [          XFER_W-1:0] pick_entry;
  logic [       MSG_SEQ_W-1:0] pick_seq;
  logic [           GEN_W-1:0] pick_gen;
  logic [       MSG_LEN_W-2:0] pick_last_byte;

  ck_inject_msg #(
      .CFG(CFG)
  ) u_msg (
      .clk             (clk),
      .rst_n           (rst_n),
      .here            (route_cfg.here),
      .msg_timeout     (ni_cfg.msg_timeout),
      .sconn           (sconn),
      .sconn_reset     (sconn_reset),
      .sconn_reset_idx (sconn_reset_idx),
      .head_cmd        (head_cmd),
      .head_window_ok  (head_window_ok),
      .head_host       (head_host),
      .issue_ready     (issue_ready),
      .issue_fire      (issue_fire),
      .issue_cmd       (issue_cmd),
      .issue_msg       (issue_msg),
      .sent_valid      (sent_valid),
      .sent_entry      (sent_entry),
      .read_err_valid  (read_err_valid),
      .read_err_entry  (read_err_entry),
      .cut_valid       (cut_valid),
      .payload_done    (payload_done),
      .rts_sent_valid  (rts_sent_valid),
      .rts_sent_entry  (rts_sent_entry),
      .rx_resp_valid   (rx_resp_valid),
      .rx_resp         (rx_resp),
      .cts_valid       (cts_valid),
      .cts_entry       (cts_entry),
      .cts_tracker     (cts_tracker),
      .cts_drop        (evt.cts_drop),
      .resp_drop       (resp_drop),
      .xfer_stop       (xfer_stop),
      .xfer_active     (xfer_active),
      .lookup_entry    (pick_entry),
      .lookup_seq      (pick_seq),
      .lookup_gen      (pick_gen),
      .lookup_last_byte(pick_last_byte),
      .bad_valid       (bad_valid),
      .bad_ready       (bad_ready),
      .bad_cpl         (bad_cpl),
      .scpl_valid      (scpl_valid),
      .scpl_ready      (scpl_ready),
      .scpl            (scpl),
      .timeout_evt     (evt.timeout),
      .idle            (msg_idle)
  );

  // RENDEZVOUS TRANSFERS
  logic     data_valid;
  ck_xfer_t data_head;
  logic     data_done;
  logic     data_busy;
  logic     xfer_idle;

  ck_inject_xfer #(
      .CFG(CFG)
  ) u_xfer (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_fire    (issue_fire),
      .issue_msg     (issue_msg),
      .cts_valid     (cts_valid),
      .cts_entry     (cts_entry),
      .cts_tracker   (cts_tracker),
      .pick_entry    (pick_entry),
      .pick_seq      (pick_seq),
      .pick_gen      (pick_gen),
      .pick_last_byte(pick_last_byte),
      .stop          (xfer_stop),
      .active        (xfer_active),
      .data_valid    (data_valid),
      .data_head     (data_head),
      .data_busy     (data_busy),
      .data_done     (data_done),
      .idle          (xfer_idle)
  );

  // PAYLOAD READS
  ck_axi_ax_t                  ar;
  logic                        ar_valid;
  logic                        r_ready;
  logic       [SLOT_CNT_W-1:0] stage_free;
  logic       [SLOT_CNT_W-1:0] stage_filled;
  logic                        reserve_valid;
  logic       [BEAT_CNT_W-1:0] reserve_beats;
  logic                        beat_valid;
  logic       [AXI_DATA_W-1:0] beat_data;
  logic                        beat_poison;
  logic                        pkt_valid;
  logic                        pkt_ready;
  ck_pkt_t                     pkt;
  logic                        fetch_idle;

  ck_inject_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .route_cfg    (route_cfg),
      .msg_valid    (issue_fire),
      .msg          (issue_msg),
      .msg_room     (msg_room),
      .ar           (ar),
      .ar_valid     (ar_valid),
      .ar_ready     (axi_rsp.ar_ready),
      .r            (axi_rsp.r),
      .r_valid      (axi_rsp.r_valid),
      .r_ready      (r_ready),
      .stage_free   (stage_free),
      .reserve_valid(reserve_valid),
      .reserve_beats(reserve_beats),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_poison  (beat_poison),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt          (pkt),
      .read_error   (evt.read_error),
      .data_valid   (data_valid),
      .data_head    (data_head),
      .data_done    (data_done),
      .data_busy    (data_busy),
      .cut_valid    (cut_valid),
      .idle         (fetch_idle)
  );

  always_comb begin
    axi_req          = '0;
    axi_req.ar       = ar;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready  = r_ready;
  end

  // STAGING BUFFER
  logic              stage_read;
  logic [FLIT_W-1:0] stage_data;
  logic              stage_poison;

  ck_inject_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk          (clk),
      .free_clk     (free_clk),
      .clk_on       (clk_on),
      .rst_n        (rst_n),
      .free         (stage_free),
      .reserve_valid(reserve_valid),
      .reserve_beats(reserve_beats),
      .write_valid  (beat_valid),
      .write_data   (beat_data),
      .write_poison (beat_poison),
      .filled       (stage_filled),
      .read_valid   (stage_read),
      .read_data    (stage_data),
      .read_poison  (stage_poison)
  );

  // HOST INPUT CREDITS
  logic   [NUM_HOSTS-1:0][NUM_VCS-1:0] credit_avail;
  logic   [NUM_HOSTS-1:0]              credit_take;
  ck_vc_t [NUM_HOSTS-1:0]              credit_take_vc;
  logic   [NUM_HOSTS-1:0]              credit_home;  // every packet's credit returned

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_credit
    logic             [NUM_VCS-1:0][CREDIT_CNT_W-1:0] freed;
    ck_credit_state_t                                 state;

    always_comb begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        freed[vc] = CREDIT_CNT_W'(inj_free_valid[h] && inj_free_vc[h] == ck_vc_t'(vc));
      end
    end

    ck_credit #(
        .CFG  (CFG),
        .EJECT(1'b0)
    ) u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .take_valid   (credit_take[h]),
        .take_vc      (credit_take_vc[h]),
        .credit       (freed),
        .restart      (1'b0),
        .restart_count('0),
        .load         (1'b0),
        .load_count   ('0),
        .state        (state)
    );

    assign credit_avail[h] = state.avail;

    // Packets not yet freed by the router input, so the interface is never idle while a credit
    // return is still due.
    logic [OCC_W-1:0] in_flight;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight <= '0;
      else in_flight <= in_flight + OCC_W'(credit_take[h]) - OCC_W'(inj_free_valid[h]);
    end

    assign credit_home[h] = in_flight == '0;

    logic unused_escape;

    assign unused_escape = ^state.esc_free;
  end

  // INJECTION
  logic send_idle;

  ck_inject_send #(
      .CFG(CFG)
  ) u_send (
      .clk           (clk),
      .rst_n         (rst_n),
      .route_cfg     (route_cfg),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .resp_valid    (resp_valid),
      .resp_ready    (resp_ready),
      .resp          (resp),
      .stage_filled  (stage_filled),
      .stage_read    (stage_read),
      .stage_data    (stage_data),
      .stage_poison  (stage_poison),
      .credit_avail  (credit_avail),
      .credit_take   (credit_take),
      .credit_take_vc(credit_take_vc),
      .inj_valid     (inj_valid),
      .inj_flit      (inj_flit),
      .sent_valid    (sent_valid),
      .sent_entry    (sent_entry),
      .read_err_valid(read_err_valid),
      .read_err_entry(read_err_entry),
      .rts_sent_valid(rts_sent_valid),
      .rts_sent_entry(rts_sent_entry),
      .payload_done  (payload_done),
      .pkt_injected  (evt.pkt_injected),
      .idle          (send_idle)
  );

  // IDLE
  // Built from registers only. Inputs that bring work (a command, a response to send or one
  // received, a connection reset) must reach a running clock whatever idle says. Idle stays low
  // until the first edge after reset, which opens the command port and the read data channel.
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  assign idle = started && cmdq_idle && msg_idle && xfer_idle && fetch_idle && send_idle
      && 32'(stage_free) == STAGE_SLOTS && credit_home == '1;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_channel :
  assert property (@(posedge clk) disable iff (!rst_n) !axi_req.aw_valid && !axi_req.w_valid);

  // Idle ends only on one of these inputs. A connection reset changes the numbering without
  // ending idle, which is why it must open a clock gate as well.
  a_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && !cmd_req.valid && !resp_valid && !rx_resp_valid && !sconn_reset |=> idle);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> inj_valid == '0 && !axi_req.ar_valid && !scpl_valid && evt.pkt_injected == '0
        && !evt.timeout && !evt.cts_drop && !evt.read_error && !resp_drop);
`endif

endmodule
