// Two cusk-ICN nodes on one X ring of size 2, joined by two PHY models.
module ck_top_tb;
  import ck_pkg::*;
  import ck_ref_pkg::*;

  localparam int unsigned NUM_NODES = 2;
  localparam int unsigned SPARE_CONN = 62;  // never enabled
  localparam int unsigned LATENCY_LIMIT = 14;
  localparam int unsigned RELEASE_LIMIT = 6;  // edges from reset release to a held access

  // REGISTERS
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_NODE = 16'h004;
  localparam logic [15:0] REG_RING = 16'h008;
  localparam logic [15:0] REG_DATELINE = 16'h00C;
  localparam logic [15:0] REG_MODE = 16'h010;
  localparam logic [15:0] REG_EAGER_MAX = 16'h014;
  localparam logic [15:0] REG_MSG_TIMEOUT = 16'h018;
  localparam logic [15:0] REG_LINK_ENABLE = 16'h01C;
  localparam logic [15:0] REG_LINK_STATUS = 16'h020;
  localparam logic [15:0] REG_SCONN_RESET = 16'h030;
  localparam logic [15:0] REG_RCONN_RESET = 16'h034;
  localparam logic [15:0] REG_SCONN_DST = 16'h100;
  localparam logic [15:0] REG_SCONN_CFG = 16'h104;
  localparam logic [15:0] REG_RCONN_SRC = 16'h300;
  localparam logic [15:0] REG_RCONN_CFG = 16'h304;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h024;
  localparam logic [15:0] REG_LINK_CNT = 16'h800;
  localparam logic [15:0] REG_NI_CNT = 16'hB00;
  localparam logic [15:0] REG_PWR_IDLE = 16'h040;
  localparam logic [15:0] REG_PWR_STATUS = 16'h044;
  localparam logic [15:0] REG_PWR_CNT = 16'hC00;
  localparam int unsigned LINK_LOW_POWER = 3;
  localparam int unsigned PWR_CNT_ENTRY = 0;
  localparam int unsigned PWR_CNT_WAKE = 1;
  localparam int unsigned PWR_CNT_WAKE_ERROR = 2;
  // The release fields change with every release, so only the ID test checks them. Every other
  // read of the ID checks the block field alone.
  localparam logic [15:0] ID_BLOCK = 16'h434B;
  localparam logic [7:0] ID_MAJOR = 8'd0;
  localparam logic [7:0] ID_MINOR = 8'd9;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};
  localparam logic [31:0] ID_BLOCK_MASK = 32'hFFFF_0000;
  localparam int unsigned NI_CMD_ERROR = 0;
  localparam int unsigned NI_READ_ERROR = 2;
  localparam int unsigned NI_TX_TIMEOUT = 3;
  localparam int unsigned NI_DROP_PKT = 5;
  localparam int unsigned NI_NACK_SENT = 6;
  localparam int unsigned NI_WRITE_ERROR = 7;
  localparam int unsigned NI_SEQ_GAP = 8;
  localparam int unsigned NI_RX_TIMEOUT = 9;
  localparam int unsigned NI_RTS_RECEIVED = 10;
  localparam int unsigned NI_DATA_DROP = 11;
  localparam int unsigned NI_CTS_DROP = 12;
  localparam int unsigned LINK_CNT_LOST_PACKET = 6;
  localparam int unsigned BURST_LIMIT = 60000;  // cycles for the whole rendezvous burst
  localparam int unsigned LINK_UP = 2;

  // SETTINGS
  string test;
  int unsigned seed;
  longint unsigned max_cycles;
  int unsigned num_conns;
  int unsigned window;
  int unsigned num_messages;
  int unsigned message_bytes;
  int unsigned max_bytes;
  bit loopback;
  bit backpressure;
  int unsigned msg_timeout;
  int unsigned eager_max;
  int unsigned self_conn;  // loopback connection of every node
  int unsigned message_bytes_list[3] = '{32, 256, 1};

  // STATE
  logic clk;
  logic tb_rst_n;
  logic [NUM_NODES-1:0] node_rst_n;
  longint unsigned cycle;
  ck_ref_model model;
  ck_ref_link_mon monitors[NUM_NODES][2];
  ck_phy_tx_t [NUM_NODES-1:0][NUM_LINKS-1:0] phy_tx;
  ck_phy_rx_t [NUM_NODES-1:0][NUM_LINKS-1:0] phy_rx;
  ck_phy_rx_t rx_0_xp;
  ck_phy_rx_t rx_0_xm;
  ck_phy_rx_t rx_1_xp;
  ck_phy_rx_t rx_1_xm;
  logic [NUM_NODES-1:0] irq;
  int unsigned errors;
  logic [GEN_W-1:0] generation;
  longint unsigned next_source[NUM_NODES];
  longint unsigned next_dest[NUM_NODES];
  int unsigned next_tag[NUM_NODES];
  int unsigned next_imm;
  bit sending_to[NUM_NODES][NUM_NODES];
  bit pushing[NUM_NODES];
  logic [NUM_NODES-1:0] node_rst_n_d;
  longint unsigned release_cycle[NUM_NODES];
  ck_ref_msg first_command[NUM_NODES];
  longint unsigned held_taken[NUM_NODES];  // handshake of a command shown before the offer
  longint unsigned offer_seen[NUM_NODES];  // first edge that samples the offered command

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      $display("%%Error: watchdog: test %s still running after %0d cycles", test, max_cycles);
      report_counts();
      $display("TEST FAILED");
      $finish;
    end
  end

  // First edge that samples each node's reset released
  always @(posedge clk) begin
    node_rst_n_d <= node_rst_n;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (node_rst_n[n] && !node_rst_n_d[n]) release_cycle[n] <= cycle;
    end
  end

  // NODES AND CABLES
  // Node 0 X+ is cabled to node 1 X-, and node 0 X- to node 1 X+. The other links have no lock.
  ck_top_node #(
      .NODE(0)
  ) u_node0 (
      .clk   (clk),
      .rst_n (node_rst_n[0]),
      .phy_tx(phy_tx[0]),
      .phy_rx(phy_rx[0]),
      .irq   (irq[0])
  );

  ck_top_node #(
      .NODE(1)
  ) u_node1 (
      .clk   (clk),
      .rst_n (node_rst_n[1]),
      .phy_tx(phy_tx[1]),
      .phy_rx(phy_rx[1]),
      .irq   (irq[1])
  );

  ck_phy_bfm u_phy_plus (
      .clk  (clk),
      .rst_n(tb_rst_n),
      .a_tx (phy_tx[0][PORT_XP]),
      .a_rx (rx_0_xp),
      .b_tx (phy_tx[1][PORT_XM]),
      .b_rx (rx_1_xm)
  );

  ck_phy_bfm u_phy_minus (
      .clk  (clk),
      .rst_n(tb_rst_n),
      .a_tx (phy_tx[0][PORT_XM]),
      .a_rx (rx_0_xm),
      .b_tx (phy_tx[1][PORT_XP]),
      .b_rx (rx_1_xp)
  );

  always_comb begin
    phy_rx = '0;
    phy_rx[0][PORT_XP] = rx_0_xp;
    phy_rx[0][PORT_XM] = rx_0_xm;
    phy_rx[1][PORT_XP] = rx_1_xp;
    phy_rx[1][PORT_XM] = rx_1_xm;
  end

  // LINK MONITORS
  always @(posedge clk) begin
    if (model != null) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int l = 0; l < NUM_LINKS; l++) begin
          if (phy_tx[n][l].valid !== 1'b1 || !node_rst_n[n]) continue;
          if (l >= 2) fail($sformatf("node %0d sends on unconnected link %0d", n, l));
          else monitors[n][l].observe(phy_tx[n][l].word, cycle);
        end
      end
    end
  end

  // LOW-POWER SIDEBAND
  // lp_req rises only with valid low, and a link without lock never asks for low power.
  logic [NUM_NODES-1:0][NUM_LINKS-1:0] lp_req_d;
  int unsigned lp_rises[NUM_NODES][NUM_LINKS];

  always @(posedge clk) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (!node_rst_n[n]) begin
          lp_req_d[n][l] <= 1'b0;
          continue;
        end
        if (phy_tx[n][l].lp_req === 1'b1 && !lp_req_d[n][l]) begin
          lp_rises[n][l]++;
          if (phy_tx[n][l].valid === 1'b1)
            fail($sformatf("node %0d link %0d raised lp_req with valid high", n, l));
          if (l >= 2) fail($sformatf("node %0d unconnected link %0d raised lp_req", n, l));
        end
        lp_req_d[n][l] <= phy_tx[n][l].lp_req === 1'b1;
      end
    end
  end

  function automatic void fail(input string what);
    errors++;
    $display("%%Error: tb cycle %0d: %s", cycle, what);
  endfunction

  // PER-NODE ACCESS
  task automatic apb_write(input int n, input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    if (n == 0) u_node0.u_apb.write(addr, data, expect_error);
    else u_node1.u_apb.write(addr, data, expect_error);
  endtask

  task automatic apb_read(input int n, input logic [15:0] addr, output logic [31:0] data);
    if (n == 0) u_node0.u_apb.read(addr, data);
    else u_node1.u_apb.read(addr, data);
  endtask

  function automatic void push_command(input int n, input logic [1:0] qid,
                                       input ck_cmd_desc_t desc);
    if (n == 0) u_node0.u_cmd.push(qid, desc);
    else u_node1.u_cmd.push(qid, desc);
  endfunction

  function automatic int unsigned commands_waiting(input int n);
    return n == 0 ? u_node0.u_cmd.waiting.size() : u_node1.u_cmd.waiting.size();
  endfunction

  function automatic void add_read_error(input int n, input longint unsigned low,
                                         input longint unsigned high, input logic [1:0] resp,
                                         input int uses);
    if (n == 0) u_node0.u_mem.add_read_error(low, high, resp, uses);
    else u_node1.u_mem.add_read_error(low, high, resp, uses);
    model.add_read_error(n, low, high);
  endfunction

  function automatic void set_host_backpressure(
      input int n, input int unsigned mem_ready, input int unsigned mem_valid,
      input int unsigned read_latency, input int unsigned write_latency, input bit reorder,
      input int unsigned cmd_valid, input int unsigned cpl_ready);
    if (n == 0) begin
      u_node0.u_mem.set_backpressure(mem_ready, mem_valid);
      u_node0.u_mem.set_latency(read_latency, write_latency);
      u_node0.u_mem.out_of_order  = reorder;
      u_node0.u_cmd.valid_percent = cmd_valid;
      u_node0.u_cmd.ready_percent = cpl_ready;
    end else begin
      u_node1.u_mem.set_backpressure(mem_ready, mem_valid);
      u_node1.u_mem.set_latency(read_latency, write_latency);
      u_node1.u_mem.out_of_order  = reorder;
      u_node1.u_cmd.valid_percent = cmd_valid;
      u_node1.u_cmd.ready_percent = cpl_ready;
    end
  endfunction

  // CONFIGURATION
  function automatic ck_route_cfg_t route_cfg(input int n);
    ck_route_cfg_t rc;
    rc = '0;
    rc.here.x = ck_coord_t'(n);
    rc.ring[0] = RING_W'(2);
    rc.ring[1] = RING_W'(1);
    rc.ring[2] = RING_W'(1);
    rc.dateline = '0;  // every dimension-order hop of a ring of two crosses at D = 0
    return rc;
  endfunction

  function automatic int peer_of(input int n, input int conn);
    return conn == self_conn ? n : 1 - n;
  endfunction

  function automatic bit conn_used(input int conn);
    return conn < int'(num_conns) || (conn == self_conn && loopback);
  endfunction

  task automatic program_conn(input int n, input int conn, input logic [GEN_W-1:0] gen);
    int peer;
    peer = peer_of(n, conn);
    apb_write(n, REG_SCONN_DST + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
    apb_write(n, REG_SCONN_CFG + 16'(8 * conn), {12'd0, gen, 3'd0, 5'(window), 2'd0, 6'(conn)});
    apb_write(n, REG_RCONN_SRC + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
    apb_write(n, REG_RCONN_CFG + 16'(8 * conn), {18'd0, 6'(conn), 4'd0, gen});
    model.set_sconn(n, conn, peer, conn, gen);
    model.set_rconn(n, conn, peer, conn, gen);
    begin
      if (n == 0) begin
        u_node0.u_apb.read_check(REG_SCONN_DST + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
        u_node0.u_apb.read_check(REG_SCONN_CFG + 16'(8 * conn), {
                                 12'd0, gen, 3'd0, 5'(window), 2'd0, 6'(conn)});
      end else begin
        u_node1.u_apb.read_check(REG_SCONN_DST + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
        u_node1.u_apb.read_check(REG_SCONN_CFG + 16'(8 * conn), {
                                 12'd0, gen, 3'd0, 5'(window), 2'd0, 6'(conn)});
      end
    end
  endtask

  task automatic program_node(input int n, input logic [GEN_W-1:0] gen);
    logic [31:0] id;
    apb_read(n, REG_ID, id);
    if (id[31:16] !== ID_BLOCK) fail($sformatf("node %0d ID reads %h", n, id));
    apb_write(n, REG_NODE, 32'(n));
    apb_write(n, REG_RING, 32'h0001_0102);
    apb_write(n, REG_DATELINE, 32'h0);
    apb_write(n, REG_MODE, 32'h0);
    apb_write(n, REG_MSG_TIMEOUT, 32'(msg_timeout));
    model.set_node(n, route_cfg(n));
    for (int conn = 0; conn < REF_CONNS; conn++) begin
      if (conn_used(conn)) program_conn(n, conn, gen);
    end
    apb_write(n, REG_LINK_ENABLE, 32'h3);
  endtask

  task automatic wait_links_up(input int n);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      repeat (20) @(posedge clk);
      apb_read(n, REG_LINK_STATUS, status);
      if (cycle - start > 40000) begin
        fail($sformatf("node %0d links not up, LINK_STATUS %h", n, status));
        finish_test();
      end
    end while (status[1:0] != 2'(LINK_UP) || status[4:3] != 2'(LINK_UP));
  endtask

  task automatic program_nodes(input logic [GEN_W-1:0] gen);
    fork
      program_node(0, gen);
      program_node(1, gen);
    join
  endtask

  task automatic wait_all_links_up();
    fork
      wait_links_up(0);
      wait_links_up(1);
    join
  endtask

  // Software reset of one connection at node n, with a new generation.
  task automatic reset_conn(input int n, input int conn, input logic [GEN_W-1:0] gen);
    int peer;
    peer = peer_of(n, conn);
    apb_write(n, REG_SCONN_DST + 16'(8 * conn), 32'(peer));
    apb_write(n, REG_RCONN_SRC + 16'(8 * conn), 32'(peer));
    apb_write(n, REG_SCONN_CFG + 16'(8 * conn), {12'd0, gen, 3'd0, 5'(window), 2'd0, 6'(conn)});
    apb_write(n, REG_RCONN_CFG + 16'(8 * conn), {18'd0, 6'(conn), 4'd0, gen});
    apb_write(n, REG_SCONN_RESET, 32'(conn));
    apb_write(n, REG_RCONN_RESET, 32'(conn));
    model.reset_sconn(n, conn);
    model.set_sconn(n, conn, peer, conn, gen);
    model.set_rconn(n, conn, peer, conn, gen);
    apb_write(n, REG_SCONN_DST + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
    apb_write(n, REG_RCONN_SRC + 16'(8 * conn), 32'h8000_0000 | 32'(peer));
  endtask

  // Resets change by nonblocking assignment, so every model samples the old value at that edge.
  task automatic reset_all(input int cycles);
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (cycles) @(posedge clk);
    tb_rst_n   <= 1'b1;
    node_rst_n <= '1;
  endtask

  task automatic bring_up();
    reset_all(20);
    program_nodes(generation);
    wait_all_links_up();
  endtask

  // MESSAGES
  // Buffers are never reused, so every written byte names its message.
  function automatic longint unsigned allocate(ref longint unsigned next, input int unsigned bytes,
                                               input bit skew);
    longint unsigned base;
    base = next;
    if (skew) base += 32 * $urandom_range(127, 0);
    next = base + ((bytes + 31) / 32) * 32 + 32;
    return base;
  endfunction

  function automatic ck_ref_msg send(input int n, input int conn, input int unsigned bytes,
                                     input longint unsigned local_addr = 0,
                                     input longint unsigned remote_addr = 0);
    ck_cmd_desc_t desc;
    ck_ref_msg    m;
    int           peer;
    peer = peer_of(n, conn);
    desc = '0;
    desc.opcode = OP_PUT;
    desc.conn = CONN_W'(conn);
    desc.length = MSG_LEN_W'(bytes);
    desc.local_addr = ADDR_W'(local_addr != 0 ? local_addr : allocate(next_source[n], bytes, 1));
    desc.remote_addr =
        ADDR_W'(remote_addr != 0 ? remote_addr : allocate(next_dest[peer], bytes, 1));
    desc.tag = TAG_W'(next_tag[n]++);
    desc.imm = {8'(n + 1), 24'(next_imm++)};
    m = model.add_message(n, 2'(conn % 4), desc);
    push_command(n, 2'(conn % 4), desc);
    return m;
  endfunction

  // A command the model expects to be refused. Its buffers are not reserved.
  function automatic ck_ref_msg send_raw(input int n, input ck_cmd_desc_t desc);
    ck_ref_msg m;
    desc.tag = TAG_W'(next_tag[n]++);
    desc.imm = {8'(n + 1), 24'(next_imm++)};
    m = model.add_message(n, 2'(desc.conn % 4), desc);
    push_command(n, 2'(desc.conn % 4), desc);
    return m;
  endfunction

  function automatic int unsigned outstanding(input int n, input int conn);
    int unsigned count;
    count = 0;
    foreach (model.messages[k]) begin
      ck_ref_msg m;
      m = model.messages[k];
      if (m.src == n && m.sconn == conn && !m.bad && !m.send_done && !m.free) count++;
    end
    return count;
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 30) return $urandom_range(32, 1);
    if (pick < 60) return $urandom_range(256, 33);
    if (pick < 90 || max_bytes <= 2048) return $urandom_range(2048, 257);
    return $urandom_range(max_bytes, 2049);
  endfunction

  // Random messages from node n until count is reached or pushing stops. Software keeps each
  // connection within its window, so every accepted command is issued at once.
  task automatic traffic(input int n, input int unsigned count, input bit self_only);
    int unsigned sent;
    sent = 0;
    while (sent < count && pushing[n] && total_errors() <= 100) begin
      int conn;
      bit blocked;
      if (self_only || (loopback && $urandom_range(7, 0) == 0)) conn = self_conn;
      else conn = $urandom_range(num_conns - 1, 0);
      blocked = !sending_to[n][peer_of(n, conn)] || outstanding(n, conn) >= window;
      if (blocked || commands_waiting(n) > 8) begin
        @(posedge clk);
        continue;
      end
      void'(send(n, conn, random_length()));
      sent++;
      repeat ($urandom_range(backpressure ? 40 : 10, 0)) @(posedge clk);
    end
  endtask

  task automatic traffic_both(input int unsigned count, input bit self_only);
    fork
      traffic(0, count, self_only);
      traffic(1, count, self_only);
    join
  endtask

  function automatic int unsigned total_errors();
    return errors + model.errors + u_node0.errors + u_node1.errors + u_node0.u_mem.errors +
        u_node1.u_mem.errors + u_node0.u_apb.errors + u_node1.u_apb.errors +
        u_node0.u_cmd.errors + u_node1.u_cmd.errors;
  endfunction

  task automatic wait_finished(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (model.count_finished() != model.messages.size()) begin
      repeat (50) @(posedge clk);
      if (total_errors() > 100) begin
        fail("stopped early after too many errors");
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%0d of %0d messages unfinished after %0d cycles",
             model.messages.size() - model.count_finished(),
             model.messages.size(),
             limit
             ));
        break;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  function automatic void report_counts();
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) begin
        if (monitors[n][l] == null) continue;
        $display("node %0d link %0d: %0d headers, %0d sequenced, %0d control, %0d duplicate words",
                 n, l, monitors[n][l].headers, monitors[n][l].sequenced_words,
                 monitors[n][l].control_words, monitors[n][l].duplicate_words);
      end
    end
    if (model != null) begin
      $display("messages %0d, finished %0d, NACKs %0d, sequence gaps %0d, model errors %0d",
               model.messages.size(), model.count_finished(), model.nack_count,
               model.seq_gap_count, model.errors);
    end
  endfunction

  task automatic finish_test();
    int unsigned total;
    model.final_check();
    u_node0.check_memory();
    u_node1.check_memory();
    report_counts();
    total = total_errors();
    $display("test %s: %0d errors in %0d cycles", test, total, cycle);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
    forever @(posedge clk);
  endtask

  task automatic check_counter(input int n, input int unsigned index, input int unsigned low,
                               input int unsigned high, input string what);
    logic [31:0] value;
    apb_read(n, REG_NI_CNT + 16'(4 * index), value);
    $display("node %0d %s counter: %0d", n, what, value);
    if (value < low || value > high) begin
      fail($sformatf("node %0d %s counter %0d, expected %0d to %0d", n, what, value, low, high));
    end
  endtask

  // A refused command offered in reset must complete at once.
  task automatic refused_in_reset(input int n);
    ck_cmd_desc_t desc;
    desc = '0;
    desc.opcode = OP_PUT;
    desc.conn = CONN_W'(SPARE_CONN);
    desc.length = MSG_LEN_W'(32);
    desc.local_addr = ADDR_W'(48'h7000_0000);
    desc.remote_addr = ADDR_W'(48'h7000_0000);
    offer_command(n, desc);
  endtask

  // Accesses offered on node n while it is in reset and held into the first cycles after: a
  // register read and a command on a connection that is never enabled. Neither may complete
  // before the release, and both must complete normally after it.
  task automatic offer_in_reset(input int n);
    refused_in_reset(n);
    fork
      begin
        logic [31:0] id;
        apb_read(n, REG_ID, id);
        if (id[31:16] !== ID_BLOCK)
          fail($sformatf("node %0d first read after reset gives %h", n, id));
        if (cycle - release_cycle[n] > RELEASE_LIMIT) begin
          fail($sformatf(
               "node %0d register read held %0d cycles after reset release",
               n,
               cycle - release_cycle[n]
               ));
        end
      end
    join_none
  endtask

  // The command port of node n is watched from the offer until the offered command is taken.
  // A command that the port showed when the reset came stays shown across it and is taken
  // first, so the offered command is shown only after that one.
  task automatic watch_offer(input int n, input logic [TAG_W-1:0] tag);
    ck_cmd_req_t request;
    ck_cmd_rsp_t response;
    held_taken[n] = 0;
    offer_seen[n] = 0;
    forever begin
      @(posedge clk);
      request  = n == 0 ? u_node0.cmd_req : u_node1.cmd_req;
      response = n == 0 ? u_node0.cmd_rsp : u_node1.cmd_rsp;
      if (request.valid !== 1'b1) continue;
      if (request.desc.tag != tag) begin
        if (response.ready === 1'b1) held_taken[n] = cycle;
        continue;
      end
      if (offer_seen[n] == 0) offer_seen[n] = cycle;
      if (response.ready === 1'b1) break;
    end
  endtask

  task automatic offer_command(input int n, input ck_cmd_desc_t desc);
    first_command[n] = send_raw(n, desc);
    fork
      watch_offer(n, first_command[n].desc.tag);
    join_none
  endtask

  // The internal release comes three edges after rst_n rises, and the command shown then must be
  // taken in the cycle after it. Where that is a command held from before the reset, the offered
  // command behind it must be taken by the same edge or at the first edge that samples it.
  function automatic void check_first_command(input int n);
    ck_ref_msg       m;
    longint unsigned limit;
    m = first_command[n];
    limit = release_cycle[n] + RELEASE_LIMIT;
    if (held_taken[n] != 0) begin
      $display("node %0d command held across the reset taken %0d cycles after the release, the offered one shown %0d cycles after it",
               n, held_taken[n] - release_cycle[n], offer_seen[n] - release_cycle[n]);
      if (held_taken[n] > limit) begin
        fail($sformatf("node %0d command held across reset taken %0d cycles after the release", n,
                       held_taken[n] - release_cycle[n]));
      end
      if (offer_seen[n] > limit) limit = offer_seen[n];
    end
    if (!m.accepted) fail($sformatf("node %0d command offered in reset never taken", n));
    else if (m.accept_cycle > limit) begin
      fail($sformatf(
           "node %0d command offered in reset taken %0d cycles after the release",
           n,
           m.accept_cycle - release_cycle[n]
           ));
    end
  endfunction

  // TESTS
  task automatic test_single();
    ck_ref_msg m[NUM_NODES];
    // Buffers placed so that packets straddle 4 KB pages at both ends.
    for (int n = 0; n < NUM_NODES; n++) begin
      m[n] = send(
          n,
          0,
          message_bytes,
          48'h0001_0000_0F40 + 48'(n) * 48'h10_0000,
          48'h0008_0000_07E0 + 48'(1 - n) * 48'h10_0000
      );
    end
    wait_finished(100000);
  endtask

  task automatic test_traffic();
    traffic_both(num_messages, 0);
    wait_finished(150000);
  endtask

  task automatic test_latency();
    ck_ref_msg       m;
    longint unsigned worst;
    worst = 0;
    foreach (message_bytes_list[k]) begin
      repeat (300) @(posedge clk);
      m = send(0, 0, message_bytes_list[k]);
      wait_finished(20000);
      if (m.first_header_cycle == 0) begin
        fail("no header seen for the latency message");
      end else begin
        $display("command-to-first-flit latency, %0d bytes: %0d cycles", message_bytes_list[k],
                 m.first_header_cycle - m.accept_cycle);
        if (m.first_header_cycle - m.accept_cycle > worst)
          worst = m.first_header_cycle - m.accept_cycle;
      end
    end
    $display("command-to-first-flit latency: %0d cycles (limit %0d)", worst, LATENCY_LIMIT);
    if (worst > LATENCY_LIMIT) fail($sformatf("latency %0d above %0d", worst, LATENCY_LIMIT));
  endtask

  task automatic test_bad_command();
    ck_cmd_desc_t desc;
    ck_ref_msg    good;
    model.bad_cmd_bound = 20;
    repeat (100) @(posedge clk);
    for (int k = 0; k < 5; k++) begin
      desc = '0;
      desc.opcode = OP_PUT;
      desc.conn = CONN_W'(k == 4 ? SPARE_CONN : 0);
      desc.length = MSG_LEN_W'(64);
      desc.local_addr = ADDR_W'(48'h0002_0000_0000);
      desc.remote_addr = ADDR_W'(48'h0009_0000_0000);
      case (k)
        0:       desc.local_addr[3:0] = 4'h8;  // misaligned source
        1:       desc.remote_addr[4:0] = 5'h10;  // misaligned destination
        2:       desc.length = MSG_LEN_W'(MAX_MSG_BYTES + 32);  // oversized
        3:       desc.length = '0;
        default: ;  // disabled connection
      endcase
      void'(send_raw(0, desc));
      repeat (30) @(posedge clk);
    end
    good = send(0, 0, 64);
    wait_finished(20000);
    check_counter(0, NI_CMD_ERROR, 5, 5, "cmd_error");
  endtask

  task automatic test_read_error(input bit whole_packet);
    ck_ref_msg       bad;
    longint unsigned source;
    int unsigned     bytes;
    bytes  = whole_packet ? 2048 : 1024;
    source = allocate(next_source[0], bytes, 0);
    if (whole_packet) begin
      add_read_error(0, source + 512, source + 768, AXI_RESP_DECERR, -1);
    end else begin
      // Beat 3 of packet 1 fails, after its header is on the link because R is slow.
      add_read_error(0, source + 256 + 96, source + 256 + 128, AXI_RESP_SLVERR, 1);
      u_node0.u_mem.set_backpressure(100, 25);
    end
    bad = send(0, 0, bytes, source);
    for (int k = 0; k < 3; k++) void'(send(0, 0, $urandom_range(600, 1)));
    void'(send(1, 0, 300));
    wait_finished(100000);
    check_counter(0, NI_READ_ERROR, 1, whole_packet ? 8 : 1, "read_error");
  endtask

  task automatic test_nack();
    logic [31:0] nacks;
    u_node1.u_cmd.hold_ready_low = 1;
    // The sender's windows stay full while the receiver's completions are held, so the hold is
    // released beside the send loop once the receiver has refused a message.
    fork
      for (int round = 0; round < int'(window); round++) begin
        for (int conn = 0; conn < int'(num_conns); conn++) begin
          ck_ref_msg m;
          while (commands_waiting(0) > 4) @(posedge clk);
          m = send(0, conn, 32);
          m.nack_ok = 1;
        end
      end
      begin
        do begin
          repeat (500) @(posedge clk);
          apb_read(1, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks);
        end while (nacks == 0 && cycle < 60000);
        repeat (2000) @(posedge clk);
        u_node1.u_cmd.hold_ready_low = 0;
      end
    join
    wait_finished(200000);
    apb_read(1, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks);
    $display("messages refused: %0d by the model, %0d by the nack_sent counter", model.nack_count,
             nacks);
    if (model.nack_count == 0) fail("no message was refused, the tracker never filled");
  endtask

  // Both completion ports are held while the nodes send to each other, so both trackers fill
  // and each node sends NACKs while the other's requests keep arriving on the same host ports.
  // This deadlocked when a request header could wait for response-queue room. Every message must
  // finish once the ports are released, and the NACKs counted must be those the model saw.
  task automatic send_rounds(input int n);
    for (int round = 0; round < int'(window); round++) begin
      for (int conn = 0; conn < int'(num_conns); conn++) begin
        ck_ref_msg m;
        while (commands_waiting(n) > 4) @(posedge clk);
        m = send(n, conn, 32 * $urandom_range(8, 1));
        m.nack_ok = 1;
      end
    end
  endtask

  task automatic test_nack_both();
    logic [31:0] nacks[NUM_NODES];
    u_node0.u_cmd.hold_ready_low = 1;
    u_node1.u_cmd.hold_ready_low = 1;
    fork
      send_rounds(0);
      send_rounds(1);
      begin
        do begin
          repeat (500) @(posedge clk);
          for (int n = 0; n < NUM_NODES; n++) apb_read(n, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks[n]);
        end while ((nacks[0] == 0 || nacks[1] == 0) && cycle < 60000);
        $display("[%0d] NACKs sent while both completion ports are held: %0d and %0d", cycle,
                 nacks[0], nacks[1]);
        if (nacks[0] == 0 || nacks[1] == 0) fail("a tracker never refused a message");
        repeat (2000) @(posedge clk);
        u_node0.u_cmd.hold_ready_low = 0;
        u_node1.u_cmd.hold_ready_low = 0;
      end
    join
    wait_finished(100000);
    for (int n = 0; n < NUM_NODES; n++) apb_read(n, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks[n]);
    $display("messages refused: %0d by the model, %0d and %0d by the nack_sent counters",
             model.nack_count, nacks[0], nacks[1]);
    if (model.nack_count != nacks[0] + nacks[1])
      fail("the nack_sent counters disagree with the NACKs completed");
  endtask

  // Waits until every command node src accepted for node dst has its send completion.
  task automatic wait_sent_to(input int src, input int dst, input longint unsigned limit);
    longint unsigned start;
    int unsigned open;
    start = cycle;
    do begin
      open = 0;
      foreach (model.messages[k]) begin
        ck_ref_msg m;
        m = model.messages[k];
        if (m.src == src && m.dst == dst && !m.bad && m.accepted && !m.send_done) open++;
      end
      if (open != 0) repeat (50) @(posedge clk);
    end while (open != 0 && cycle - start < limit);
    if (open != 0) fail($sformatf("%0d messages of node %0d to node %0d not completed", open, src, dst));
    else $display("[%0d] node %0d has completed every message to node %0d", cycle, src, dst);
  endtask

  // RESET IN FLIGHT
  // The node resets in mid-traffic are placed on the traffic seen on the links between the nodes.
  // After a warm-up counted in headers, the reset comes in the cycle after a header with payload
  // has crossed, while payload words of its packet are still to come and its message is
  // unfinished in the model. Which qualifying header, and how far into its payload, are drawn
  // from the seed. A row whose reset hit no open packet, or no unfinished command of a reset
  // node, fails.
  localparam int unsigned IN_FLIGHT_LIMIT = 20000;  // cycles to find a header to reset on
  localparam logic [31:0] RING_RESET = 32'h0001_0101;  // programmed 32'h0001_0102 by program_node

  // Headers seen on the links between the nodes, both ways, over the whole run
  function automatic longint unsigned link_headers();
    longint unsigned total;
    total = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) total += monitors[n][l].headers;
    end
    return total;
  endfunction

  task automatic warm_up_headers(input longint unsigned count);
    longint unsigned start;
    longint unsigned target;
    start  = cycle;
    target = link_headers() + count;
    while (link_headers() < target && cycle - start < IN_FLIGHT_LIMIT) @(posedge clk);
    $display("[%0d] warm-up of %0d headers on the links took %0d cycles", cycle,
             link_headers() + count - target, cycle - start);
  endtask

  // Commands accepted from or towards the nodes and not finished in the model
  function automatic int unsigned unfinished_of(input logic [NUM_NODES-1:0] nodes);
    int unsigned count;
    count = 0;
    foreach (model.messages[k]) begin
      ck_ref_msg m;
      m = model.messages[k];
      if (m.bad || !m.accepted || model.finished(m)) continue;
      if (nodes[m.src] || nodes[m.dst]) count++;
    end
    return count;
  endfunction

  // The link monitor of node n link l is inside a packet of an unfinished message, with at
  // least words payload words still to come.
  function automatic bit open_packet(input int n, input int l, input int unsigned words);
    ck_ref_link_mon mon;
    mon = monitors[n][l];
    return mon.in_packet && mon.remaining >= int'(words) && mon.msg != null && mon.msg.accepted &&
        !model.finished(mon.msg);
  endfunction

  // While hold is set, write responses stay held in both memories for the next 40 cycles, so
  // bursts are open at the reset.
  function automatic void keep_bursts_open(input bit hold);
    if (!hold) return;
    u_node0.u_mem.hold_write_responses(40);
    u_node1.u_mem.hold_write_responses(40);
  endfunction

  function automatic int unsigned bursts_open(input int n);
    if (n == 0)
      return u_node0.u_mem.read_queue.size() + u_node0.u_mem.aw_queue.size() +
          u_node0.u_mem.b_queue.size();
    return u_node1.u_mem.read_queue.size() + u_node1.u_mem.aw_queue.size() +
        u_node1.u_mem.b_queue.size();
  endfunction

  // Resets the nodes of victims on a packet in flight, as described above, and stops their
  // traffic. Returns 0, after a failure, when no packet to reset on was found.
  task automatic reset_in_flight(input logic [NUM_NODES-1:0] victims, input bit hold_bursts,
                                 output bit done);
    longint unsigned seen[NUM_NODES][2];
    longint unsigned start;
    longint unsigned chosen_header;
    int unsigned     skip;
    int unsigned     extra;
    int unsigned     open_commands;
    int unsigned     open_bursts;
    int              cn;
    int              cl;
    bit              found;
    ck_ref_msg       hit;
    skip  = $urandom_range(3, 0);
    found = 0;
    cn    = 0;
    cl    = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) seen[n][l] = monitors[n][l].headers;
    end
    // Sampled between edges, after the monitors have taken the words of the last edge
    start = cycle;
    while (!found && cycle - start < IN_FLIGHT_LIMIT) begin
      @(negedge clk);
      keep_bursts_open(hold_bursts);
      for (int n = 0; n < NUM_NODES && !found; n++) begin
        for (int l = 0; l < 2 && !found; l++) begin
          if (monitors[n][l].headers == seen[n][l]) continue;
          seen[n][l] = monitors[n][l].headers;
          if (!open_packet(n, l, 2)) continue;
          if (skip != 0) begin
            skip--;
            continue;
          end
          found = 1;
          cn = n;
          cl = l;
        end
      end
    end
    if (!found) begin
      fail($sformatf("no header with payload of an unfinished message crossed between the nodes in %0d cycles",
                     IN_FLIGHT_LIMIT));
      done = 0;
      return;
    end
    chosen_header = monitors[cn][cl].headers;
    hit = monitors[cn][cl].msg;
    // Some payload words pass first, and at least two are still to come before the reset edge
    extra = $urandom_range(monitors[cn][cl].remaining - 2, 0);
    while (extra != 0 && open_packet(cn, cl, 3) && monitors[cn][cl].headers == chosen_header) begin
      int unsigned words_left;
      words_left = monitors[cn][cl].remaining;
      @(negedge clk);
      keep_bursts_open(hold_bursts);
      if (monitors[cn][cl].remaining != words_left) extra--;
    end
    if (monitors[cn][cl].headers != chosen_header || !open_packet(cn, cl, 2))
      fail($sformatf("node %0d link %0d packet of %s closed before the reset", cn, cl, hit.name()));
    open_commands = unfinished_of(victims);
    open_bursts = 0;
    for (int n = 0; n < NUM_NODES; n++) if (victims[n]) open_bursts += bursts_open(n);

    // The reset edge. The monitors and the PHY models still take the word of this edge.
    @(posedge clk);
    model.reset_window = 1;
    // One assignment of the whole vector, because two indexed nonblocking assignments in one
    // time step can lose the first in this simulator.
    node_rst_n <= node_rst_n & ~victims;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (!victims[n]) continue;
      pushing[n] = 0;
      model.node_reset(n);
      if (n == 0) u_node0.u_cmd.flush();
      else u_node1.u_cmd.flush();
    end
    @(negedge clk);
    $display("[%0d] reset of nodes %b on node %0d link %0d, packet of %s (%0d payload words left), %0d commands of the reset nodes unfinished, %0d AXI bursts open there",
             cycle, victims, cn, cl, hit.name(), monitors[cn][cl].remaining, open_commands,
             open_bursts);
    if (monitors[cn][cl].headers != chosen_header || !monitors[cn][cl].in_packet ||
        monitors[cn][cl].remaining == 0)
      fail($sformatf("the reset of nodes %b hit no open packet on node %0d link %0d", victims, cn,
                     cl));
    if (open_commands == 0) fail($sformatf("no command of nodes %b unfinished at their reset", victims));
    if (hold_bursts && open_bursts == 0)
      fail($sformatf("no AXI burst open at nodes %b at their reset", victims));
    done = 1;
  endtask

  // Accesses offered on node n in its reset and taken in the first cycle after the internal
  // release: a command and a register read. Every connection is disabled then, so the command
  // that the port showed through the reset, or else the offered one, is refused, and the model
  // checks its BAD_CMD completion. The read returns the reset value of RING, which was
  // programmed otherwise before the reset. The caller checks the command with
  // check_first_command.
  task automatic offer_first_cycle(input int n);
    // With the completion port always ready, a refused command completes at once (Errors)
    if (!backpressure) model.bad_cmd_bound = 20;
    if (commands_waiting(n) != 0) begin
      ck_ref_msg       held;
      logic [TAG_W-1:0] tag;
      tag  = n == 0 ? u_node0.u_cmd.waiting[0].desc.tag : u_node1.u_cmd.waiting[0].desc.tag;
      held = model.by_tag[int'(tag)|(n<<16)];
      // Queued before the reset, so the model freed it, but it is taken after the release
      held.free = 0;
      held.bad  = 1;
      $display("[%0d] node %0d shows %s through its reset, which must be refused", cycle, n,
               held.name());
    end
    refused_in_reset(n);
    fork
      begin
        logic [31:0] ring;
        apb_read(n, REG_RING, ring);
        if (ring !== RING_RESET)
          fail($sformatf("node %0d first read of RING after reset gives %h, reset value %h", n,
                         ring, RING_RESET));
        if (cycle - release_cycle[n] > RELEASE_LIMIT)
          fail($sformatf("node %0d register read held %0d cycles after reset release", n,
                         cycle - release_cycle[n]));
      end
    join_none
  endtask

  // Node 1 is reset in mid-traffic while node 0 keeps its loopback traffic going. Connections
  // to node 1 are then reset at node 0 with a new generation, and traffic runs again.
  task automatic test_node_reset();
    logic [GEN_W-1:0] next_generation;
    next_generation = generation + 1'b1;
    fork
      traffic(0, 100000, 0);
      traffic(1, 100000, 0);
      begin
        bit done;
        warm_up_headers(300 + $urandom_range(500, 0));

        // Quiesce the command port of node 0 towards node 1, then reset node 1 on a packet
        sending_to[0][1] = 0;
        while (commands_waiting(0) != 0) @(posedge clk);
        reset_in_flight(NUM_NODES'(2'b10), 0, done);
        if (!done) begin
          pushing[0] = 0;
          pushing[1] = 0;
          finish_test();
        end
        repeat (3) @(posedge clk);
        offer_first_cycle(1);
        repeat (30) @(posedge clk);
        node_rst_n <= node_rst_n | NUM_NODES'(2'b10);
        repeat (200) @(posedge clk);
        check_first_command(1);

        // Bring node 1 back and reset the connections that pointed at it. Sequence numbers are
        // taken at issue, so commands that node 0 accepted before the reset must all have been
        // issued, and have timed out, before their connections start again at zero.
        program_node(1, next_generation);
        wait_all_links_up();
        wait_sent_to(0, 1, 60000);
        for (int conn = 0; conn < int'(num_conns); conn++) reset_conn(0, conn, next_generation);
        wait_all_links_up();
        repeat (1500) @(posedge clk);
        model.reset_window = 0;

        // New traffic both ways
        sending_to[0][1] = 1;
        pushing[1] = 1;
        fork
          traffic(1, num_messages, 0);
        join_none
        repeat (8000) @(posedge clk);
        pushing[0] = 0;
        pushing[1] = 0;
      end
    join
    wait_finished(150000);
  endtask

  // POWER
  function automatic logic [1:0] port_state(input logic [31:0] status, input int p);
    return status[4*p+:2];
  endfunction

  // Waits until the links and host ports of both nodes are in low power.
  task automatic wait_all_low(input longint unsigned limit, output bit reached);
    longint unsigned start;
    start = cycle;
    reached = 0;
    while (!reached && cycle - start < limit) begin
      logic [31:0] status[NUM_NODES];
      repeat (50) @(posedge clk);
      reached = 1;
      for (int n = 0; n < NUM_NODES; n++) begin
        apb_read(n, REG_PWR_STATUS, status[n]);
        foreach (idle_ports[k]) begin
          if (port_state(status[n], idle_ports[k]) != 2'(PWR_LOW)) reached = 0;
        end
      end
      if (reached) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          $display("[%0d] node %0d PWR_STATUS %h", cycle, n, status[n]);
        end
      end
    end
    if (!reached) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        logic [31:0] status;
        apb_read(n, REG_PWR_STATUS, status);
        fail($sformatf("node %0d ports not all in low power after %0d idle cycles, PWR_STATUS %h",
                       n, limit, status));
      end
    end
  endtask

  int idle_ports[4] = '{0, 1, 6, 7};

  task automatic check_sleeping_links();
    for (int n = 0; n < NUM_NODES; n++) begin
      logic [31:0] status;
      apb_read(n, REG_LINK_STATUS, status);
      for (int l = 0; l < 2; l++) begin
        if (status[3*l+:2] != 2'(LINK_LOW_POWER))
          fail($sformatf("node %0d link %0d LINK_STATUS state %0d in low power", n, l,
                         status[3*l+:2]));
        if (phy_tx[n][l].lp_req !== 1'b1)
          fail($sformatf("node %0d link %0d lp_req low in low power", n, l));
      end
    end
  endtask

  task automatic write_pwr_idle(input int unsigned cycles);
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, REG_PWR_IDLE, 32'(cycles));
      if (n == 0) u_node0.u_apb.read_check(REG_PWR_IDLE, 32'(cycles));
      else u_node1.u_apb.read_check(REG_PWR_IDLE, 32'(cycles));
    end
  endtask

  // Traffic that stops until every link and host path of both nodes is in low power, then
  // resumes, several times. Every message is checked by the model, exactly once.
  task automatic test_idle_resume();
    longint unsigned latencies[$];
    write_pwr_idle(64);
    for (int round = 0; round < 3; round++) begin
      bit reached;
      ck_ref_msg m;
      traffic_both(num_messages, 0);
      wait_finished(150000);
      wait_all_low(20000, reached);
      if (!reached) break;
      check_sleeping_links();
      repeat (500) @(posedge clk);
      check_sleeping_links();

      // one message wakes the path, its first header on the link gives the wake latency
      m = send(round % 2, 0, 256);
      wait_finished(20000);
      if (m.first_header_cycle == 0) begin
        fail("no header seen for the wake message");
      end else begin
        latencies.push_back(m.first_header_cycle - m.accept_cycle);
        $display("round %0d: command to first flit from low power %0d cycles", round,
                 m.first_header_cycle - m.accept_cycle);
      end
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      foreach (idle_ports[k]) begin
        logic [31:0] entries;
        logic [31:0] wakes;
        logic [31:0] wake_errors;
        apb_read(n, REG_PWR_CNT + 16'(16 * idle_ports[k] + 4 * PWR_CNT_ENTRY), entries);
        apb_read(n, REG_PWR_CNT + 16'(16 * idle_ports[k] + 4 * PWR_CNT_WAKE), wakes);
        apb_read(n, REG_PWR_CNT + 16'(16 * idle_ports[k] + 4 * PWR_CNT_WAKE_ERROR), wake_errors);
        $display("node %0d port %0d: lp_entry %0d, wake %0d, wake_error %0d", n, idle_ports[k],
                 entries, wakes, wake_errors);
        // Ties in a ring of two go + from x = 0 and - from x = 1, so the cable from node 0 X- to
        // node 1 X+ carries nothing, sleeps once and never wakes.
        if (entries < (idle_ports[k] == 1 - n ? 1 : 3))
          fail($sformatf("node %0d port %0d entered low power %0d times, expected %0d", n,
                         idle_ports[k], entries, idle_ports[k] == 1 - n ? 1 : 3));
        if (wake_errors != 0) fail($sformatf("node %0d port %0d counted wake errors", n,
                                             idle_ports[k]));
      end
    end
  endtask

  // With PWR_IDLE zero nothing sleeps. Once enabled everything sleeps, and writing zero again
  // wakes every port without traffic.
  task automatic test_power_off();
    bit reached;
    logic [31:0] status;
    traffic_both(num_messages, 0);
    wait_finished(150000);
    repeat (3000) @(posedge clk);
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_read(n, REG_PWR_STATUS, status);
      if (status != 0) fail($sformatf("node %0d PWR_STATUS %h with PWR_IDLE zero", n, status));
      for (int l = 0; l < 2; l++) begin
        if (lp_rises[n][l] != 0) fail($sformatf("node %0d link %0d asked for low power", n, l));
      end
    end
    write_pwr_idle(16);
    wait_all_low(20000, reached);
    write_pwr_idle(0);
    repeat (2000) @(posedge clk);
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_read(n, REG_PWR_STATUS, status);
      if (status != 0) fail($sformatf("node %0d PWR_STATUS %h after PWR_IDLE was cleared", n,
                                      status));
    end
    wait_all_links_up();
    traffic_both(num_messages, 0);
    wait_finished(150000);
  endtask

  // RENDEZVOUS BURST
  // Both nodes issue as many rendezvous messages as they have message entries, all to each
  // other at once and spread over the connections. The RTSs of each side fill the other's host
  // input while its CTSs wait behind them, which deadlocked when a request header could wait
  // for response-queue room. Every message must complete within the bound, with its data and
  // its completions in sequence per connection, and no packet may be refused or dropped.
  function automatic int unsigned burst_length(input int unsigned k);
    case (k % 16)
      0: return eager_max + 1;  // one byte in the last packet
      1: return max_bytes;
      2: return ((eager_max / PACKET_BYTES) + 1) * PACKET_BYTES;
      default: return $urandom_range(max_bytes, eager_max + 1);
    endcase
  endfunction

  function automatic int unsigned open_messages(input int n);
    int unsigned count;
    count = 0;
    foreach (model.messages[k]) begin
      ck_ref_msg m;
      m = model.messages[k];
      if (m.src == n && m.accepted && !m.send_done) count++;
    end
    return count;
  endfunction

  task automatic check_zero_counters(input int n);
    int unsigned zero_counters[9] = '{
        NI_CMD_ERROR, NI_READ_ERROR, NI_TX_TIMEOUT, NI_DROP_PKT, NI_NACK_SENT, NI_WRITE_ERROR,
        NI_SEQ_GAP, NI_RX_TIMEOUT, NI_DATA_DROP
    };
    string names[9] = '{
        "cmd_error", "read_error", "tx_timeout", "drop_pkt", "nack_sent", "write_error",
        "seq_gap", "rx_timeout", "data_drop"
    };
    foreach (zero_counters[k]) check_counter(n, zero_counters[k], 0, 0, names[k]);
    check_counter(n, NI_CTS_DROP, 0, 0, "cts_drop");
  endtask

  task automatic test_rts_burst();
    longint unsigned start;
    int unsigned     peak[NUM_NODES];
    int unsigned     per_node;
    per_node = num_messages;
    if (num_conns * window < per_node)
      fail($sformatf("%0d connections with window %0d cannot hold %0d messages at once",
                     num_conns, window, per_node));
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, REG_MODE, 32'h1);
      apb_write(n, REG_EAGER_MAX, 32'(eager_max));
      if (n == 0) u_node0.u_apb.read_check(REG_EAGER_MAX, 32'(eager_max));
      else u_node1.u_apb.read_check(REG_EAGER_MAX, 32'(eager_max));
      model.set_mode(n, 1, eager_max);
      peak[n] = 0;
    end
    repeat (20) @(posedge clk);

    for (int k = 0; k < int'(per_node); k++) begin
      for (int n = 0; n < NUM_NODES; n++) void'(send(n, k % int'(num_conns), burst_length(k)));
    end
    start = cycle;
    while (model.count_finished() != model.messages.size() && cycle - start < BURST_LIMIT &&
           total_errors() <= 100) begin
      repeat (10) @(posedge clk);
      for (int n = 0; n < NUM_NODES; n++) begin
        if (open_messages(n) > peak[n]) peak[n] = open_messages(n);
      end
    end
    if (model.count_finished() != model.messages.size()) begin
      fail($sformatf("%0d of %0d rendezvous messages unfinished after %0d cycles",
                     model.messages.size() - model.count_finished(), model.messages.size(),
                     cycle - start));
    end else begin
      $display("rendezvous burst of %0d messages each way finished in %0d cycles",
               per_node, cycle - start);
    end
    repeat (200) @(posedge clk);

    for (int n = 0; n < NUM_NODES; n++) begin
      int unsigned rendezvous;
      rendezvous = 0;
      foreach (model.messages[k]) begin
        if (model.messages[k].src == n && model.messages[k].rendezvous) rendezvous++;
      end
      $display("node %0d: %0d rendezvous messages, at most %0d open at once", n, rendezvous,
               peak[n]);
      if (rendezvous != per_node)
        fail($sformatf("node %0d sent %0d of its %0d messages by rendezvous", n, rendezvous,
                       per_node));
      if (peak[n] < per_node / 2)
        fail($sformatf("node %0d had at most %0d messages open at once", n, peak[n]));
      check_counter(n, NI_RTS_RECEIVED, per_node, per_node, "rts_received");
      check_zero_counters(n);
      for (int l = 0; l < 2; l++) begin
        for (int c = 0; c <= LINK_CNT_LOST_PACKET; c++) begin
          logic [31:0] value;
          if (c == 5) continue;  // partner_reset counts the bring-up of the partner
          apb_read(n, REG_LINK_CNT + 16'(32 * l + 4 * c), value);
          if (value != 0)
            fail($sformatf("node %0d link %0d counter %0d reads %0d", n, l, c, value));
        end
      end
    end
  endtask

  // EARLY CONNECTION RESET
  // Register writes offered on node n from its reset onwards: a receive connection reset, then
  // the node's coordinates, its ring sizes and its loopback connection pair, back to back. The first write must
  // complete within RELEASE_LIMIT edges of the release and every later one without a wait state.
  // A loopback message is offered as soon as its connection is enabled, so that its packet
  // reaches the receiver as early as the ports allow.
  task automatic early_loopback(input int n, output ck_ref_msg m);
    logic [15:0]     addresses[7];
    logic [31:0]     values   [7];
    longint unsigned started;
    addresses = '{
        REG_RCONN_RESET,
        REG_NODE,
        REG_RING,
        REG_RCONN_CFG + 16'(8 * self_conn),
        REG_RCONN_SRC + 16'(8 * self_conn),
        REG_SCONN_CFG + 16'(8 * self_conn),
        REG_SCONN_DST + 16'(8 * self_conn)
    };
    values = '{
        32'(self_conn),
        32'(n),
        32'h0001_0102,
        {18'd0, 6'(self_conn), 8'd0},
        32'h8000_0000 | 32'(n),
        {19'd0, 5'(window), 2'd0, 6'(self_conn)},
        32'h8000_0000 | 32'(n)
    };
    foreach (addresses[k]) begin
      started = cycle;
      apb_write(n, addresses[k], values[k]);
      if (k == 0 && cycle - release_cycle[n] > RELEASE_LIMIT) begin
        fail($sformatf("node %0d connection reset offered in reset took %0d cycles after the release",
                       n, cycle - release_cycle[n]));
      end
      // Two edges per access, and one more where the host starts in the edge of the last release
      if (k != 0 && cycle - started > 3) begin
        fail($sformatf("node %0d write %h took %0d cycles", n, addresses[k], cycle - started));
      end
    end
    model.set_node(n, route_cfg(n));
    model.set_sconn(n, self_conn, n, self_conn, '0);
    model.set_rconn(n, self_conn, n, self_conn, '0);
    m = send(n, self_conn, 64);
    $display("[%0d] node %0d loopback message offered %0d cycles after the release", cycle, n,
             cycle - release_cycle[n]);
  endtask

  // The quickest loopback on node 0, whose coordinates and rings of one at their reset values
  // keep the destination local: the send connection is enabled by two writes offered from reset
  // onwards, the message follows at once, and the receive connection is enabled while its packet
  // is on its way, ahead of the receiver's check.
  task automatic fastest_loopback(output ck_ref_msg m);
    logic [15:0] addresses[5];
    logic [31:0] values   [5];
    addresses = '{
        REG_SCONN_CFG + 16'(8 * self_conn),
        REG_SCONN_DST + 16'(8 * self_conn),
        REG_RCONN_CFG + 16'(8 * self_conn),
        REG_RCONN_SRC + 16'(8 * self_conn),
        REG_RCONN_RESET
    };
    values = '{
        {19'd0, 5'(window), 2'd0, 6'(self_conn)},
        32'h8000_0000,
        {18'd0, 6'(self_conn), 8'd0},
        32'h8000_0000,
        32'(SPARE_CONN)
    };
    model.set_node(0, route_cfg(0));
    foreach (addresses[k]) begin
      apb_write(0, addresses[k], values[k]);
      if (k == 1) begin
        model.set_sconn(0, self_conn, 0, self_conn, '0);
        model.set_rconn(0, self_conn, 0, self_conn, '0);
        m = send(0, self_conn, 64);
        $display("[%0d] node 0 loopback message offered %0d cycles after the release", cycle,
                 cycle - release_cycle[0]);
      end
    end
  endtask

  // Node 1 back after its reset alone, with a new generation, and one message each way
  task automatic rejoin_node1(input int unsigned bytes);
    program_node(1, generation + 1'b1);
    reset_conn(0, 0, generation + 1'b1);
    wait_all_links_up();
    repeat (500) @(posedge clk);
    model.reset_window = 0;
    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, bytes));
    wait_finished(20000);
  endtask

  task automatic test_first_conn_reset();
    ck_ref_msg early[NUM_NODES];
    model.bad_cmd_bound = 20;
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (5) @(posedge clk);
    for (int n = 0; n < NUM_NODES; n++) refused_in_reset(n);
    fork
      fastest_loopback(early[0]);
      early_loopback(1, early[1]);
      begin
        repeat (15) @(posedge clk);
        tb_rst_n   <= 1'b1;
        node_rst_n <= '1;
      end
    join
    wait_finished(20000);
    check_first_command(0);
    check_first_command(1);

    // Traffic between the nodes, then node 1 alone
    program_nodes(generation);
    wait_all_links_up();
    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, 300));
    wait_finished(20000);

    model.reset_window = 1;
    node_rst_n[1] <= 1'b0;
    model.node_reset(1);
    u_node1.u_cmd.flush();
    repeat (3) @(posedge clk);
    refused_in_reset(1);
    fork
      early_loopback(1, early[1]);
      begin
        repeat (20) @(posedge clk);
        node_rst_n[1] <= 1'b1;
      end
    join
    wait_finished(20000);
    check_first_command(1);
    rejoin_node1(300);
  endtask

  // Accesses in the first cycles after the reset of both nodes, then after node 1 alone.
  task automatic test_first_cycle();
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (5) @(posedge clk);
    offer_in_reset(0);
    offer_in_reset(1);
    repeat (15) @(posedge clk);
    tb_rst_n   <= 1'b1;
    node_rst_n <= '1;
    repeat (100) @(posedge clk);
    program_nodes(generation);
    wait_all_links_up();
    for (int n = 0; n < NUM_NODES; n++) void'(send(n, 0, 100));
    wait_finished(20000);
    check_first_command(0);
    check_first_command(1);

    model.reset_window = 1;
    node_rst_n[1] <= 1'b0;
    model.node_reset(1);
    repeat (3) @(posedge clk);
    offer_in_reset(1);
    repeat (20) @(posedge clk);
    node_rst_n[1] <= 1'b1;
    repeat (100) @(posedge clk);
    rejoin_node1(100);
    check_first_command(1);
  endtask

`include "dv/top/ck_top_power_tests.svh"
`include "dv/top/ck_top_conn_reset_tests.svh"
`include "dv/top/ck_top_host_tests.svh"
`include "dv/top/ck_top_link_tests.svh"
`include "dv/top/ck_top_resp_tests.svh"

  // REGISTER ACCESS IN THE FIRST CYCLE
  // One access per row of the register map, offered on both nodes while they are in reset, with
  // a reset of both before each row. Arrays take a random entry and the last row is unmapped.
  localparam int unsigned REG_ROWS = 24;
  localparam logic [15:0] ROW_BASE[REG_ROWS] = '{
      16'h000, 16'h004, 16'h008, 16'h00C, 16'h010, 16'h014, 16'h018, 16'h01C, 16'h020, 16'h024,
      16'h028, 16'h030, 16'h034, 16'h040, 16'h044, 16'h100, 16'h104, 16'h300, 16'h304, 16'h800,
      16'hA00, 16'hB00, 16'hC00, 16'h02C
  };
  localparam logic [31:0] ROW_RESET[REG_ROWS] = '{
      ID_VALUE, 32'h0, 32'h0001_0101, 32'h0, 32'h0, 32'd4096, 32'h0, 32'h0, 32'h0, 32'h0,
      32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
      32'h0, 32'h0, 32'h0, 32'h0
  };

  function automatic logic [15:0] row_address(input int unsigned row);
    case (ROW_BASE[row])
      16'h100, 16'h104, 16'h300, 16'h304: return ROW_BASE[row] + 16'(8 * $urandom_range(63));
      16'h800: return ROW_BASE[row] + 16'(4 * $urandom_range(47));
      16'hA00, 16'hC00:
      return ROW_BASE[row] + 16'(16 * $urandom_range(7) + 4 * $urandom_range(2));
      16'hB00: return ROW_BASE[row] + 16'(4 * $urandom_range(12));
      default: return ROW_BASE[row];
    endcase
  endfunction

  task automatic first_access(input int n, input int unsigned row);
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic        slverr;
    bit          write_only;
    bit          unmapped;
    addr = row_address(row);
    write_only = ROW_BASE[row] inside {REG_SCONN_RESET, REG_RCONN_RESET};
    unmapped = row == REG_ROWS - 1;
    if (n == 0) u_node0.u_apb.access(write_only, addr, '0, 4'hF, data, slverr);
    else u_node1.u_apb.access(write_only, addr, '0, 4'hF, data, slverr);
    if (slverr !== unmapped) begin
      fail($sformatf("node %0d first access at %h: PSLVERR %b", n, addr, slverr));
    end
    mask = ROW_BASE[row] == REG_ID ? ID_BLOCK_MASK : '1;
    if (!write_only && (data & mask) !== (ROW_RESET[row] & mask)) begin
      fail($sformatf("node %0d first read at %h gives %h, reset value %h", n, addr, data,
                     ROW_RESET[row]));
    end
    if (cycle - release_cycle[n] > RELEASE_LIMIT) begin
      fail($sformatf("node %0d access at %h held %0d cycles after reset release", n, addr,
                     cycle - release_cycle[n]));
    end
  endtask

  task automatic test_first_cycle_regs();
    for (int unsigned row = 0; row < REG_ROWS; row++) begin
      tb_rst_n   <= 1'b0;
      node_rst_n <= '0;
      repeat (5) @(posedge clk);
      fork
        first_access(0, row);
        first_access(1, row);
        begin
          repeat (10) @(posedge clk);
          tb_rst_n   <= 1'b1;
          node_rst_n <= '1;
        end
      join
      repeat (5) @(posedge clk);
    end
  endtask

  // MAIN
  initial begin
    // Drive the resets high first, so that their fall is an edge for the asynchronous reset.
    tb_rst_n   = 1'b1;
    node_rst_n = '1;
    #1;
    tb_rst_n   = 1'b0;
    node_rst_n = '0;
    cycle      = 0;
    errors     = 0;
    next_imm   = 1;
    generation = 4'd1;
    if (!$value$plusargs("test=%s", test)) test = "single";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("conns=%d", num_conns)) num_conns = 1;
    if (!$value$plusargs("window=%d", window)) window = 8;
    if (!$value$plusargs("messages=%d", num_messages)) num_messages = 40;
    if (!$value$plusargs("bytes=%d", message_bytes)) message_bytes = 32;
    if (!$value$plusargs("max_bytes=%d", max_bytes)) max_bytes = 8192;
    if (!$value$plusargs("timeout=%d", msg_timeout)) msg_timeout = 0;
    if (!$value$plusargs("eager_max=%d", eager_max)) eager_max = 256;
    if (!$value$plusargs("self_conn=%d", self_conn)) self_conn = 63;
    if (!$value$plusargs("phy_latency=%d", phy_latency)) phy_latency = 10;
    if (!$value$plusargs("error_one_in=%d", error_one_in)) error_one_in = 0;
    if (!$value$plusargs("credit_hit_one_in=%d", credit_hit_one_in)) credit_hit_one_in = 0;
    if (!$value$plusargs("replay_hit_one_in=%d", replay_hit_one_in)) replay_hit_one_in = 0;
    if (!$value$plusargs("wake_delay=%d", phy_wake_delay)) phy_wake_delay = 20;
    if (!$value$plusargs("pwr_idle=%d", pwr_idle)) pwr_idle = 64;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 3;
    if (!$value$plusargs("wake_rounds=%d", wake_rounds)) wake_rounds = 3;
    rendezvous = $test$plusargs("rendezvous");
    loopback = $test$plusargs("loopback");
    backpressure = $test$plusargs("backpressure");
    void'($urandom(seed));
    $display("test %s seed %0d", test, seed);

    model = new(NUM_NODES);
    u_node0.model = model;
    u_node1.model = model;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int l = 0; l < 2; l++) monitors[n][l] = new(n, l, model);
      next_source[n] = 48'h0001_0000_0000 + 48'(n) * 48'h0000_1000_0000;
      next_dest[n] = 48'h0008_0000_0000 + 48'(n) * 48'h0000_1000_0000;
      next_tag[n] = 1;
      pushing[n] = 1;
      for (int p = 0; p < NUM_NODES; p++) sending_to[n][p] = 1;
    end

    if (test == "first_cycle") begin
      test_first_cycle();
      finish_test();
    end

    if (test == "first_cycle_regs") begin
      test_first_cycle_regs();
      finish_test();
    end

    if (test == "id_register") begin
      test_id_register();
      finish_test();
    end

    if (test == "first_conn_reset") begin
      test_first_conn_reset();
      finish_test();
    end

    // Each node alone, through its own router and host ports only
    if (test == "loopback") begin
      reset_all(20);
      program_nodes(generation);
      traffic_both(num_messages, 1);
      wait_finished(200000);
      finish_test();
    end

    if (backpressure) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        set_host_backpressure(n, $urandom_range(90, 50), $urandom_range(90, 40), $urandom_range(
                              30, 1), $urandom_range(30, 1), 1, $urandom_range(90, 40),
                              $urandom_range(90, 30));
      end
    end
    bring_up();
    case (test)
      "single": test_single();
      "traffic": test_traffic();
      "latency": test_latency();
      "bad_cmd": test_bad_command();
      "slverr": test_read_error(0);
      "decerr": test_read_error(1);
      "nack": test_nack();
      "nack_both": test_nack_both();
      "node_reset": test_node_reset();
      "idle_resume": test_idle_resume();
      "power_off": test_power_off();
      "power_gates": test_power_gates();
      "rts_burst": test_rts_burst();
      "rconn_reset_held": test_rconn_reset("held");
      "rconn_reset_after_b": test_rconn_reset("after_b");
      "rconn_reset_arriving": test_rconn_reset("arriving");
      "rconn_reset_drained": test_rconn_reset("arriving_drained");
      "registers": test_registers();
      "interrupts": test_interrupts();
      "write_errors": test_write_errors();
      "read_errors": test_read_errors();
      "cmd_queue_full": test_cmd_queue_full();
      "completion_hold": test_completion_hold();
      "reset_node0": test_reset_in_traffic(0, 0);
      "reset_both": test_reset_in_traffic(1, 1);
      "sconn_reset": test_sconn_reset();
      "reset_low_power": test_reset_low_power();
      "rx_timeout": test_rx_timeout();
      "nack_irq": test_nack_irq();
      "irq_same_edge": test_irq_same_edge();
      "msg_1m": test_msg_1m();
      "reserved_bits": test_reserved_bits();
      "reset_pulse": test_reset_pulse_args();
      "rconn_reset_eager": test_rconn_reset_eager();
      "sconn_reset_queued": test_sconn_reset_queued();
      "sconn_first_cycle", "rconn_first_cycle": test_conn_first_cycle(test);
      "rx_timeout_last_cycle": test_rx_timeout_response(0);
      "rx_timeout_late": test_rx_timeout_response(1);
      "rx_timeout_held": test_rx_timeout_held();
      "link_errors": test_link_errors();
      "link_sync_loss": test_link_sync_loss();
      "link_wake": test_link_wake();
      "wake_error_entry": test_wake_error_entry();
      "wake_error_slow": test_wake_error_slow();
      "link_disable_low": test_link_disable_low();
      "link_disable_entry": test_link_disable_entry();
      "wake_in_entry": test_wake_in_entry();
      "partner_reset": test_partner_reset();
      "partner_fresh": test_partner_fresh();
      "idle_credit": test_idle_credit();
      "quiet_links": test_quiet_links();
      "light_load": test_light_load();
      "disabled_ack": test_disabled_ack();
      "disabled_cts": test_disabled_cts();
      default: fail($sformatf("unknown test %s", test));
    endcase
    finish_test();
  end

endmodule
