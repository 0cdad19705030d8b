// One cusk-ICN node with its memory, register host and command port models.
module ck_top_node
  import ck_pkg::*;
  import ck_ref_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output ck_phy_tx_t [NUM_LINKS-1:0] phy_tx,
    input  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx,
    output logic                       irq
);

  ck_ref_model     model;
  int unsigned     errors;
  longint unsigned cycle;
  bit              check_ports = 1;

  ck_cmd_req_t     cmd_req;
  ck_cmd_rsp_t     cmd_rsp;
  ck_cpl_req_t     cpl_req;
  ck_cpl_rsp_t     cpl_rsp;
  ck_axi_req_t     axi_req;
  ck_axi_rsp_t     axi_rsp;
  ck_apb_req_t     apb_req;
  ck_apb_rsp_t     apb_rsp;

  // DESIGN
  // A build with a small tracker lets two nodes fill it, because one sender issues at most 64
  // messages at a time.
  function automatic ck_cfg_t dut_config();
    ck_cfg_t cfg;
    cfg = CK_CFG_DEFAULT;
`ifdef CK_TB_SMALL_TRACKER
    cfg.tracker_entries = 32;
`endif
    return cfg;
  endfunction

  localparam ck_cfg_t DUT_CFG = dut_config();

  ck_icn #(
      .CFG(DUT_CFG)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .phy_tx (phy_tx),
      .phy_rx (phy_rx),
      .cmd_req(cmd_req),
      .cmd_rsp(cmd_rsp),
      .cpl_req(cpl_req),
      .cpl_rsp(cpl_rsp),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .irq    (irq)
  );

  // HOST MODELS
  ck_axi_mem #(
      .NODE(NODE)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  ck_apb_host #(
      .NODE(NODE)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp)
  );

  ck_cmd_bfm #(
      .NODE(NODE)
  ) u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd_req(cmd_req),
      .cmd_rsp(cmd_rsp),
      .cpl_req(cpl_req),
      .cpl_rsp(cpl_rsp)
  );

  function automatic void fail(input string what);
    errors++;
    $display("%%Error: node %0d cycle %0d: %s", NODE, cycle, what);
  endfunction

  // Bytes the model requires must be in memory once a message has completed.
  function automatic void check_received(input ck_ref_msg m);
    int unsigned bad_bytes;
    bad_bytes = 0;
    if (m.free || m.recv_status == ST_SEQ_GAP) return;
    for (int unsigned o = 0; o < m.length(); o++) begin
      longint unsigned addr;
      addr = longint'(m.desc.remote_addr) + o;
      if (model.byte_rule(m, o) != BYTE_MUST) continue;
      if (u_mem.writes_at(addr) != 1 || u_mem.peek(addr) != model.expected_byte(m, o)) begin
        if (bad_bytes == 0) begin
          fail($sformatf(
               "%s: byte %0d written %0d times, value %h, expected %h",
               m.name(),
               o,
               u_mem.writes_at(
                   addr
               ),
               u_mem.peek(
                   addr
               ),
               model.expected_byte(
                   m, o
               )
               ));
        end
        bad_bytes++;
      end
    end
    if (bad_bytes > 1) fail($sformatf("%s: %0d bytes wrong in all", m.name(), bad_bytes));
  endfunction

  // Every byte written by the receiver belongs to a message and holds its data, once.
  function automatic void check_memory();
    longint unsigned written  [$];
    int unsigned     reported;
    reported = 0;
    u_mem.written_addresses(written);
    foreach (written[k]) begin
      ck_ref_msg    m;
      int unsigned  o;
      ck_ref_byte_e rule;
      string        problem;
      m = model.message_at(NODE, written[k]);
      problem = "";
      if (m == null) begin
        problem = "outside every message";
      end else begin
        o = int'(written[k] - longint'(m.desc.remote_addr));
        rule = model.byte_rule(m, o);
        if (rule == BYTE_MUST_NOT)
          problem = $sformatf("in %s, where nothing may be written", m.name());
        else if (u_mem.writes_at(written[k]) > 1 && !m.free)
          problem = $sformatf("in %s, written %0d times", m.name(), u_mem.writes_at(written[k]));
        else if (u_mem.peek(
                written[k]
            ) != model.expected_byte(
                m, o
            ) && u_mem.writes_at(
                written[k]
            ) == 1 && !m.free)
          problem = $sformatf(
              "in %s, byte %0d is %h, expected %h",
              m.name(),
              o,
              u_mem.peek(
                  written[k]
              ),
              model.expected_byte(
                  m, o
              )
          );
      end
      if (problem != "") begin
        if (reported < 10) fail($sformatf("write at %h %s", written[k], problem));
        reported++;
      end
    end
    foreach (model.messages[k]) begin
      ck_ref_msg m;
      m = model.messages[k];
      if (m.bad || m.dst != NODE || !m.recv_done) continue;
      check_received(m);
    end
  endfunction

  // MODEL HOOKS
  always @(posedge clk) begin
    ck_cmd_desc_t    desc;
    ck_cpl_t         cpl;
    longint unsigned when;
    cycle <= cycle + 1;
    if (model != null) begin
      while (u_cmd.pop_accepted(desc, when)) model.on_accept(NODE, desc, when);
      while (u_cmd.pop_completion(
          cpl, when
      )) begin
        ck_ref_msg m;
        m = model.on_completion(NODE, cpl, when);
        if (m != null && cpl.recv) check_received(m);
      end
    end
  end

  // A synchronizer whose last stage starts at zero gives no asserting edge of its own, the
  // initial state in which a flop on a closed clock gate would miss its reset.
  initial begin
    cycle  = 0;
    errors = 0;
    $display("node %0d reset synchronizer last stage starts at %b", NODE,
             u_dut.u_reset_sync.chain[2]);
  end

  // PORT TRACE
  // +port_trace=PREFIX writes every change of the node's outputs, for comparing two builds.
  int trace_file = 0;
  string trace_line;
  string trace_last = "";

  initial begin
    string prefix;
    if ($value$plusargs("port_trace=%s", prefix))
      trace_file = $fopen($sformatf("%s_node%0d.txt", prefix, NODE), "w");
  end

  always @(posedge clk) begin
    if (trace_file != 0) begin
      trace_line = $sformatf("%b %h %h %h %h %h %b", rst_n, phy_tx, cmd_rsp, cpl_req, axi_req,
                             apb_rsp, irq);
      if (trace_line != trace_last) $fdisplay(trace_file, "%0d %s", cycle, trace_line);
      trace_last = trace_line;
    end
  end

  // PORTS IN RESET
  always @(posedge clk) begin
    // Flops start random and take the reset at the first edge, so the first edge is not checked.
    if (!rst_n && check_ports && cycle > 1) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (phy_tx[l].valid === 1'b1) fail($sformatf("link %0d valid while in reset", l));
      end
      if (cmd_rsp.ready === 1'b1) fail("command ready while in reset");
    end
  end

endmodule
