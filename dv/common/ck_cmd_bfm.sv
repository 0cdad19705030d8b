// Command queue driver and completion sink of one node's host port.
module ck_cmd_bfm
  import ck_pkg::*;
#(
    parameter type cmd_req_t = ck_cmd_req_t,
    parameter type cmd_rsp_t = ck_cmd_rsp_t,
    parameter type cpl_req_t = ck_cpl_req_t,
    parameter type cpl_rsp_t = ck_cpl_rsp_t,
    parameter int unsigned NODE = 0
) (
    input  logic     clk,
    input  logic     rst_n,
    output cmd_req_t cmd_req,
    input  cmd_rsp_t cmd_rsp,
    input  cpl_req_t cpl_req,
    output cpl_rsp_t cpl_rsp
);

  typedef struct {
    logic [1:0]      qid;
    ck_cmd_desc_t    desc;
    longint unsigned cycle;  // cycle of the handshake
  } command_t;

  typedef struct {
    ck_cpl_t         cpl;
    longint unsigned cycle;
  } completion_t;

  // SETTINGS
  int unsigned     valid_percent = 100;  // chance per cycle that a waiting command is shown
  int unsigned     ready_percent = 100;  // chance per cycle that the completion port is ready
  bit              hold_ready_low = 0;

  // STATE
  command_t        waiting                                                                    [$];
  command_t        accepted                                                                   [$];
  completion_t     completions                                                                [$];
  longint unsigned cycle;
  logic            cmd_valid_q;
  logic            cpl_ready_q;
  cpl_req_t        cpl_d;
  logic            cpl_ready_d;

  // COUNTERS
  int unsigned     errors;
  int unsigned     node_id = NODE;  // set at time zero where one build serves many nodes
  longint unsigned accepted_count;
  longint unsigned completion_count;
  longint unsigned send_completion_count;

  function automatic void fail(input string what);
    errors++;
    $display("%%Error: ck_cmd_bfm%0d cycle %0d: %s", node_id, cycle, what);
  endfunction

  function automatic void push(input logic [1:0] qid, input ck_cmd_desc_t desc);
    waiting.push_back('{qid: qid, desc: desc, cycle: 0});
  endfunction

  // Drops commands not yet taken, as software does when its node is reset.
  function automatic void flush();
    if (!cmd_valid_q) waiting.delete();
    else while (waiting.size() > 1) void'(waiting.pop_back());
  endfunction

  function automatic bit pop_accepted(output ck_cmd_desc_t desc, output longint unsigned when);
    if (accepted.size() == 0) return 0;
    desc = accepted[0].desc;
    when = accepted[0].cycle;
    void'(accepted.pop_front());
    return 1;
  endfunction

  function automatic bit pop_completion(output ck_cpl_t cpl, output longint unsigned when);
    if (completions.size() == 0) return 0;
    cpl  = completions[0].cpl;
    when = completions[0].cycle;
    void'(completions.pop_front());
    return 1;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return percent >= 100 || $urandom_range(99, 0) < percent;
  endfunction

  // COMMAND PORT
  // A shown command stays valid and unchanged until it is taken, also across a reset.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cmd_valid_q && cmd_rsp.ready === 1'b1) begin
      command_t taken;
      if (!rst_n) fail("command accepted while the block is in reset");
      taken       = waiting.pop_front();
      taken.cycle = cycle;
      accepted.push_back(taken);
      accepted_count++;
      cmd_valid_q = 1'b0;
    end
    if (!cmd_valid_q && waiting.size() != 0 && chance(valid_percent)) cmd_valid_q = 1'b1;
    cmd_req.valid <= cmd_valid_q;
    cmd_req.qid   <= cmd_valid_q ? waiting[0].qid : 2'd0;
    cmd_req.desc  <= cmd_valid_q ? waiting[0].desc : '0;
  end

  // COMPLETION PORT
  always @(posedge clk) begin
    if (cpl_d.valid === 1'b1 && !cpl_ready_d && rst_n &&
        (cpl_req.valid !== 1'b1 || cpl_req.cpl !== cpl_d.cpl)) begin
      fail("completion valid dropped or record changed before ready");
    end
    if (!rst_n && cycle > 1 && cpl_req.valid === 1'b1)
      fail("completion valid while the block is in reset");
    if (rst_n && cycle > 1 && $isunknown({cpl_req.valid, cmd_rsp.ready}))
      fail("completion valid or command ready unknown");
    if (cpl_req.valid === 1'b1 && cpl_ready_q && rst_n) begin
      completions.push_back('{cpl: cpl_req.cpl, cycle: cycle});
      completion_count++;
      if (cpl_req.cpl.rsvd != '0) fail($sformatf("completion with reserved bits %h", cpl_req.cpl.rsvd));
      if (!cpl_req.cpl.recv && ++send_completion_count > accepted_count) begin
        fail($sformatf("send completion %0d with only %0d commands taken", send_completion_count,
                       accepted_count));
      end
    end
    cpl_d       <= cpl_req;
    cpl_ready_d <= cpl_ready_q;
    cpl_ready_q = !hold_ready_low && chance(ready_percent);
    cpl_rsp.ready <= cpl_ready_q;
  end

  initial begin
    cycle       = 0;
    cmd_valid_q = 1'b0;
    cpl_ready_q = 1'b0;
    cpl_ready_d = 1'b0;
    cpl_d       = '0;
    cmd_req     = '0;
    cpl_rsp     = '0;
  end

endmodule
