// Host command queues with acceptance checks and round-robin issue.
module ck_inject_cmdq
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type cmd_req_t = ck_cmd_req_t,
    parameter type cmd_rsp_t = ck_cmd_rsp_t,
    localparam int unsigned QUEUES = 4,
    localparam int unsigned QID_W = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ck_sconn_t [CFG.send_conns-1:0] sconn,
    input  logic                           adaptive_en,
    input  logic      [     MSG_LEN_W-1:0] eager_max,
    // COMMANDS
    input  cmd_req_t                       cmd_req,
    output cmd_rsp_t                       cmd_rsp,
    // QUEUE HEADS
    output ck_cmd_t   [        QUEUES-1:0] head_cmd,
    input  logic      [        QUEUES-1:0] head_ready,   // head may issue now
    // ISSUE
    output logic                           issue_valid,
    output ck_cmd_t                        issue_cmd,
    input  logic                           issue_ready,
    // REFUSED COMMANDS
    output logic                           bad_valid,
    input  logic                           bad_ready,
    output ck_cpl_t                        bad_cpl,
    output logic                           cmd_error,
    output logic                           idle
);

  localparam int unsigned DEPTH = CFG.cmd_queue_depth;
  localparam int unsigned BAD_DEPTH = 2;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BAD_CNT_W = $clog2(BAD_DEPTH + 1);

  if (CFG.cmd_queues != QUEUES) begin : g_cfg_check
    $error("ck_inject_cmdq: the queue id is %0d bits wide", QID_W);
  end
  if (CFG.cmd_queue_depth < 2) begin : g_depth_check
    $error("ck_inject_cmdq: a queue needs a head register and at least one FIFO entry");
  end

  // ACCEPTANCE
  logic         [   QUEUES-1:0] head_valid;
  logic                         running;
  logic         [   QUEUES-1:0] queue_ready;
  logic                         bad_in_ready;
  logic                         accept;
  logic                         desc_ok;
  ck_cmd_desc_t                 desc;
  logic         [    QID_W-1:0] qid;
  ck_cpl_t                      refused;
  logic         [    CNT_W-1:0] queue_count  [QUEUES];
  logic         [BAD_CNT_W-1:0] bad_count;

  // Ready is held low until the first clock after reset, so nothing is taken in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign desc = cmd_req.desc;
  assign qid  = cmd_req.qid;

  always_comb begin
    desc_ok = desc.opcode == OP_PUT;
    if (32'(desc.conn) >= CFG.send_conns || !sconn[desc.conn].enable) desc_ok = 1'b0;
    if (desc.local_addr[4:0] != '0 || desc.remote_addr[4:0] != '0) desc_ok = 1'b0;
    if (desc.length == '0 || 32'(desc.length) > MAX_MSG_BYTES) desc_ok = 1'b0;
  end

  assign cmd_rsp.ready = running && queue_ready[qid] && bad_in_ready;
  assign accept = cmd_req.valid && cmd_rsp.ready;

  // QUEUED COMMAND
  // The offset of the last byte is not queued. It is worked out at each queue head, off the issue
  // path.
  typedef struct packed {
    logic                   rdv;
    logic [IMM_W-1:0]       imm;
    logic [TAG_W-1:0]       tag;
    logic [MSG_LEN_W-1:0]   length;
    logic [LINE_ADDR_W-1:0] remote_addr;
    logic [LINE_ADDR_W-1:0] local_addr;
    logic [CONN_W-1:0]      conn;
  } queued_t;

  queued_t cmd;

  always_comb begin
    cmd             = '0;
    cmd.rdv         = adaptive_en && desc.length > eager_max;
    cmd.conn        = desc.conn;
    cmd.local_addr  = desc.local_addr[ADDR_W-1:5];
    cmd.remote_addr = desc.remote_addr[ADDR_W-1:5];
    cmd.length      = desc.length;
    cmd.tag         = desc.tag;
    cmd.imm         = desc.imm;
  end

  always_comb begin
    refused        = '0;
    refused.status = ST_BAD_CMD;
    refused.conn   = desc.conn;
    refused.tag    = desc.tag;
    refused.length = desc.length;
  end

  assign cmd_error = accept && !desc_ok;

  logic unused_desc;

  assign unused_desc = ^desc.rsvd;

  // QUEUES
  logic [QUEUES-1:0] queue_pop;

  // Each queue keeps its head in a register in front of a FIFO of DEPTH-1 entries, so the head's
  // fields leave a flop and not the FIFO's read multiplexer. They feed the connection table
  // lookups of the issue path, which has no time left for that multiplexer.
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int unsigned STORE_DEPTH = DEPTH - 1;
    localparam int unsigned STORE_CNT_W = $clog2(STORE_DEPTH + 1);

    queued_t                   head;
    logic                      head_full;
    logic                      head_free;
    logic                      push;
    logic                      store_in_valid;
    logic                      store_in_ready;
    logic                      store_valid;
    logic                      store_pop;
    queued_t                   store_head;
    logic    [STORE_CNT_W-1:0] store_count;
    logic    [  MSG_LEN_W-1:0] last_byte;
    logic                      unused_last_byte;
    logic                      unused_store_ready;

    assign push           = accept && desc_ok && qid == QID_W'(q);
    assign head_free      = !head_full || queue_pop[q];
    assign store_pop      = head_free && store_valid;
    assign store_in_valid = push && !(head_free && !store_valid);

    ck_fifo #(
        .data_t(queued_t),
        .DEPTH (STORE_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (store_in_valid),
        .in_ready (store_in_ready),
        .in_data  (cmd),
        .out_valid(store_valid),
        .out_ready(store_pop),
        .out_data (store_head),
        .count    (store_count)
    );

    // HEAD REGISTER
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) head_full <= 1'b0;
      else if (head_free) head_full <= store_valid || push;
    end

    always_ff @(posedge clk) begin
      if (store_pop) head <= store_head;
      else if (head_free && push) head <= cmd;
    end

    assign head_valid[q] = head_full;
    assign queue_count[q] = CNT_W'(head_full) + CNT_W'(store_count);
    assign queue_ready[q] = queue_count[q] < CNT_W'(DEPTH);
    assign unused_store_ready = store_in_ready;

    assign last_byte = head.length - 1'b1;
    assign unused_last_byte = last_byte[MSG_LEN_W-1];

    always_comb begin
      head_cmd[q]             = '0;
      head_cmd[q].rdv         = head.rdv;
      head_cmd[q].last_byte   = last_byte[MSG_LEN_W-2:0];
      head_cmd[q].imm         = head.imm;
      head_cmd[q].tag         = head.tag;
      head_cmd[q].length      = head.length;
      head_cmd[q].remote_addr = head.remote_addr;
      head_cmd[q].local_addr  = head.local_addr;
      head_cmd[q].conn        = head.conn;
    end
  end

  ck_fifo #(
      .data_t(ck_cpl_t),
      .DEPTH (BAD_DEPTH)
  ) u_bad_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (cmd_error),
      .in_ready (bad_in_ready),
      .in_data  (refused),
      .out_valid(bad_valid),
      .out_ready(bad_ready),
      .out_data (bad_cpl),
      .count    (bad_count)
  );

  // ISSUE ARBITER
  logic [QUEUES-1:0] eligible;
  logic [QUEUES-1:0] grant;
  logic [ QID_W-1:0] grant_idx;
  logic              grant_valid;

  assign eligible = head_valid & head_ready;

  ck_rr_arb #(
      .N(QUEUES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (issue_ready),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  assign idle = head_valid == '0 && !bad_valid;

  assign issue_valid = grant_valid;
  assign issue_cmd = head_cmd[grant_idx];
  assign queue_pop = issue_ready ? grant : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_ready |-> $onehot(
      grant & eligible
  ));
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_check
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[q] <= CNT_W'(DEPTH));
    a_store_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_queue[q].store_in_valid |-> g_queue[q].store_in_ready);
    a_head_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_queue[q].store_valid |-> g_queue[q].head_full);
  end
  a_bad_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bad_count <= BAD_CNT_W'(BAD_DEPTH));
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_req.valid && !cmd_rsp.ready |=> cmd_req.valid && $stable(
      cmd_req
  ));
`endif

endmodule
