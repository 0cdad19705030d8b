// One torus node: cusk-ICN with its memory, register host and command port models.
module ck_torus_node
  import ck_pkg::*;
  import ck_ref_pkg::*;
  import ck_torus_pkg::*;
  import ck_torus_probe_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  int unsigned                node_index,
    output ck_phy_tx_t [NUM_LINKS-1:0] phy_tx,
    input  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx,
    output logic                       irq,
    output ck_probe_t                  probe
);

  ck_cmd_req_t     cmd_req;
  ck_cmd_rsp_t     cmd_rsp;
  ck_cpl_req_t     cpl_req;
  ck_cpl_rsp_t     cpl_rsp;
  ck_axi_req_t     axi_req;
  ck_axi_rsp_t     axi_rsp;
  ck_apb_req_t     apb_req;
  ck_apb_rsp_t     apb_rsp;

  int unsigned     errors;
  longint unsigned cycle;
  longint unsigned cpl_count;
  bit              ready;  // node index and host settings applied

  // Host port activity for the load report
  longint unsigned cmd_stall_cycles;  // command shown and not taken
  longint unsigned cmd_empty_cycles;  // no command shown
  longint unsigned sends_open;  // accepted commands without a send completion
  longint unsigned sends_open_sum;  // summed once a cycle
  longint unsigned send_wait_sum;  // cycles from acceptance to send completion, summed
  longint unsigned send_done_count;

  // DESIGN
  ck_torus_dut u_dut (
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
      .irq    (irq),
      .probe  (probe)
  );

  // HOST MODELS
  ck_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  ck_apb_host u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp)
  );

  ck_cmd_bfm u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd_req(cmd_req),
      .cmd_rsp(cmd_rsp),
      .cpl_req(cpl_req),
      .cpl_rsp(cpl_rsp)
  );

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) $display("%%Error: node %0d cycle %0d: %s", node_index, cycle, what);
  endfunction

  function automatic int unsigned pick(input int unsigned percent);
    if (!env.host_random || percent >= 100) return percent;
    return $urandom_range(100, percent);
  endfunction

  function automatic void apply_settings();
    u_mem.node_id = node_index;
    u_apb.node_id = node_index;
    u_cmd.node_id = node_index;
    u_mem.set_backpressure(pick(env.mem_ready_pct), pick(env.mem_valid_pct));
    u_mem.set_latency(env.host_random ? $urandom_range(env.mem_latency, 1) : env.mem_latency,
                      env.host_random ? $urandom_range(env.mem_latency, 1) : env.mem_latency);
    u_mem.out_of_order  = 0;
    u_cmd.valid_percent = pick(env.cmd_valid_pct);
    u_cmd.ready_percent = pick(env.cpl_ready_pct);
  endfunction

  // RECEIVED DATA
  // Every byte the model requires is written once with the source data. Whole lines are
  // compared first, byte rules only where a line differs.
  function automatic void check_received(input ck_ref_msg m);
    int unsigned bad_bytes;
    bad_bytes = 0;
    if (m.free || m.recv_status == ST_SEQ_GAP || m.recv_status == ST_TIMEOUT) return;
    for (int unsigned line = 0; line < m.length(); line += FLIT_BYTES) begin
      longint unsigned base;
      int unsigned count;
      base  = longint'(m.desc.remote_addr) + line;
      count = m.length() - line < FLIT_BYTES ? m.length() - line : FLIT_BYTES;
      if (u_mem.line_matches(base, ck_ref_fill_line(m.src, longint'(m.desc.local_addr) + line),
                             count))
        continue;
      for (int unsigned o = line; o < line + count; o++) begin
        longint unsigned addr;
        addr = longint'(m.desc.remote_addr) + o;
        if (model_rule(m, o) != BYTE_MUST) continue;
        if (u_mem.writes_at(addr) != 1 || u_mem.peek(addr) != env.model.expected_byte(m, o)) begin
          if (bad_bytes == 0) begin
            fail($sformatf("%s: byte %0d written %0d times, value %h, expected %h", m.name(), o,
                           u_mem.writes_at(addr), u_mem.peek(addr),
                           env.model.expected_byte(m, o)));
          end
          bad_bytes++;
        end
      end
    end
    if (bad_bytes > 1) fail($sformatf("%s: %0d bytes wrong in all", m.name(), bad_bytes));
  endfunction

  function automatic ck_ref_byte_e model_rule(input ck_ref_msg m, input int unsigned o);
    return env.model.byte_rule(m, o);
  endfunction

  // Every byte still held by the memory belongs to a live message and holds its data, once.
  function automatic void check_memory();
    longint unsigned written[$];
    int unsigned reported;
    reported = 0;
    u_mem.written_addresses(written);
    foreach (written[k]) begin
      ck_ref_msg m;
      string problem;
      m = env.model.message_at(node_index, written[k]);
      problem = "";
      if (m == null) begin
        problem = "outside every live message";
      end else if (!m.free) begin
        int unsigned o;
        o = int'(written[k] - longint'(m.desc.remote_addr));
        if (env.model.byte_rule(m, o) == BYTE_MUST_NOT)
          problem = $sformatf("in %s, where nothing may be written", m.name());
        else if (u_mem.writes_at(written[k]) > 1)
          problem = $sformatf("in %s, written %0d times", m.name(), u_mem.writes_at(written[k]));
        else if (u_mem.peek(written[k]) != env.model.expected_byte(m, o))
          problem = $sformatf("in %s, byte %0d is %h, expected %h", m.name(), o,
                              u_mem.peek(written[k]), env.model.expected_byte(m, o));
      end
      if (problem != "") begin
        if (reported < 10) fail($sformatf("write at %h %s", written[k], problem));
        reported++;
      end
    end
  endfunction

  // MODEL HOOKS
  // Accepted commands and completions go to the model, finished messages are retired and their
  // destination lines dropped, and new traffic is offered.
  function automatic void finish_message(input ck_ref_msg m);
    if (!env.retire_messages || m.retired || !env.model.finished(m) || m.bad) return;
    if (!m.recv_done && !m.free && !(m.send_done && m.send_status == ST_NACK)) return;
    env.model.retire(m);
    env.forget[m.dst].push_back('{low: longint'(m.desc.remote_addr),
                                  high: longint'(m.desc.remote_addr) + m.length()});
  endfunction

  always @(posedge clk) begin
    ck_cmd_desc_t    desc;
    ck_cpl_t         cpl;
    longint unsigned when;
    cycle <= cycle + 1;
    if (env != null) begin
      if (!ready) begin
        apply_settings();
        ready <= 1'b1;
      end
      while (u_cmd.pop_accepted(desc, when)) begin
        env.model.on_accept(node_index, desc, when);
        sends_open++;
      end
      while (u_cmd.pop_completion(cpl, when)) begin
        ck_ref_msg m;
        cpl_count++;
        env.model.now = cycle;
        m = env.model.on_completion(node_index, cpl, when);
        if (!cpl.recv && sends_open != 0) sends_open--;
        if (m != null && !cpl.recv && m.accepted) begin
          send_wait_sum += when - m.accept_cycle;
          send_done_count++;
        end
        if (m != null) begin
          if (cpl.recv && cpl.status != ST_SEQ_GAP) check_received(m);
          if (!cpl.recv && !m.bad && m.src == node_index && env.outstanding[m.src][m.sconn] != 0)
            env.outstanding[m.src][m.sconn]--;
          env.model.note_progress(m);
          finish_message(m);
          if (m.send_done && m.recv_done) finish_message(m);
        end
      end
      while (env.forget[node_index].size() != 0) begin
        ck_torus_range_t range;
        range = env.forget[node_index].pop_front();
        u_mem.forget(range.low, range.high);
      end
      while (env.commands[node_index].size() != 0) begin
        ck_torus_cmd_t command;
        command = env.commands[node_index].pop_front();
        u_cmd.push(command.qid, command.desc);
      end
      if (env.flush[node_index]) begin
        u_cmd.flush();
        env.commands[node_index].delete();
        env.flush[node_index] = 0;
      end
      if (cmd_req.valid !== 1'b1) cmd_empty_cycles++;
      else if (cmd_rsp.ready !== 1'b1) cmd_stall_cycles++;
      sends_open_sum += sends_open;
      u_cmd.hold_ready_low = env.hold_cpl[node_index];
      u_mem.hold_writes = env.hold_writes[node_index];
      if (rst_n && ready) env.generate_traffic(node_index, u_cmd.waiting.size());
    end
  end

  // REGISTER ACCESS
  // Runs the queued accesses in order, also while the block is in reset, which then holds them.
  initial begin
    cycle = 0;
    errors = 0;
    ready = 1'b0;
    cmd_stall_cycles = 0;
    cmd_empty_cycles = 0;
    sends_open = 0;
    sends_open_sum = 0;
    send_wait_sum = 0;
    send_done_count = 0;
    forever begin
      @(posedge clk);
      while (env != null && env.apb_ops[node_index].size() != 0) run_access();
    end
  end

  task automatic run_access();
    ck_torus_apb_op op;
    op = env.apb_ops[node_index][0];
    if (op.write) begin
      u_apb.write(op.addr, op.data);
    end else begin
      u_apb.read(op.addr, op.rdata);
      if (op.mask != '0 && (op.rdata & op.mask) !== (op.expected & op.mask))
        fail($sformatf("read %h gives %h, expected %h under %h", op.addr, op.rdata, op.expected,
                       op.mask));
    end
    op.done = 1;
    void'(env.apb_ops[node_index].pop_front());
  endtask

  // PORTS IN RESET
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (phy_tx[l].valid === 1'b1) fail($sformatf("link %0d valid while in reset", l));
      end
      if (cmd_rsp.ready === 1'b1) fail("command ready while in reset");
    end
  end

endmodule
