  // HOST INTERFACE TESTS
  localparam logic [15:0] IRQ_ENABLE_OFFSET = 16'h028;
  localparam logic [15:0] PORT_CNT_OFFSET = 16'hA00;
  localparam logic [31:0] IRQ_ALL = 32'h0000_1FFF;
  localparam int unsigned IRQ_RETRAIN = 2;
  localparam int unsigned IRQ_CMD_ERROR = 4;
  localparam int unsigned IRQ_READ_ERROR = 5;
  localparam int unsigned IRQ_TX_TIMEOUT = 6;
  localparam int unsigned IRQ_DROP_PKT = 7;
  localparam int unsigned IRQ_WRITE_ERROR = 9;
  localparam int unsigned IRQ_SEQ_GAP = 10;
  localparam int unsigned IRQ_RX_TIMEOUT = 11;
  localparam int unsigned LINK_CNT_RETRAIN = 3;
  localparam int unsigned NI_CNT_ROWS = 13;
  localparam int unsigned QUEUE_COMMANDS = 8;
  localparam int unsigned IRQ_SETTLE = 4;  // cycles for irq to follow a register or event
  localparam int unsigned HOST_TIMEOUT = 500;  // MSG_TIMEOUT of the timeout tests

  // ACCESS HELPERS
  task automatic host_access(input int n, input logic write, input logic [15:0] addr,
                             input logic [31:0] wdata, input logic [3:0] strb,
                             output logic [31:0] rdata, output logic slverr);
    if (n == 0) u_node0.u_apb.access(write, addr, wdata, strb, rdata, slverr);
    else u_node1.u_apb.access(write, addr, wdata, strb, rdata, slverr);
  endtask

  task automatic host_read_check(input int n, input logic [15:0] addr, input logic [31:0] expected,
                                 input string what);
    logic [31:0] value;
    apb_read(n, addr, value);
    if (value !== expected)
      fail($sformatf("node %0d %s at %h reads %h, expected %h", n, what, addr, value, expected));
  endtask

  task automatic host_back_to_back(input int n, input int unsigned count, input logic write[16],
                                   input logic [15:0] addr[16], input logic [31:0] wdata[16],
                                   output logic [31:0] rdata[16], output logic slverr[16]);
    logic [3:0] strb[16];
    foreach (strb[k]) strb[k] = 4'hF;
    if (n == 0) u_node0.u_apb.back_to_back(count, write, addr, wdata, strb, rdata, slverr);
    else u_node1.u_apb.back_to_back(count, write, addr, wdata, strb, rdata, slverr);
  endtask

  function automatic ck_cmd_desc_t host_desc(input int conn, input int unsigned bytes);
    ck_cmd_desc_t desc;
    desc = '0;
    desc.opcode = OP_PUT;
    desc.conn = CONN_W'(conn);
    desc.length = MSG_LEN_W'(bytes);
    desc.local_addr = ADDR_W'(48'h0003_0000_0000);
    desc.remote_addr = ADDR_W'(48'h000A_0000_0000);
    return desc;
  endfunction

  task automatic wait_send_completion(input ck_ref_msg m, input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!m.send_done && cycle - start < limit) @(posedge clk);
    if (!m.send_done) fail($sformatf("%s has no send completion after %0d cycles", m.name(), limit));
  endtask

  // IRQ_STATUS must hold exactly the expected bits, and irq must follow them under IRQ_ENABLE.
  task automatic check_irq(input int n, input logic [31:0] expected, input logic [31:0] enable,
                           input string when);
    logic [31:0] status;
    repeat (IRQ_SETTLE) @(posedge clk);
    apb_read(n, REG_IRQ_STATUS, status);
    if (status !== expected)
      fail($sformatf("node %0d %s: IRQ_STATUS %h, expected %h", n, when, status, expected));
    if (irq[n] !== |(expected & enable))
      fail($sformatf("node %0d %s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", n, when, irq[n],
                     status, enable));
  endtask

  task automatic clear_irq(input int n);
    apb_write(n, REG_IRQ_STATUS, '1);
  endtask

  // REGISTER FIELDS
  // Value with every field of a read-write register drawn within its range.
  function automatic logic [31:0] field_value(input logic [15:0] addr);
    logic [31:0] value;
    value = $urandom();
    case (addr)
      REG_NODE, REG_DATELINE: return value & 32'h001F_1F1F;
      REG_RING: return {10'd0, 6'($urandom_range(32, 1)), 2'd0, 6'($urandom_range(32, 1)), 2'd0,
                        6'($urandom_range(32, 1))};
      REG_MODE: return value & 32'h1;
      REG_EAGER_MAX: return value & 32'h001F_FFFF;
      REG_MSG_TIMEOUT: return value & 32'h00FF_FFFF;
      REG_LINK_ENABLE: return value & 32'h3;  // links without lock stay disabled
      IRQ_ENABLE_OFFSET: return value & IRQ_ALL;
      REG_PWR_IDLE: return value & 32'h0000_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] field_mask(input logic [15:0] addr);
    case (addr)
      REG_NODE, REG_DATELINE: return 32'h001F_1F1F;
      REG_RING: return 32'h003F_3F3F;
      REG_MODE: return 32'h1;
      REG_EAGER_MAX: return 32'h001F_FFFF;
      REG_MSG_TIMEOUT: return 32'h00FF_FFFF;
      REG_LINK_ENABLE: return 32'h3F;
      IRQ_ENABLE_OFFSET: return IRQ_ALL;
      REG_PWR_IDLE: return 32'h0000_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] merge_strobes(input logic [31:0] old, input logic [31:0] data,
                                                input logic [3:0] strb);
    logic [31:0] merged;
    merged = old;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  // Connection table entries, written back to back with garbage in the reserved bits and read back.
  task automatic check_conn_tables(input int n, input int conn);
    logic        write [16];
    logic [15:0] addr  [16];
    logic [31:0] wdata [16];
    logic [31:0] rdata [16];
    logic        slverr[16];
    logic [31:0] value [4];
    logic [31:0] mask  [4];
    mask = '{32'h801F_1F1F, 32'h000F_1F3F, 32'h801F_1F1F, 32'h0000_3F0F};
    value[0] = $urandom() & mask[0];
    value[1] = {12'd0, 4'($urandom()), 3'd0, 5'($urandom_range(16, 1)), 2'd0, 6'($urandom())};
    value[2] = $urandom() & mask[2];
    value[3] = $urandom() & mask[3];
    for (int k = 0; k < 4; k++) begin
      addr[k] = (k < 2 ? REG_SCONN_DST : REG_RCONN_SRC) + 16'(8 * conn + 4 * (k % 2));
      addr[k+4] = addr[k];
      write[k] = 1'b1;
      write[k+4] = 1'b0;
      wdata[k] = value[k] | ($urandom() & ~mask[k]);
      wdata[k+4] = '0;
    end
    host_back_to_back(n, 8, write, addr, wdata, rdata, slverr);
    for (int k = 0; k < 8; k++) begin
      if (slverr[k]) fail($sformatf("node %0d PSLVERR at %h", n, addr[k]));
      if (k >= 4 && rdata[k] !== value[k-4]) begin
        fail($sformatf("node %0d conn %0d entry at %h reads %h, written %h", n, conn, addr[k],
                       rdata[k], value[k-4]));
      end
    end
  endtask

  // Node 1 takes its links down and runs through its register map while node 0 loses sync.
  // Afterwards both nodes are brought back and carry a message each way.
  task automatic test_registers();
    logic [15:0] scalars[9] = '{
        REG_NODE, REG_RING, REG_DATELINE, REG_MODE, REG_EAGER_MAX, REG_MSG_TIMEOUT,
        REG_LINK_ENABLE, IRQ_ENABLE_OFFSET, REG_PWR_IDLE
    };
    logic [31:0] scalar_reset[9] = '{
        32'h0, 32'h0001_0101, 32'h0, 32'h0, 32'd4096, 32'h0, 32'h0, 32'h0, 32'h0
    };
    logic [15:0] unmapped[20] = '{
        16'h002C, 16'h0038, 16'h003C, 16'h0048, 16'h00FC, 16'h0500, 16'h07FC, 16'h08C0, 16'h09FC,
        16'h0A0C, 16'h0A80, 16'h0B34, 16'h0BFC, 16'h0C0C, 16'h0C80, 16'h0FFC, 16'h1004, 16'h4300,
        16'h801C, 16'hFB00
    };
    logic [31:0] snapshot[9];
    logic [31:0] table_snapshot[2];
    logic [31:0] mode_writes[10] = '{
        32'h0000_0001, 32'h0000_0000, 32'hFFFF_FFFF, 32'hFFFF_FFFE, 32'h0000_0001, 32'h8000_0000,
        32'h0000_0000, 32'h8000_0000, 32'h0000_0000, 32'h0000_0002
    };
    logic [31:0] value;
    logic [31:0] status;
    logic        slverr;
    int          n;
    n = 1;

    // Reset values of the untouched scalars and of the unused table entries
    for (int k = 0; k < 9; k++) begin
      if (scalars[k] inside {REG_NODE, REG_RING, REG_LINK_ENABLE}) continue;
      host_read_check(n, scalars[k], scalar_reset[k], "reset value");
    end
    for (int conn = 0; conn < REF_CONNS; conn++) begin
      if (conn_used(conn)) continue;
      for (int k = 0; k < 4; k++) begin
        host_read_check(n, (k < 2 ? REG_SCONN_DST : REG_RCONN_SRC) + 16'(8 * conn + 4 * (k % 2)),
                        '0, "connection table reset value");
      end
    end

    // Links down, which node 0 sees as a loss of sync
    clear_irq(0);
    apb_write(n, REG_LINK_ENABLE, '0);
    repeat (50) @(posedge clk);
    apb_read(n, REG_LINK_STATUS, status);
    if (status[1:0] != 2'(LINK_DOWN) || status[4:3] != 2'(LINK_DOWN))
      fail($sformatf("node 1 LINK_STATUS %h after its links were disabled", status));

    // Read-write scalars
    for (int round = 0; round < 4; round++) begin
      foreach (scalars[k]) begin
        value = field_value(scalars[k]);
        apb_write(n, scalars[k], value | ($urandom() & ~field_mask(scalars[k])));
        host_read_check(n, scalars[k], value, "read back");
      end
    end

    // Single-bit MODE against reserved bits around it
    foreach (mode_writes[k]) begin
      apb_write(n, REG_MODE, mode_writes[k]);
      host_read_check(n, REG_MODE, mode_writes[k] & 32'h1, "MODE");
    end
    apb_write(n, REG_LINK_ENABLE, '0);
    repeat (50) @(posedge clk);

    // Byte strobes and ignored address bits
    apb_write(n, REG_MSG_TIMEOUT, 32'h0012_3456);
    value = 32'h0012_3456;
    for (int k = 0; k < 6; k++) begin
      logic [3:0]  strb;
      logic [31:0] data;
      logic [31:0] unused;
      strb = k == 0 ? 4'h0 : 4'($urandom());
      data = $urandom();
      host_access(n, 1'b1, REG_MSG_TIMEOUT + 16'(k % 4), data, strb, unused, slverr);
      if (slverr) fail($sformatf("node 1 PSLVERR on a strobed write at %h", REG_MSG_TIMEOUT + k % 4));
      value = merge_strobes(value, data, strb) & field_mask(REG_MSG_TIMEOUT);
      host_read_check(n, REG_MSG_TIMEOUT + 16'((k + 1) % 4), value, "strobed write");
    end

    // Read-only registers ignore writes without an error
    apb_read(n, REG_LINK_STATUS, status);
    apb_write(n, REG_ID, '1);
    apb_write(n, REG_LINK_STATUS, '1);
    apb_write(n, REG_PWR_STATUS, '1);
    apb_read(n, REG_ID, value);
    if (value[31:16] !== ID_BLOCK) fail($sformatf("node %0d ID after a write reads %h", n, value));
    host_read_check(n, REG_LINK_STATUS, status, "LINK_STATUS after a write");

    // Connection tables, every entry
    for (int conn = 0; conn < REF_CONNS; conn++) if (!conn_used(conn)) check_conn_tables(n, conn);

    // Unmapped addresses: PSLVERR, zero read data and nothing written
    foreach (scalars[k]) apb_read(n, scalars[k], snapshot[k]);
    apb_read(n, REG_SCONN_CFG + 16'(8 * 63), table_snapshot[0]);
    apb_read(n, REG_RCONN_CFG + 16'(8 * 63), table_snapshot[1]);
    foreach (unmapped[k]) begin
      logic [31:0] data;
      host_access(n, 1'b0, unmapped[k], '0, 4'h0, data, slverr);
      if (slverr !== 1'b1 || data !== '0)
        fail($sformatf("node 1 read of unmapped %h: PSLVERR %b, data %h", unmapped[k], slverr, data));
      host_access(n, 1'b1, unmapped[k], '1, 4'hF, data, slverr);
      if (slverr !== 1'b1)
        fail($sformatf("node 1 write of unmapped %h: PSLVERR %b", unmapped[k], slverr));
    end
    foreach (scalars[k]) host_read_check(n, scalars[k], snapshot[k], "after unmapped writes");
    host_read_check(n, REG_SCONN_CFG + 16'(8 * 63), table_snapshot[0], "after unmapped writes");
    host_read_check(n, REG_RCONN_CFG + 16'(8 * 63), table_snapshot[1], "after unmapped writes");

    // Back to back, mapped and unmapped
    begin
      logic        write [16];
      logic [15:0] addr  [16];
      logic [31:0] wdata [16];
      logic [31:0] rdata [16];
      logic        errors_seen[16];
      logic [31:0] expected[16];
      logic        expected_error[16];
      logic [31:0] mask;
      longint unsigned started;
      int unsigned     reads;
      write = '{default: 1'b0};
      wdata = '{default: '0};
      addr = '{default: REG_ID};
      expected = '{default: ID_VALUE};
      expected_error = '{default: 1'b0};
      write[0] = 1'b1;
      addr[0] = REG_DATELINE;
      wdata[0] = 32'h0003_0201;
      addr[1] = REG_DATELINE;
      expected[1] = 32'h0003_0201;
      addr[2] = 16'h002C;
      expected[2] = '0;
      expected_error[2] = 1'b1;
      write[4] = 1'b1;
      addr[4] = REG_DATELINE;
      wdata[4] = '0;
      addr[5] = REG_DATELINE;
      expected[5] = '0;
      write[6] = 1'b1;
      addr[6] = 16'h0B40;
      expected_error[6] = 1'b1;
      started = cycle;
      host_back_to_back(n, 10, write, addr, wdata, rdata, errors_seen);
      for (int k = 0; k < 10; k++) begin
        if (errors_seen[k] !== expected_error[k])
          fail($sformatf("node 1 back-to-back access %0d at %h: PSLVERR %b", k, addr[k],
                         errors_seen[k]));
        mask = addr[k] == REG_ID ? ID_BLOCK_MASK : '1;
        if (!write[k] && (rdata[k] & mask) !== (expected[k] & mask))
          fail($sformatf("node 1 back-to-back read %0d at %h: %h, expected %h", k, addr[k],
                         rdata[k], expected[k]));
      end
      // Two cycles an access, and one wait state on each read
      reads = 0;
      for (int k = 0; k < 10; k++) reads += int'(!write[k]);
      if (cycle - started > 2 * 10 + reads + 2)
        fail($sformatf("node 1 ten back-to-back accesses took %0d cycles", cycle - started));
    end

    // A counter clears on a write
    begin
      ck_cmd_desc_t desc;
      ck_ref_msg    m;
      desc = host_desc(0, 64);
      desc.opcode = ck_opcode_e'(4'h3);
      m = send_raw(n, desc);
      wait_send_completion(m, 2000);
      host_read_check(n, REG_NI_CNT + 16'(4 * NI_CMD_ERROR), 32'd1, "cmd_error");
      apb_write(n, REG_NI_CNT + 16'(4 * NI_CMD_ERROR), 32'h1234_5678);
      host_read_check(n, REG_NI_CNT + 16'(4 * NI_CMD_ERROR), '0, "cmd_error after a write");
    end

    // Back to the test configuration, with the tables of unused connections cleared
    for (int conn = 0; conn < REF_CONNS; conn++) begin
      if (conn_used(conn)) continue;
      for (int k = 0; k < 4; k++)
        apb_write(n, (k < 2 ? REG_SCONN_DST : REG_RCONN_SRC) + 16'(8 * conn + 4 * (k % 2)), '0);
    end
    apb_write(n, REG_EAGER_MAX, 32'd4096);
    apb_write(n, IRQ_ENABLE_OFFSET, '0);
    apb_write(n, REG_PWR_IDLE, '0);
    apb_write(n, REG_MODE, '0);
    program_node(n, generation);
    fork
      wait_links_up(0);
      wait_links_up(1);
    join

    // Node 0 saw its partner fall silent on both links, which it counts as a retrain
    for (int l = 0; l < 2; l++) begin
      apb_read(0, REG_LINK_CNT + 16'(32 * l + 4 * LINK_CNT_RETRAIN), value);
      $display("node 0 link %0d: %0d retrains", l, value);
      if (value == 0) fail($sformatf("node 0 link %0d counted no retrain", l));
    end
    apb_read(0, REG_IRQ_STATUS, status);
    if (!status[IRQ_RETRAIN]) fail($sformatf("node 0 IRQ_STATUS %h without retrain", status));
    if (irq[0] !== 1'b0) fail("node 0 irq high with IRQ_ENABLE zero");
    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 100 + 200 * k));
    wait_finished(20000);

    // Every counter of both nodes clears on a write while the nodes are quiet
    repeat (300) @(posedge clk);
    for (int node = 0; node < NUM_NODES; node++) begin
      for (int c = 0; c < 8 * 6; c++) apb_write(node, REG_LINK_CNT + 16'(4 * c), '1);
      for (int c = 0; c < 8 * 4; c++) if (c % 4 != 3) apb_write(node, PORT_CNT_OFFSET + 16'(4 * c), '1);
      for (int c = 0; c < int'(NI_CNT_ROWS); c++) apb_write(node, REG_NI_CNT + 16'(4 * c), '1);
      for (int c = 0; c < 8 * 4; c++) if (c % 4 != 3) apb_write(node, REG_PWR_CNT + 16'(4 * c), '1);
      for (int c = 0; c < 8 * 6; c++)
        host_read_check(node, REG_LINK_CNT + 16'(4 * c), '0, "link counter after a write");
      for (int c = 0; c < 8 * 4; c++)
        if (c % 4 != 3) host_read_check(node, PORT_CNT_OFFSET + 16'(4 * c), '0, "port counter after a write");
      for (int c = 0; c < int'(NI_CNT_ROWS); c++)
        host_read_check(node, REG_NI_CNT + 16'(4 * c), '0, "interface counter after a write");
      for (int c = 0; c < 8 * 4; c++)
        if (c % 4 != 3) host_read_check(node, REG_PWR_CNT + 16'(4 * c), '0, "power counter after a write");
    end
  endtask

  // INTERRUPT
  // Sources of the network interface on both nodes, with the enable mask and write-one-to-clear.
  task automatic test_interrupts();
    ck_cmd_desc_t desc;
    ck_ref_msg    m;
    logic [31:0]  enable[NUM_NODES];
    logic [31:0]  value;
    int           peer;

    // Bring-up may leave link sources set, so both nodes start clean
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_read(n, REG_IRQ_STATUS, value);
      $display("node %0d IRQ_STATUS after bring-up %h", n, value);
      enable[n] = '0;
      check_irq(n, value, enable[n], "after bring-up");
      clear_irq(n);
      check_irq(n, '0, enable[n], "after clearing");
      apb_write(n, IRQ_ENABLE_OFFSET, '1);
      enable[n] = IRQ_ALL;
      host_read_check(n, IRQ_ENABLE_OFFSET, IRQ_ALL, "IRQ_ENABLE");
      check_irq(n, '0, enable[n], "enabled, no source");
    end

    // cmd_error, then mask, unmask and clear
    desc = host_desc(0, 64);
    desc.opcode = ck_opcode_e'(4'h9);
    m = send_raw(0, desc);
    wait_send_completion(m, 2000);
    check_irq(0, 32'(1) << IRQ_CMD_ERROR, enable[0], "cmd_error");
    check_irq(1, '0, enable[1], "cmd_error at the other node");
    enable[0] = IRQ_ALL & ~(32'(1) << IRQ_CMD_ERROR);
    apb_write(0, IRQ_ENABLE_OFFSET, enable[0]);
    check_irq(0, 32'(1) << IRQ_CMD_ERROR, enable[0], "cmd_error masked");
    enable[0] = IRQ_ALL;
    apb_write(0, IRQ_ENABLE_OFFSET, enable[0]);
    check_irq(0, 32'(1) << IRQ_CMD_ERROR, enable[0], "cmd_error unmasked");
    apb_write(0, REG_IRQ_STATUS, '0);
    check_irq(0, 32'(1) << IRQ_CMD_ERROR, enable[0], "written zero");
    apb_write(0, REG_IRQ_STATUS, ~(32'(1) << IRQ_CMD_ERROR));
    check_irq(0, 32'(1) << IRQ_CMD_ERROR, enable[0], "other bits written one");
    apb_write(0, REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
    check_irq(0, '0, enable[0], "cmd_error cleared");

    // A message to a disabled receive connection: drop_pkt there, tx_timeout at the sender
    apb_write(0, REG_MSG_TIMEOUT, 32'(HOST_TIMEOUT));
    peer = peer_of(1, 0);
    apb_write(1, REG_RCONN_SRC, 32'(peer));
    m = send(0, 0, 64);
    m.free = 1;
    wait_send_completion(m, 4 * HOST_TIMEOUT);
    if (m.send_done && m.send_status != ST_TIMEOUT)
      fail($sformatf("%s to a disabled connection completed with %s", m.name(),
                     m.send_status.name()));
    check_irq(0, 32'(1) << IRQ_TX_TIMEOUT, enable[0], "tx_timeout");
    check_irq(1, 32'(1) << IRQ_DROP_PKT, enable[1], "drop_pkt");
    check_counter(0, NI_TX_TIMEOUT, 1, 1, "tx_timeout");
    check_counter(1, NI_DROP_PKT, 1, 1, "drop_pkt");
    for (int n = 0; n < NUM_NODES; n++) clear_irq(n);

    // The next message of the connection finds its predecessor missing
    apb_write(1, REG_RCONN_SRC, 32'h8000_0000 | 32'(peer));
    m = send(0, 0, 96);
    wait_finished(20000);
    check_irq(1, 32'(1) << IRQ_SEQ_GAP, enable[1], "seq_gap");
    check_irq(0, '0, enable[0], "seq_gap at the sender");
    check_counter(1, NI_SEQ_GAP, 1, 1, "seq_gap");
    if (model.seq_gap_count != 1) fail($sformatf("%0d sequence gaps completed", model.seq_gap_count));
    clear_irq(1);

    // Write responses held past the receiver's timeout: rx_timeout there, no ACK, tx_timeout here
    apb_write(1, REG_MSG_TIMEOUT, 32'(HOST_TIMEOUT / 2));
    u_node1.u_mem.hold_write_responses(6 * HOST_TIMEOUT);
    m = send(0, 0, 64);
    m.free = 1;
    wait_send_completion(m, 4 * HOST_TIMEOUT);
    if (!m.recv_done || m.recv_status != ST_TIMEOUT)
      fail($sformatf("%s: receive completion %0d with status %s, expected TIMEOUT", m.name(),
                     m.recv_done, m.recv_status.name()));
    if (m.send_done && m.send_status != ST_TIMEOUT)
      fail($sformatf("%s completed with %s at the sender, expected TIMEOUT", m.name(),
                     m.send_status.name()));
    check_irq(1, 32'(1) << IRQ_RX_TIMEOUT, enable[1], "rx_timeout");
    check_irq(0, 32'(1) << IRQ_TX_TIMEOUT, enable[0], "tx_timeout without ACK");
    check_counter(1, NI_RX_TIMEOUT, 1, 1, "rx_timeout");
    while (u_node1.u_mem.responses_waiting() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    $display("[%0d] %s sent in cycle %0d: receive completion %0d status %s, send completion %0d",
             cycle, m.name(), m.accept_cycle, m.recv_done, m.recv_done ? m.recv_status.name() : "-",
             m.send_cycle);
    for (int n = 0; n < NUM_NODES; n++) clear_irq(n);

    // The connection carries on, and nothing else raises the interrupt
    for (int n = 0; n < NUM_NODES; n++) apb_write(n, REG_MSG_TIMEOUT, '0);
    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 64 + 300 * k));
    wait_finished(20000);
    for (int n = 0; n < NUM_NODES; n++) begin
      check_irq(n, '0, enable[n], "after clean traffic");
      apb_write(n, IRQ_ENABLE_OFFSET, '0);
    end
  endtask

  // AXI WRITE ERRORS
  // Error responses on write bursts at both nodes, on a full burst, a short last beat and the
  // second burst of a packet that crosses 4 KB. The messages complete with WRITE_ERR at both ends.
  task automatic host_write_error(input int n, input longint unsigned low,
                                  input longint unsigned high, input logic [1:0] resp);
    if (n == 0) u_node0.u_mem.add_write_error(low, high, resp, -1);
    else u_node1.u_mem.add_write_error(low, high, resp, -1);
    model.add_write_error(n, low, high);
  endtask

  task automatic test_write_errors();
    longint unsigned remote;
    logic [31:0]     status;
    u_node1.u_mem.set_latency(1, 40);
    for (int n = 0; n < NUM_NODES; n++) apb_write(n, IRQ_ENABLE_OFFSET, 32'(1) << IRQ_WRITE_ERROR);
    for (int n = 0; n < NUM_NODES; n++) clear_irq(n);

    // Node 0 to node 1: beat 2 of a full burst, then the short last beat of a message
    remote = allocate(next_dest[1], 512, 0);
    host_write_error(1, remote + 64, remote + 96, AXI_RESP_SLVERR);
    void'(send(0, 0, 512, 0, remote));
    remote = allocate(next_dest[1], 300, 0);
    host_write_error(1, remote + 288, remote + 320, AXI_RESP_DECERR);
    void'(send(0, 0, 300, 0, remote));

    // A packet across a 4 KB boundary, with the error on the first beat after it
    remote = ((next_dest[1] + 4095) & ~longint'(4095)) + 4096 - 96;
    next_dest[1] = remote + 4096;
    host_write_error(1, remote + 96, remote + 128, AXI_RESP_DECERR);
    void'(send(0, 0, 256, 0, remote));

    // Node 1 to node 0, the last beat of an 8-beat burst
    remote = allocate(next_dest[0], 1000, 0);
    host_write_error(0, remote + 224, remote + 256, AXI_RESP_SLVERR);
    void'(send(1, 0, 1000, 0, remote));

    // Clean messages around them
    for (int k = 0; k < 6; k++) void'(send(k % 2, 0, $urandom_range(700, 1)));
    wait_finished(40000);

    check_counter(1, NI_WRITE_ERROR, 3, 3, "write_error");
    check_counter(0, NI_WRITE_ERROR, 1, 1, "write_error");
    for (int n = 0; n < NUM_NODES; n++) begin
      check_counter(n, NI_READ_ERROR, 0, 0, "read_error");
      check_irq(n, 32'(1) << IRQ_WRITE_ERROR, 32'(1) << IRQ_WRITE_ERROR, "write_error");
      apb_write(n, IRQ_ENABLE_OFFSET, '0);
    end
  endtask

  // AXI READ ERRORS
  // One error beat each: the first beat, the last of an 8-beat burst, the first beat after a
  // 4 KB boundary inside a packet, the only beat of a one-byte message, and a beat of a DATA
  // packet of a rendezvous. Every one is counted and both completions carry READ_ERR.
  task automatic test_read_errors();
    longint unsigned source;
    enable_rendezvous();
    apb_write(0, IRQ_ENABLE_OFFSET, 32'(1) << IRQ_READ_ERROR);
    for (int n = 0; n < NUM_NODES; n++) clear_irq(n);
    u_node0.u_mem.set_latency(12, 1);

    source = allocate(next_source[0], 256, 0);
    add_read_error(0, source, source + 32, AXI_RESP_SLVERR, 1);
    void'(send(0, 0, 256, source));
    source = allocate(next_source[0], 256, 0);
    add_read_error(0, source + 224, source + 256, AXI_RESP_DECERR, 1);
    void'(send(0, 0, 256, source));
    source = ((next_source[0] + 4095) & ~longint'(4095)) + 4096 - 192;
    next_source[0] = source + 4096;
    add_read_error(0, source + 192, source + 224, AXI_RESP_SLVERR, 1);
    void'(send(0, 0, 256, source));
    source = allocate(next_source[0], 1, 0);
    add_read_error(0, source, source + 32, AXI_RESP_DECERR, 1);
    void'(send(0, 0, 1, source));
    source = allocate(next_source[0], 1024, 0);
    add_read_error(0, source + 512 + 96, source + 512 + 128, AXI_RESP_SLVERR, 1);
    void'(send(0, 0, 1024, source));
    for (int k = 0; k < 6; k++) void'(send(k % 2, 0, $urandom_range(1200, 1)));
    wait_finished(40000);

    check_counter(0, NI_READ_ERROR, 5, 5, "read_error");
    check_counter(1, NI_READ_ERROR, 0, 0, "read_error");
    check_irq(0, 32'(1) << IRQ_READ_ERROR, 32'(1) << IRQ_READ_ERROR, "read_error");
    check_irq(1, '0, '0, "read_error at the receiver");
    apb_write(0, IRQ_ENABLE_OFFSET, '0);
  endtask

  // FULL COMMAND QUEUE
  // Connection 1 of node 0 has a window of one and a receiver that drops its packets, so one
  // message is issued and its queue fills behind it. Commands of another queue pass meanwhile.
  // Each message then times out in turn, which frees the window for the next.
  task automatic test_cmd_queue_full();
    ck_ref_msg       blocked[$];
    ck_ref_msg       passing[$];
    longint unsigned base;
    longint unsigned full_cycle;
    int unsigned     held;
    apb_write(0, REG_MSG_TIMEOUT, 32'(HOST_TIMEOUT));
    apb_write(0, REG_SCONN_DST + 16'(8 * 1), 32'h8000_0000 | 32'(peer_of(0, 1)));
    apb_write(0, REG_SCONN_CFG + 16'(8 * 1), {12'd0, generation, 3'd0, 5'd1, 2'd0, 6'd1});
    model.set_sconn(0, 1, peer_of(0, 1), 1, generation);
    repeat (10) @(posedge clk);

    base = u_node0.u_cmd.accepted_count;
    for (int k = 0; k < int'(QUEUE_COMMANDS) + 1; k++) blocked.push_back(send(0, 1, 64));
    for (int k = 0; k < 3; k++) passing.push_back(send(0, 0, 64 + 200 * k));
    for (int k = 0; k < 3; k++) blocked.push_back(send(0, 1, 64));
    foreach (blocked[k]) blocked[k].free = 1;

    // One issued and eight queued, then the command port holds the next command of that queue
    repeat (HOST_TIMEOUT * 4 / 5) @(posedge clk);
    if (u_node0.u_cmd.accepted_count - base != QUEUE_COMMANDS + 4)
      fail($sformatf("%0d commands taken with queue 1 blocked, expected %0d",
                     u_node0.u_cmd.accepted_count - base, QUEUE_COMMANDS + 4));
    foreach (passing[k]) begin
      if (!passing[k].recv_done || !passing[k].send_done)
        fail($sformatf("%s of another queue did not pass the blocked queue", passing[k].name()));
    end
    held = 0;
    full_cycle = cycle;
    repeat (50) begin
      @(posedge clk);
      if (u_node0.cmd_req.valid === 1'b1 && u_node0.cmd_req.qid == 2'd1 &&
          u_node0.cmd_rsp.ready === 1'b0)
        held++;
    end
    if (held != 50) fail($sformatf("full queue held its next command in %0d of 50 cycles", held));

    // Each blocked message times out in command order
    foreach (blocked[k]) wait_send_completion(blocked[k], 3 * HOST_TIMEOUT);
    foreach (blocked[k]) begin
      if (blocked[k].send_status != ST_TIMEOUT)
        fail($sformatf("%s completed with %s, expected TIMEOUT", blocked[k].name(),
                       blocked[k].send_status.name()));
      if (k > 0 && blocked[k].send_cycle <= blocked[k-1].send_cycle)
        fail($sformatf("%s completed before %s", blocked[k].name(), blocked[k-1].name()));
    end
    $display("[%0d] %0d blocked messages timed out, the last %0d cycles after the queue filled",
             cycle, blocked.size(), cycle - full_cycle);
    check_counter(0, NI_TX_TIMEOUT, blocked.size(), blocked.size(), "tx_timeout");
    check_counter(1, NI_DROP_PKT, blocked.size(), blocked.size(), "drop_pkt");
    apb_write(0, REG_MSG_TIMEOUT, '0);
    wait_finished(20000);
  endtask

  // COMPLETION BACK-PRESSURE
  // With the completion port held, refused commands fill the completion slots and the command
  // port stops taking commands. Once released, every command completes BAD_CMD in order.
  task automatic test_completion_hold();
    ck_ref_msg       refused[$];
    longint unsigned base;
    longint unsigned stalled;
    int unsigned     accepted;
    model.bad_cmd_bound = 0;
    u_node0.u_cmd.hold_ready_low = 1;
    repeat (5) @(posedge clk);
    base = u_node0.u_cmd.accepted_count;
    for (int k = 0; k < 12; k++) begin
      ck_cmd_desc_t desc;
      desc = host_desc(0, 64);
      case (k % 6)
        0: desc.opcode = ck_opcode_e'(4'h1);
        1: desc.opcode = ck_opcode_e'(4'hF);
        2: desc.length = MSG_LEN_W'(MAX_MSG_BYTES + 1);
        3: desc.local_addr[4:0] = 5'h10;
        4: desc.conn = CONN_W'(SPARE_CONN);
        default: desc.remote_addr[4:0] = 5'h01;
      endcase
      refused.push_back(send_raw(0, desc));
    end
    repeat (300) @(posedge clk);
    stalled = u_node0.u_cmd.accepted_count - base;
    repeat (300) @(posedge clk);
    accepted = int'(u_node0.u_cmd.accepted_count - base);
    $display("[%0d] %0d refused commands taken with the completion port held", cycle, accepted);
    if (accepted == 0 || accepted >= refused.size())
      fail($sformatf("%0d of %0d commands taken with the completion port held", accepted,
                     refused.size()));
    if (accepted != stalled) fail("commands taken while the completion slots were full");
    u_node0.u_cmd.hold_ready_low = 0;
    wait_finished(20000);
    foreach (refused[k]) begin
      if (k > 0 && refused[k].send_cycle <= refused[k-1].send_cycle)
        fail($sformatf("%s completed before %s", refused[k].name(), refused[k-1].name()));
    end
    check_counter(0, NI_CMD_ERROR, refused.size(), refused.size(), "cmd_error");
    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 200));
    wait_finished(20000);
  endtask

  // NODE RESET IN MID-TRAFFIC
  // Node victim, or both nodes, reset while messages flow both ways and AXI bursts are open,
  // on a packet in flight between the nodes (see reset_in_flight). Accesses offered in reset
  // must complete right after the release, and the survivor resets its connections to the
  // victim once its old messages have ended.
  task automatic test_reset_in_traffic(input int victim, input bit both);
    logic [GEN_W-1:0]     next_generation;
    logic [NUM_NODES-1:0] reset_nodes;
    int                   survivor;
    next_generation = generation + 1'b1;
    survivor = 1 - victim;
    reset_nodes = both ? '1 : NUM_NODES'(1) << victim;
    fork
      traffic(0, 100000, 0);
      traffic(1, 100000, 0);
      begin
        bit done;
        warm_up_headers(250 + $urandom_range(500, 0));
        if (!both) begin
          sending_to[survivor][victim] = 0;
          while (commands_waiting(survivor) != 0) @(posedge clk);
        end

        // Bursts stay open in the memories up to the reset
        keep_bursts_open(1);
        repeat (20) @(posedge clk);
        reset_in_flight(reset_nodes, 1, done);
        if (!done) begin
          pushing[0] = 0;
          pushing[1] = 0;
          finish_test();
        end
        repeat (3) @(posedge clk);
        for (int n = 0; n < NUM_NODES; n++) if (reset_nodes[n]) offer_first_cycle(n);
        repeat (30) @(posedge clk);
        node_rst_n <= node_rst_n | reset_nodes;
        repeat (200) @(posedge clk);
        for (int n = 0; n < NUM_NODES; n++) if (reset_nodes[n]) check_first_command(n);

        if (both) begin
          fork
            program_node(0, next_generation);
            program_node(1, next_generation);
          join
        end else begin
          program_node(victim, next_generation);
        end
        fork
          wait_links_up(0);
          wait_links_up(1);
        join
        if (!both) begin
          wait_sent_to(survivor, victim, 60000);
          for (int conn = 0; conn < int'(num_conns); conn++)
            reset_conn(survivor, conn, next_generation);
          fork
            wait_links_up(0);
            wait_links_up(1);
          join
        end
        repeat (1500) @(posedge clk);
        model.reset_window = 0;

        sending_to[survivor][victim] = 1;
        for (int n = 0; n < NUM_NODES; n++) begin
          if (pushing[n]) continue;
          pushing[n] = 1;
          fork
            automatic int node = n;
            traffic(node, num_messages, 0);
          join_none
        end
        repeat (8000) @(posedge clk);
        pushing[0] = 0;
        pushing[1] = 0;
      end
    join
    wait_finished(150000);
  endtask

  // SEND CONNECTION RESET
  // SCONN_RESET at node 0 while messages of connection 0 are unanswered, with the receive side
  // reset at node 1. A command offered while the reset is written is taken right after it and
  // numbered from zero in the new generation, and every message issued before it ends first.
  task automatic test_sconn_reset();
    logic [GEN_W-1:0] next_generation;
    ck_ref_msg        old[$];
    ck_ref_msg        first;
    int               peer;
    longint unsigned  reset_end;
    next_generation = generation + 1'b1;
    peer = peer_of(0, 0);
    apb_write(0, REG_MSG_TIMEOUT, 32'(4 * HOST_TIMEOUT));

    // Write responses at node 1 are held, so messages stay unanswered
    u_node1.u_mem.hold_write_responses(600);
    for (int k = 0; k < int'(window); k++) old.push_back(send(0, 0, 32 * $urandom_range(40, 1)));
    repeat (150) @(posedge clk);
    while (commands_waiting(0) != 0) @(posedge clk);
    foreach (old[k]) old[k].free = 1;

    // Receive side first, then the send side, with the first new command behind it
    apb_write(1, REG_RCONN_SRC, 32'(peer_of(1, 0)));
    apb_write(1, REG_RCONN_CFG, {18'd0, 6'(0), 4'd0, next_generation});
    apb_write(1, REG_RCONN_RESET, 32'd0);
    apb_write(1, REG_RCONN_SRC, 32'h8000_0000 | 32'(peer_of(1, 0)));
    model.set_rconn(1, 0, peer_of(1, 0), 0, next_generation);
    apb_write(0, REG_SCONN_DST, 32'(peer));
    apb_write(0, REG_SCONN_CFG, {12'd0, next_generation, 3'd0, 5'(window), 2'd0, 6'd0});
    apb_write(0, REG_SCONN_DST, 32'h8000_0000 | 32'(peer));
    model.reset_sconn(0, 0);
    model.set_sconn(0, 0, peer, 0, next_generation);
    apb_write(0, REG_SCONN_RESET, 32'd0);
    reset_end = cycle;
    first = send(0, 0, 64);
    wait_send_completion(first, 20000);
    $display("[%0d] first command after the reset taken %0d cycles after the write", cycle,
             first.accept_cycle - reset_end);
    foreach (old[k]) begin
      if (!old[k].send_done) fail($sformatf("%s issued before the reset never completed", old[k].name()));
      else if (old[k].send_cycle > first.send_cycle)
        fail($sformatf("%s issued before the reset completed after %s", old[k].name(), first.name()));
    end
    for (int k = 0; k < 6; k++) void'(send(k % 2, 0, $urandom_range(900, 1)));
    wait_finished(40000);
    apb_write(0, REG_MSG_TIMEOUT, '0);
  endtask

  // NODE RESET IN LOW POWER
  // Node 1 is reset while every link and host port of both nodes is in low power. Accesses
  // offered in reset complete right after the release, node 0 is woken by the reset node's link,
  // and traffic runs again once the connections to node 1 are reset.
  task automatic test_reset_low_power();
    logic [GEN_W-1:0] next_generation;
    bit               reached;
    next_generation = generation + 1'b1;
    write_pwr_idle(64);
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);
    wait_all_low(20000, reached);
    if (!reached) return;
    check_sleeping_links();

    model.reset_window = 1;
    node_rst_n <= node_rst_n & ~NUM_NODES'(2'b10);
    model.node_reset(1);
    u_node1.u_cmd.flush();
    repeat (3) @(posedge clk);
    offer_in_reset(1);
    repeat (20) @(posedge clk);
    node_rst_n <= node_rst_n | NUM_NODES'(2'b10);
    repeat (100) @(posedge clk);
    check_first_command(1);

    write_pwr_idle(0);
    program_node(1, next_generation);
    for (int conn = 0; conn < int'(num_conns); conn++) reset_conn(0, conn, next_generation);
    fork
      wait_links_up(0);
      wait_links_up(1);
    join
    repeat (500) @(posedge clk);
    model.reset_window = 0;
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);
  endtask

  // RECEIVE TIMEOUT
  // The sender resets connection 2 once the RTS of a rendezvous has left it on its link, so it
  // drops the CTS and sends no DATA. The receiver's entry then times out with no ACK. The RTS is
  // watched on node 0's link output and the CTS on node 1's. The reset write must start after
  // the RTS has left and take effect before the CTS leaves node 1, so that no answer is inside
  // node 0 at the reset (Completions). The row fails where either was not so.
  localparam int unsigned RTS_LIMIT = 2000;  // cycles from the command to the RTS on the link
  localparam int unsigned RTS_RESET_DELAY = 10;  // most cycles between the RTS and the reset write

  task automatic test_rx_timeout();
    ck_ref_msg       m;
    longint unsigned start;
    longint unsigned write_start;
    longint unsigned write_end;
    longint unsigned cts_cycle;
    int              conn;
    conn = 2;
    for (int n = 0; n < NUM_NODES; n++) program_conn(n, conn, generation);
    enable_rendezvous();
    apb_write(1, REG_MSG_TIMEOUT, 32'(HOST_TIMEOUT));
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, IRQ_ENABLE_OFFSET, IRQ_ALL);
      clear_irq(n);
    end

    m = send(0, conn, 1024);
    m.free = 1;
    start = cycle;
    write_start = 0;
    write_end = 0;
    cts_cycle = 0;
    // Monitors take the link words at an edge, so their cycle numbers are those seen at that
    // edge, and one less than those seen at the next falling edge.
    fork
      begin
        while (m.hops[m.rts_slot()] == 0 && cycle - start < RTS_LIMIT) @(negedge clk);
        if (m.hops[m.rts_slot()] == 0 || m.last_node[m.rts_slot()] != 0) begin
          fail($sformatf("%s: no RTS left node 0 on its link within %0d cycles", m.name(),
                         RTS_LIMIT));
        end else begin
          repeat (1 + $urandom_range(RTS_RESET_DELAY, 0)) @(posedge clk);
          write_start = cycle;
          apb_write(0, REG_SCONN_RESET, 32'(conn));
          write_end = cycle;
          model.reset_sconn(0, conn);
        end
      end
      begin
        while (m.hops[m.cts_slot()] == 0 && cycle - start < RTS_LIMIT + 500) @(negedge clk);
        if (m.hops[m.cts_slot()] != 0) cts_cycle = cycle - 1;
      end
    join
    if (write_start == 0) finish_test();
    $display("[%0d] RTS on node 0 link %0d in cycle %0d, SCONN_RESET setup after edge %0d and applied at edge %0d, CTS on node 1 link in cycle %0d",
             cycle, m.last_port[m.rts_slot()], m.first_header_cycle, write_start, write_end,
             cts_cycle);
    if (write_start <= m.first_header_cycle)
      fail($sformatf("SCONN_RESET written in cycle %0d, before the RTS left in cycle %0d",
                     write_start, m.first_header_cycle));
    if (cts_cycle == 0) fail($sformatf("%s: no CTS left node 1", m.name()));
    else if (cts_cycle <= write_end)
      fail($sformatf("%s: CTS left node 1 in cycle %0d, before the SCONN_RESET write ended in cycle %0d",
                     m.name(), cts_cycle, write_end));

    wait_send_completion(m, 2000);
    if (m.send_done && m.send_status != ST_TIMEOUT)
      fail($sformatf("%s completed with %s at the sender, expected TIMEOUT", m.name(),
                     m.send_status.name()));
    start = cycle;
    while (!m.recv_done && cycle - start < 4 * HOST_TIMEOUT) @(posedge clk);
    if (!m.recv_done || m.recv_status != ST_TIMEOUT)
      fail($sformatf("%s: receive completion %0d with status %s, expected TIMEOUT", m.name(),
                     m.recv_done, m.recv_done ? m.recv_status.name() : "-"));
    else $display("[%0d] receive TIMEOUT %0d cycles after the RTS left", cycle,
                  cycle - m.first_header_cycle);
    for (int k = 0; k < int'(m.packets); k++)
      if (m.packet_seen[k]) fail($sformatf("%s DATA packet %0d sent after the reset", m.name(), k));
    if (m.response_seen) fail($sformatf("%s answered after its receive timeout", m.name()));

    check_counter(1, NI_RTS_RECEIVED, 1, 1, "rts_received");
    check_counter(1, NI_RX_TIMEOUT, 1, 1, "rx_timeout");
    check_counter(0, NI_CTS_DROP, 1, 1, "cts_drop");
    check_counter(0, NI_TX_TIMEOUT, 0, 0, "tx_timeout");
    check_irq(1, 32'(1) << IRQ_RX_TIMEOUT, IRQ_ALL, "rx_timeout");
    check_irq(0, 32'(1) << IRQ_DROP_PKT, IRQ_ALL, "cts_drop");
    for (int n = 0; n < NUM_NODES; n++) begin
      clear_irq(n);
      apb_write(n, IRQ_ENABLE_OFFSET, '0);
    end

    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 200 + 500 * k));
    wait_finished(20000);
  endtask

  // NACK_SENT INTERRUPT
  // Node 1 holds its completion port while node 0 sends one-packet messages over many
  // connections, so the tracker of the small build fills and node 1 refuses messages. Only the
  // nack_sent bit may be set, at node 1 alone, and irq follows the enable mask.
  localparam int unsigned IRQ_NACK_SENT = 8;

  task automatic wait_counter_stable(input int n, input int unsigned index, input int unsigned quiet,
                                     output logic [31:0] value);
    logic [31:0] last;
    longint unsigned since;
    apb_read(n, REG_NI_CNT + 16'(4 * index), last);
    since = cycle;
    while (cycle - since < quiet) begin
      repeat (50) @(posedge clk);
      apb_read(n, REG_NI_CNT + 16'(4 * index), value);
      if (value != last) begin
        last  = value;
        since = cycle;
      end
    end
    value = last;
  endtask

  task automatic test_nack_irq();
    logic [31:0] nacks;
    for (int n = 0; n < NUM_NODES; n++) begin
      clear_irq(n);
      apb_write(n, IRQ_ENABLE_OFFSET, IRQ_ALL);
      check_irq(n, '0, IRQ_ALL, "before traffic");
    end
    u_node1.u_cmd.hold_ready_low = 1;
    nacks = 0;
    for (int round = 0; round < int'(window) && nacks == 0; round++) begin
      for (int conn = 0; conn < int'(num_conns); conn++) begin
        ck_ref_msg m;
        while (commands_waiting(0) > 4) @(posedge clk);
        m = send(0, conn, 32);
        m.nack_ok = 1;
      end
      repeat (300) @(posedge clk);
      apb_read(1, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks);
    end
    if (nacks == 0) fail("the tracker never refused a message");

    // No message arrives once the sender has nothing left, so the bit stays as it is
    while (commands_waiting(0) != 0) @(posedge clk);
    wait_counter_stable(1, NI_NACK_SENT, 1000, nacks);
    $display("[%0d] node 1 refused %0d messages with its completion port held", cycle, nacks);
    check_irq(1, 32'(1) << IRQ_NACK_SENT, IRQ_ALL, "nack_sent");
    check_irq(0, '0, IRQ_ALL, "nack_sent at the sender");
    apb_write(1, IRQ_ENABLE_OFFSET, IRQ_ALL & ~(32'(1) << IRQ_NACK_SENT));
    check_irq(1, 32'(1) << IRQ_NACK_SENT, IRQ_ALL & ~(32'(1) << IRQ_NACK_SENT), "nack_sent masked");
    apb_write(1, IRQ_ENABLE_OFFSET, 32'(1) << IRQ_NACK_SENT);
    check_irq(1, 32'(1) << IRQ_NACK_SENT, 32'(1) << IRQ_NACK_SENT, "nack_sent alone enabled");
    apb_write(1, REG_IRQ_STATUS, IRQ_ALL & ~(32'(1) << IRQ_NACK_SENT));
    check_irq(1, 32'(1) << IRQ_NACK_SENT, 32'(1) << IRQ_NACK_SENT, "other bits written one");
    apb_write(1, REG_IRQ_STATUS, 32'(1) << IRQ_NACK_SENT);
    check_irq(1, '0, 32'(1) << IRQ_NACK_SENT, "nack_sent cleared");

    u_node1.u_cmd.hold_ready_low = 0;
    wait_finished(100000);
    apb_read(1, REG_NI_CNT + 16'(4 * NI_NACK_SENT), nacks);
    $display("messages refused: %0d by the model, %0d by the nack_sent counter", model.nack_count,
             nacks);
    if (model.nack_count != nacks) fail("the nack_sent counter disagrees with the NACKs completed");

    // The refusals were all counted before the bit was cleared
    check_irq(1, '0, 32'(1) << IRQ_NACK_SENT, "after the completions");
    for (int n = 0; n < NUM_NODES; n++) apb_write(n, IRQ_ENABLE_OFFSET, '0);
  endtask

  // EVENT AND CLEAR AT ONE EDGE
  // A refused command raises cmd_error. Its edge is found from irq, with only that source enabled,
  // and a write to IRQ_STATUS or to the cmd_error counter is placed at chosen distances from it.
  // An event at the edge of the clearing write leaves the bit set and the count at one.
  // Edges are labelled by the cycle count read right after them, so a value sampled at edge e is
  // the one held in the cycle that edge e ends.
  localparam int unsigned SAME_EDGE_PUSH = 5;  // edges from a trial's start to the push
  localparam int unsigned SAME_EDGE_LIMIT = 40;  // edges from the handshake to the event

  bit              edge_watch;
  longint unsigned irq_rise_edge;  // edge that raised irq of node 0, zero for none
  longint unsigned irq_fall_edge;
  longint unsigned cmd_edge;  // handshake of node 0's command port

  always @(posedge clk) begin
    if (edge_watch) begin
      if (irq[0] === 1'b1 && irq_rise_edge == 0) irq_rise_edge = cycle - 1;
      if (irq[0] !== 1'b1 && irq_rise_edge != 0 && irq_fall_edge == 0) irq_fall_edge = cycle - 1;
      if (u_node0.cmd_req.valid === 1'b1 && u_node0.cmd_rsp.ready === 1'b1 && cmd_edge == 0)
        cmd_edge = cycle;
    end
  end

  // write_at below zero runs the trial without a write. The command is pushed between two edges,
  // so the command model shows it from the next edge on.
  task automatic same_edge_trial(input int write_at, input bit counter, output longint unsigned handshake,
                                 output longint unsigned event_edge, output longint unsigned write_edge,
                                 output logic [31:0] after);
    ck_cmd_desc_t desc;
    ck_ref_msg    m;
    logic [15:0]  addr;
    addr = counter ? REG_NI_CNT + 16'(4 * NI_CMD_ERROR) : REG_IRQ_STATUS;
    desc = host_desc(0, 64);
    desc.opcode = ck_opcode_e'(4'hB);
    write_edge = 0;
    @(posedge clk);
    irq_rise_edge = 0;
    irq_fall_edge = 0;
    cmd_edge = 0;
    edge_watch = 1;
    fork
      begin
        repeat (SAME_EDGE_PUSH) @(posedge clk);
        @(negedge clk);
        m = send_raw(0, desc);
      end
      begin
        if (write_at >= 0) begin
          repeat (write_at) @(posedge clk);
          apb_write(0, addr, counter ? '1 : 32'(1) << IRQ_CMD_ERROR);
          write_edge = cycle;
        end
      end
    join
    wait_send_completion(m, 500);
    repeat (SAME_EDGE_LIMIT) @(posedge clk);
    edge_watch = 0;
    handshake  = cmd_edge;
    event_edge = irq_rise_edge;
    apb_read(0, addr, after);
  endtask

  task automatic same_edge_clean();
    logic [31:0] value;
    apb_write(0, REG_IRQ_STATUS, IRQ_ALL);
    apb_write(0, REG_NI_CNT + 16'(4 * NI_CMD_ERROR), '1);
    repeat (5) @(posedge clk);
    apb_read(0, REG_IRQ_STATUS, value);
    if (value != 0) fail($sformatf("IRQ_STATUS %h before a trial", value));
    apb_read(0, REG_NI_CNT + 16'(4 * NI_CMD_ERROR), value);
    if (value != 0) fail($sformatf("cmd_error counter %0d before a trial", value));
    if (irq[0] !== 1'b0) fail("irq high before a trial");
  endtask

  task automatic test_irq_same_edge();
    longint unsigned handshake;
    longint unsigned event_edge;
    longint unsigned write_edge;
    longint unsigned latency;
    logic [31:0]     after;
    bit              covered[2][3];
    model.bad_cmd_bound = 20;
    apb_write(0, IRQ_ENABLE_OFFSET, 32'(1) << IRQ_CMD_ERROR);
    same_edge_clean();

    // Calibration: the event's distance from the handshake, and irq falling with the clearing write
    same_edge_trial(-1, 0, handshake, event_edge, write_edge, after);
    if (handshake == 0 || event_edge == 0) begin
      fail($sformatf("calibration: handshake at %0d, irq rose at %0d", handshake, event_edge));
      return;
    end
    latency = event_edge - handshake;
    $display("[%0d] cmd_error sets its bit %0d edges after the command handshake (edge %0d)",
             cycle, latency, handshake);
    @(posedge clk);
    irq_rise_edge = cycle;
    irq_fall_edge = 0;
    edge_watch = 1;
    apb_write(0, REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
    write_edge = cycle;
    repeat (5) @(posedge clk);
    edge_watch = 0;
    if (irq_fall_edge != write_edge)
      fail($sformatf("irq fell after edge %0d, the clearing write ended at edge %0d", irq_fall_edge,
                     write_edge));

    // Writes ending from two edges before the event to two edges after it
    for (int kind = 0; kind < 2; kind++) begin
      for (int distance = -2; distance <= 2; distance++) begin
        int write_at;
        bit expect_set;
        same_edge_clean();
        // The write's access phase ends two edges after it starts
        write_at = int'(SAME_EDGE_PUSH) + 2 + int'(latency) + distance - 2;
        same_edge_trial(write_at, kind == 1, handshake, event_edge, write_edge, after);
        if (handshake == 0) begin
          fail("command not taken in a trial");
          continue;
        end
        if (event_edge != 0 && event_edge != handshake + latency)
          fail($sformatf("cmd_error set %0d edges after the handshake, %0d in calibration",
                         event_edge - handshake, latency));
        event_edge = handshake + latency;
        expect_set = write_edge <= event_edge;
        $display("%s write at edge %0d, event at edge %0d: reads %h", kind == 1 ? "counter" :
                 "IRQ_STATUS", write_edge, event_edge, after);
        if (write_edge + 1 >= event_edge && write_edge <= event_edge + 1)
          covered[kind][int'(write_edge + 1 - event_edge)] = 1;
        if (kind == 0 && after != (expect_set ? 32'(1) << IRQ_CMD_ERROR : '0))
          fail($sformatf("IRQ_STATUS %h after a clearing write at edge %0d and the event at edge %0d",
                         after, write_edge, event_edge));
        if (kind == 1 && after != (expect_set ? 32'd1 : 32'd0))
          fail($sformatf("cmd_error counter %0d after a clearing write at edge %0d and the event at edge %0d",
                         after, write_edge, event_edge));
        if (kind == 0 && irq[0] !== expect_set)
          fail($sformatf("irq %b after a clearing write at edge %0d and the event at edge %0d",
                         irq[0], write_edge, event_edge));
      end
    end
    foreach (covered[kind, k]) begin
      if (!covered[kind][k])
        fail($sformatf("no %s write ended %0d edges from the event", kind == 1 ? "counter" :
                       "IRQ_STATUS", k - 1));
    end
    apb_write(0, REG_IRQ_STATUS, IRQ_ALL);
    apb_write(0, IRQ_ENABLE_OFFSET, '0);
    wait_finished(20000);
  endtask

  // LARGEST MESSAGE
  // One message of 1 MiB each way at once, its buffers placed so that packets straddle 4 KB pages
  // at both ends. With +adaptive or +rendezvous the nodes run in adaptive mode with the
  // threshold +eager_max, and the message goes by rendezvous only above it.
  localparam int unsigned LARGEST_LIMIT = 300000;  // cycles for both messages

  task automatic test_msg_1m();
    ck_ref_msg       m[NUM_NODES];
    bit              adaptive;
    longint unsigned start;
    adaptive = $test$plusargs("rendezvous") || $test$plusargs("adaptive");
    if (adaptive) enable_rendezvous();
    start = cycle;
    for (int n = 0; n < NUM_NODES; n++) begin
      m[n] = send(n, 0, MAX_MSG_BYTES, 48'h0001_0000_0F40 + 48'(n) * 48'h0100_0000,
                  48'h0008_0000_07E0 + 48'(1 - n) * 48'h0100_0000);
    end
    wait_finished(LARGEST_LIMIT);
    for (int n = 0; n < NUM_NODES; n++) begin
      bit expect_rendezvous;
      expect_rendezvous = adaptive && MAX_MSG_BYTES > eager_max;
      if (m[n].rendezvous != expect_rendezvous)
        fail($sformatf("%s sent %s", m[n].name(), m[n].rendezvous ? "by rendezvous" : "eager"));
      if (!m[n].recv_done || m[n].recv_status != ST_OK)
        fail($sformatf("%s has no OK receive completion", m[n].name()));
      $display("%s %s: accepted in cycle %0d, send completion in cycle %0d, %0d cycles", m[n].name(),
               m[n].rendezvous ? "by rendezvous" : "eager", m[n].accept_cycle, m[n].send_cycle,
               m[n].send_cycle - m[n].accept_cycle);
      check_zero_counters(n);
    end
  endtask

  // RESERVED COMMAND BITS
  // Bits 255:175 of a descriptor are reserved. Such a command is not among the refused ones, so
  // it is sent as if they were zero, and no reserved header bit may show on a link. A command
  // refused for another reason stays refused.
  task automatic test_reserved_bits();
    int unsigned lengths[8] = '{1, 32, 256, 257, 1000, 2048, 4096, 5000};
    logic [80:0] patterns[4];
    patterns[0] = '1;
    patterns[1] = 81'd1;
    patterns[2] = 81'd1 << 80;
    patterns[3] = {17'($urandom()), $urandom(), $urandom()};
    enable_rendezvous();
    model.check_reserved = 1;
    model.bad_cmd_bound = 20;
    for (int k = 0; k < 8; k++) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        ck_cmd_desc_t desc;
        desc = '0;
        desc.opcode = OP_PUT;
        desc.conn = CONN_W'(k % 2);
        desc.length = MSG_LEN_W'(lengths[k]);
        desc.local_addr = ADDR_W'(allocate(next_source[n], lengths[k], 1));
        desc.remote_addr = ADDR_W'(allocate(next_dest[peer_of(n, k % 2)], lengths[k], 1));
        desc.rsvd = patterns[(k + n) % 4];
        void'(send_raw(n, desc));
      end
    end
    begin
      ck_cmd_desc_t desc;
      desc = host_desc(0, 64);
      desc.local_addr[4:0] = 5'h08;
      desc.rsvd = patterns[0];
      void'(send_raw(0, desc));
    end
    wait_finished(40000);
    check_counter(0, NI_CMD_ERROR, 1, 1, "cmd_error");
    check_counter(1, NI_CMD_ERROR, 0, 0, "cmd_error");
    for (int n = 0; n < NUM_NODES; n++) check_counter(n, NI_DROP_PKT, 0, 0, "drop_pkt");
  endtask

  // SHORT RESET PULSES
  // rst_n of the victim is low for one or two edges in mid-traffic, with write bursts open. A
  // command and a register read are offered from the edge that lowers rst_n, so both wait in the
  // first cycle after it. Nothing may be taken before the internal release and the cycle after
  // it, both must complete within six edges of rst_n rising, and the registers must be back at
  // their reset values. Edge r1 is the first that samples rst_n high.
  localparam int unsigned RELEASE_EDGES = 3;  // rst_n rising to the internal release
  localparam int unsigned HELD_EDGES = 4;  // edges at which the command port and APB are held

  bit              pulse_watch;
  bit              pulse_low_seen;  // the pulse itself sampled, so later edges count
  int              pulse_victim;
  int unsigned     pulse_edges;  // edges sampling rst_n high since the pulse
  longint unsigned pulse_release_edge;
  longint unsigned pulse_cmd_edge;
  longint unsigned pulse_apb_edge;

  function automatic void pulse_check_port(input string what, input logic value,
                                           input int unsigned edge_index);
    if (value !== 1'b0)
      fail($sformatf("node %0d %s is %b in the cycle ending at edge r%0d after a reset pulse",
                     pulse_victim, what, value, edge_index));
  endfunction

  always @(posedge clk) begin
    if (pulse_watch) begin
      ck_cmd_req_t cmd_req;
      ck_cmd_rsp_t cmd_rsp;
      ck_cpl_req_t cpl_req;
      ck_axi_req_t axi_req;
      ck_apb_req_t apb_req;
      ck_apb_rsp_t apb_rsp;
      if (pulse_victim == 0) begin
        cmd_req = u_node0.cmd_req;
        cmd_rsp = u_node0.cmd_rsp;
        cpl_req = u_node0.cpl_req;
        axi_req = u_node0.axi_req;
        apb_req = u_node0.apb_req;
        apb_rsp = u_node0.apb_rsp;
      end else begin
        cmd_req = u_node1.cmd_req;
        cmd_rsp = u_node1.cmd_rsp;
        cpl_req = u_node1.cpl_req;
        axi_req = u_node1.axi_req;
        apb_req = u_node1.apb_req;
        apb_rsp = u_node1.apb_rsp;
      end
      // The pulse starts with a nonblocking write at an edge, which this process still sees high
      if (!node_rst_n[pulse_victim]) begin
        pulse_edges = 0;
        pulse_low_seen = 1;
      end else if (pulse_low_seen && pulse_edges < 100) begin
        pulse_edges++;
      end
      if (pulse_edges == 1 && pulse_release_edge == 0) pulse_release_edge = cycle;
      if (pulse_edges >= 1 && pulse_edges <= HELD_EDGES) begin
        pulse_check_port("cmd_rsp.ready", cmd_rsp.ready, pulse_edges);
        pulse_check_port("apb_rsp.pready", apb_rsp.pready, pulse_edges);
      end
      if (pulse_edges >= 1 && pulse_edges <= RELEASE_EDGES) begin
        pulse_check_port("cpl_req.valid", cpl_req.valid, pulse_edges);
        pulse_check_port("axi_req.aw_valid", axi_req.aw_valid, pulse_edges);
        pulse_check_port("axi_req.w_valid", axi_req.w_valid, pulse_edges);
        pulse_check_port("axi_req.ar_valid", axi_req.ar_valid, pulse_edges);
        for (int l = 0; l < NUM_LINKS; l++)
          pulse_check_port($sformatf("phy_tx[%0d].valid", l), phy_tx[pulse_victim][l].valid,
                           pulse_edges);
      end
      if (node_rst_n[pulse_victim] && cmd_req.valid === 1'b1 && cmd_rsp.ready === 1'b1 &&
          pulse_cmd_edge == 0)
        pulse_cmd_edge = cycle;
      if (node_rst_n[pulse_victim] && apb_req.psel === 1'b1 && apb_req.penable === 1'b1 &&
          apb_rsp.pready === 1'b1 && pulse_apb_edge == 0)
        pulse_apb_edge = cycle;
    end
  end

  task automatic check_reset_values(input int n);
    host_read_check(n, REG_NODE, '0, "NODE after a reset pulse");
    host_read_check(n, REG_RING, 32'h0001_0101, "RING after a reset pulse");
    host_read_check(n, REG_MODE, '0, "MODE after a reset pulse");
    host_read_check(n, REG_EAGER_MAX, 32'd4096, "EAGER_MAX after a reset pulse");
    host_read_check(n, REG_MSG_TIMEOUT, '0, "MSG_TIMEOUT after a reset pulse");
    host_read_check(n, REG_LINK_ENABLE, '0, "LINK_ENABLE after a reset pulse");
    host_read_check(n, IRQ_ENABLE_OFFSET, '0, "IRQ_ENABLE after a reset pulse");
    host_read_check(n, REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR, "IRQ_STATUS after a reset pulse");
    for (int conn = 0; conn < 2; conn++) begin
      host_read_check(n, REG_SCONN_DST + 16'(8 * conn), '0, "SCONN_DST after a reset pulse");
      host_read_check(n, REG_SCONN_CFG + 16'(8 * conn), '0, "SCONN_CFG after a reset pulse");
      host_read_check(n, REG_RCONN_SRC + 16'(8 * conn), '0, "RCONN_SRC after a reset pulse");
      host_read_check(n, REG_RCONN_CFG + 16'(8 * conn), '0, "RCONN_CFG after a reset pulse");
    end
    // The refused command offered at the pulse is counted
    for (int c = 0; c < int'(NI_CNT_ROWS); c++) begin
      host_read_check(n, REG_NI_CNT + 16'(4 * c), c == NI_CMD_ERROR ? 32'd1 : 32'd0,
                      "interface counter after a reset pulse");
    end
    for (int l = 0; l < 2; l++)
      host_read_check(n, REG_LINK_CNT + 16'(32 * l + 28), '0, "flit_tx after a reset pulse");
  endtask

  task automatic test_reset_pulse(input int victim, input int unsigned width);
    logic [GEN_W-1:0] next_generation;
    int               survivor;
    next_generation = generation + 1'b1;
    survivor = 1 - victim;
    apb_write(victim, IRQ_ENABLE_OFFSET, IRQ_ALL);
    apb_write(victim, REG_EAGER_MAX, 32'd1000);
    fork
      traffic(0, 100000, 0);
      traffic(1, 100000, 0);
      begin
        repeat (3000 + $urandom_range(500, 0)) @(posedge clk);
        sending_to[survivor][victim] = 0;
        pushing[victim] = 0;
        while (commands_waiting(survivor) != 0 || commands_waiting(victim) != 0) @(posedge clk);
        for (int n = 0; n < NUM_NODES; n++) begin
          if (n == 0) u_node0.u_mem.hold_write_responses(40);
          else u_node1.u_mem.hold_write_responses(40);
        end
        repeat (20) @(posedge clk);

        // The pulse, with a command and a read offered from its first edge
        pulse_victim = victim;
        pulse_edges = 0;
        pulse_release_edge = 0;
        pulse_cmd_edge = 0;
        pulse_apb_edge = 0;
        pulse_low_seen = 0;
        pulse_watch = 1;
        model.reset_window = 1;
        node_rst_n <= node_rst_n & ~(NUM_NODES'(1) << victim);
        model.node_reset(victim);
        begin
          ck_cmd_desc_t desc;
          desc = '0;
          desc.opcode = OP_PUT;
          desc.conn = CONN_W'(SPARE_CONN);
          desc.length = MSG_LEN_W'(32);
          desc.local_addr = ADDR_W'(48'h7000_0000);
          desc.remote_addr = ADDR_W'(48'h7000_0000);
          first_command[victim] = send_raw(victim, desc);
        end
        fork
          begin
            logic [31:0] id;
            apb_read(victim, REG_ID, id);
            if (id[31:16] !== ID_BLOCK)
              fail($sformatf("node %0d ID reads %h right after a reset pulse", victim, id));
          end
        join_none
        repeat (width) @(posedge clk);
        node_rst_n <= node_rst_n | (NUM_NODES'(1) << victim);
        $display("[%0d] node %0d reset for %0d edges", cycle, victim, width);
        repeat (30) @(posedge clk);
        pulse_watch = 0;
        if (pulse_release_edge == 0) fail("rst_n never sampled high after the pulse");
        if (pulse_cmd_edge == 0 || pulse_cmd_edge - pulse_release_edge > RELEASE_LIMIT - 1)
          fail($sformatf("node %0d command taken at edge %0d, rst_n first sampled high at edge %0d",
                         victim, pulse_cmd_edge, pulse_release_edge));
        if (pulse_apb_edge == 0 || pulse_apb_edge - pulse_release_edge > RELEASE_LIMIT - 1)
          fail($sformatf("node %0d read completed at edge %0d, rst_n first sampled high at edge %0d",
                         victim, pulse_apb_edge, pulse_release_edge));
        $display("node %0d after a %0d-edge reset: command taken at r%0d, read completed at r%0d",
                 victim, width, pulse_cmd_edge - pulse_release_edge + 1,
                 pulse_apb_edge - pulse_release_edge + 1);
        check_reset_values(victim);
        repeat (200) @(posedge clk);

        // Back to traffic, as after a long reset
        program_node(victim, next_generation);
        fork
          wait_links_up(0);
          wait_links_up(1);
        join
        wait_sent_to(survivor, victim, 60000);
        for (int conn = 0; conn < int'(num_conns); conn++) reset_conn(survivor, conn, next_generation);
        fork
          wait_links_up(0);
          wait_links_up(1);
        join
        repeat (1500) @(posedge clk);
        model.reset_window = 0;
        sending_to[survivor][victim] = 1;
        pushing[victim] = 1;
        fork
          traffic(victim, num_messages, 0);
        join_none
        repeat (8000) @(posedge clk);
        pushing[0] = 0;
        pushing[1] = 0;
      end
    join
    wait_finished(150000);
    check_first_command(victim);
  endtask

  task automatic test_reset_pulse_args();
    int unsigned victim;
    int unsigned width;
    if (!$value$plusargs("victim=%d", victim)) victim = 1;
    if (!$value$plusargs("pulse=%d", width)) width = 1;
    test_reset_pulse(int'(victim), width);
  endtask

  // RECEIVE TIMEOUT AGAINST HELD WRITE RESPONSES
  // A one-burst message from node 0 to node 1, whose write response node 1's memory holds. The
  // receive timer last restarts at the burst's AW handshake, in cycle T, and the message is
  // complete only if its response is taken in cycle T + MSG_TIMEOUT or earlier. The response is
  // taken in exactly that cycle, or one later. Cycles are named by the edge that ends them.
  localparam int unsigned RX_TIMEOUT_CYCLES = 300;  // MSG_TIMEOUT of the receiver
  localparam int unsigned RX_COMPLETION_DELAY = 5;  // cycles from T + MSG_TIMEOUT to the TIMEOUT record

  task automatic test_rx_timeout_response(input bit late);
    ck_ref_msg       m;
    longint unsigned bursts;
    longint unsigned aw_cycle;
    longint unsigned target;
    longint unsigned remote;
    longint unsigned start;
    apb_write(1, REG_MSG_TIMEOUT, 32'(RX_TIMEOUT_CYCLES));
    apb_write(0, REG_MSG_TIMEOUT, 32'(4 * RX_TIMEOUT_CYCLES));
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, IRQ_ENABLE_OFFSET, IRQ_ALL);
      clear_irq(n);
    end

    u_node1.u_mem.hold_write_responses_until('1);
    bursts = u_node1.u_mem.write_bursts;
    remote = ((next_dest[1] + 4095) & ~longint'(4095));
    next_dest[1] = remote + 4096;
    m = send(0, 0, PACKET_BYTES, 0, remote);
    if (late) m.free = 1;
    start = cycle;
    while (u_node1.u_mem.write_bursts == bursts && cycle - start < 2000) @(posedge clk);
    aw_cycle = u_node1.u_mem.last_aw_cycle;
    target = aw_cycle + RX_TIMEOUT_CYCLES + (late ? 1 : 0);
    // A response shown from the edge that ends cycle c is taken in cycle c + 1
    u_node1.u_mem.hold_write_responses_until(target - 1);
    $display("[%0d] AW in cycle %0d, response to be taken in cycle %0d", u_node1.u_mem.cycle,
             aw_cycle, target);

    wait_send_completion(m, 8 * RX_TIMEOUT_CYCLES);
    start = cycle;
    while (!m.recv_done && cycle - start < 2000) @(posedge clk);
    repeat (200) @(posedge clk);
    if (u_node1.u_mem.write_bursts != bursts + 1)
      fail($sformatf("%0d write bursts for a one-burst message", u_node1.u_mem.write_bursts - bursts));
    if (u_node1.u_mem.last_response_cycle != target)
      fail($sformatf("write response taken in cycle %0d, not in cycle %0d", u_node1.u_mem.last_response_cycle,
                     target));
    if (late) begin
      if (!m.recv_done || m.recv_status != ST_TIMEOUT)
        fail($sformatf("%s: receive completion %0d with status %s, expected TIMEOUT", m.name(),
                       m.recv_done, m.recv_done ? m.recv_status.name() : "-"));
      else if (m.recv_cycle != aw_cycle + RX_TIMEOUT_CYCLES + RX_COMPLETION_DELAY)
        fail($sformatf("%s: TIMEOUT record taken in cycle %0d, expected in cycle %0d", m.name(),
                       m.recv_cycle, aw_cycle + RX_TIMEOUT_CYCLES + RX_COMPLETION_DELAY));
      if (m.send_done && m.send_status != ST_TIMEOUT)
        fail($sformatf("%s completed with %s at the sender, expected TIMEOUT", m.name(),
                       m.send_status.name()));
      if (m.response_seen) fail($sformatf("%s answered after its receive timeout", m.name()));
      if (m.recv_done)
        $display("%s: TIMEOUT record taken %0d cycles after the timer expired", m.name(),
                 m.recv_cycle - aw_cycle - RX_TIMEOUT_CYCLES);
      check_counter(1, NI_RX_TIMEOUT, 1, 1, "rx_timeout");
      check_counter(0, NI_TX_TIMEOUT, 1, 1, "tx_timeout");
      check_irq(1, 32'(1) << IRQ_RX_TIMEOUT, IRQ_ALL, "rx_timeout");
      check_irq(0, 32'(1) << IRQ_TX_TIMEOUT, IRQ_ALL, "tx_timeout without ACK");
    end else begin
      if (!m.recv_done || m.recv_status != ST_OK || !m.send_done || m.send_status != ST_OK)
        fail($sformatf("%s: completions %s and %s, expected OK at both ends", m.name(),
                       m.recv_done ? m.recv_status.name() : "none",
                       m.send_done ? m.send_status.name() : "none"));
      check_counter(1, NI_RX_TIMEOUT, 0, 0, "rx_timeout");
      check_counter(0, NI_TX_TIMEOUT, 0, 0, "tx_timeout");
      check_irq(1, '0, IRQ_ALL, "response in the last cycle");
      check_irq(0, '0, IRQ_ALL, "response in the last cycle, at the sender");
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      clear_irq(n);
      apb_write(n, IRQ_ENABLE_OFFSET, '0);
      apb_write(n, REG_MSG_TIMEOUT, '0);
    end

    // The connection carries on
    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 64 + 300 * k));
    wait_finished(20000);
  endtask

  // TIMED-OUT RECEIVE MESSAGE WITH WRITES OUTSTANDING
  // A three-burst message from node 0 to node 1, whose write responses node 1's memory holds.
  // The receive timer last restarts at the third burst's AW handshake, in cycle T, so the message
  // times out and its TIMEOUT record is taken in cycle T + MSG_TIMEOUT + 5. Its tracker entry
  // stays in use until the last of its three responses is taken, then it is freed, and nothing
  // else is released for it. The responses are let out slowly, so the entry is seen held with
  // some of them back.
  localparam int unsigned HELD_BURSTS = 3;
  localparam int unsigned HELD_FREE_DELAY = 4;  // allowed from the last response to the free
`ifdef CK_TB_SMALL_TRACKER
  localparam int unsigned HELD_TRACKER = 32;
`else
  localparam int unsigned HELD_TRACKER = 256;
`endif

  // The gate-level test of ck_eject replaces the tracker by its netlist, which has no such net.
  function automatic int unsigned node1_tracker_free();
`ifdef CK_GATE_ck_eject
    fail("the tracker's free count is not visible on the ck_eject netlist");
    return 0;
`else
    return 32'(u_node1.u_dut.u_eject.u_msg.free_count);
`endif
  endfunction

  task automatic test_rx_timeout_held();
    ck_ref_msg       m;
    longint unsigned bursts;
    longint unsigned responses;
    longint unsigned aw_cycle;
    longint unsigned remote;
    longint unsigned start;
    longint unsigned freed_cycle;
    int unsigned     entries;
    int unsigned     held_with_some_back;
    entries = HELD_TRACKER;
    if (node1_tracker_free() != entries)
      fail($sformatf("%0d tracker entries free at the start, expected %0d", node1_tracker_free(),
                     entries));
    apb_write(1, REG_MSG_TIMEOUT, 32'(RX_TIMEOUT_CYCLES));
    apb_write(0, REG_MSG_TIMEOUT, 32'(4 * RX_TIMEOUT_CYCLES));
    for (int n = 0; n < NUM_NODES; n++) begin
      apb_write(n, IRQ_ENABLE_OFFSET, IRQ_ALL);
      clear_irq(n);
    end

    u_node1.u_mem.hold_write_responses_until('1);
    bursts = u_node1.u_mem.write_bursts;
    responses = u_node1.u_mem.write_responses;
    remote = ((next_dest[1] + 4095) & ~longint'(4095));
    next_dest[1] = remote + 4096;
    m = send(0, 0, HELD_BURSTS * PACKET_BYTES, 0, remote);
    m.free = 1;  // its outcome at both ends is checked below
    start = cycle;
    while (u_node1.u_mem.write_bursts < bursts + HELD_BURSTS && cycle - start < 2000)
      @(posedge clk);
    aw_cycle = u_node1.u_mem.last_aw_cycle;
    if (u_node1.u_mem.write_bursts != bursts + HELD_BURSTS)
      fail($sformatf("%0d of %0d write bursts issued", u_node1.u_mem.write_bursts - bursts,
                     HELD_BURSTS));

    // Timeout and its record, with all three responses held
    while (!m.recv_done && cycle - start < 8 * RX_TIMEOUT_CYCLES) @(posedge clk);
    if (!m.recv_done || m.recv_status != ST_TIMEOUT)
      fail($sformatf("%s: receive completion %0d with status %s, expected TIMEOUT", m.name(),
                     m.recv_done, m.recv_done ? m.recv_status.name() : "-"));
    else if (m.recv_cycle != aw_cycle + RX_TIMEOUT_CYCLES + RX_COMPLETION_DELAY)
      fail($sformatf("%s: TIMEOUT record taken in cycle %0d, expected in cycle %0d", m.name(),
                     m.recv_cycle, aw_cycle + RX_TIMEOUT_CYCLES + RX_COMPLETION_DELAY));
    repeat (50) @(posedge clk);
    if (u_node1.u_mem.write_responses != responses)
      fail("a write response was taken while they were held");
    if (node1_tracker_free() != entries - 1)
      fail($sformatf("%0d tracker entries free after the TIMEOUT record, expected %0d",
                     node1_tracker_free(), entries - 1));

    // Responses let out one at a time, at random
    u_node1.u_mem.valid_percent = 2;
    u_node1.u_mem.hold_write_responses_until(0);
    freed_cycle = 0;
    held_with_some_back = 0;
    start = cycle;
    while (freed_cycle == 0 && cycle - start < 20000) begin
      @(negedge clk);
      if (node1_tracker_free() == entries) freed_cycle = u_node1.u_mem.cycle;
      else if (u_node1.u_mem.write_responses - responses == HELD_BURSTS &&
               u_node1.u_mem.cycle > u_node1.u_mem.last_response_cycle + HELD_FREE_DELAY)
        fail("the entry is still held after its last write response");
      else if (u_node1.u_mem.write_responses != responses) held_with_some_back++;
      if (freed_cycle != 0 && u_node1.u_mem.write_responses - responses != HELD_BURSTS)
        fail($sformatf("the entry was freed with %0d of %0d write responses taken",
                       u_node1.u_mem.write_responses - responses, HELD_BURSTS));
      if (total_errors() != 0) break;
    end
    u_node1.u_mem.valid_percent = 100;
    if (freed_cycle == 0) fail("the timed-out entry was never freed");
    else
      $display("[%0d] entry freed %0d cycles after the last write response, held %0d cycles with some back",
               cycle, freed_cycle - u_node1.u_mem.last_response_cycle, held_with_some_back);
    if (held_with_some_back == 0)
      fail("the responses came back together, so the entry was never seen held with some back");

    wait_send_completion(m, 8 * RX_TIMEOUT_CYCLES);
    repeat (200) @(posedge clk);
    if (m.send_done && m.send_status != ST_TIMEOUT)
      fail($sformatf("%s completed with %s at the sender, expected TIMEOUT", m.name(),
                     m.send_status.name()));
    if (m.response_seen) fail($sformatf("%s answered after its receive timeout", m.name()));
    check_counter(1, NI_RX_TIMEOUT, 1, 1, "rx_timeout");
    check_counter(1, NI_WRITE_ERROR, 0, 0, "write_error");
    check_counter(0, NI_TX_TIMEOUT, 1, 1, "tx_timeout");
    for (int n = 0; n < NUM_NODES; n++) begin
      clear_irq(n);
      apb_write(n, IRQ_ENABLE_OFFSET, '0);
      apb_write(n, REG_MSG_TIMEOUT, '0);
    end

    // The connection carries on
    for (int k = 0; k < 4; k++) void'(send(k % 2, 0, 64 + 300 * k));
    wait_finished(20000);
  endtask

  // IDENTIFICATION REGISTER
  localparam logic [31:0] ID_WRITES[6] = '{
      32'h0000_0000, 32'hFFFF_FFFF, ~ID_VALUE, 32'h434B_0100, 32'h0000_0009, 32'hA5A5_5A5A
  };

  task automatic id_access(input int n, input logic write, input logic [15:0] addr,
                           input logic [31:0] wdata, input logic [3:0] strb, input string what);
    logic [31:0] data;
    logic        slverr;
    host_access(n, write, addr, wdata, strb, data, slverr);
    if (slverr !== 1'b0)
      fail($sformatf("node %0d %s at %h: PSLVERR %b", n, what, addr, slverr));
    if (!write && data !== ID_VALUE)
      fail($sformatf("node %0d %s at %h: ID reads %h, expected %h", n, what, addr, data,
                     ID_VALUE));
  endtask

  // Called in the time step of the edge that raises rst_n, so the setup phase falls in the
  // first cycle after the reset.
  task automatic id_first_access(input int n, input logic write, input logic [31:0] wdata);
    longint unsigned shown;
    shown = cycle;
    id_access(n, write, REG_ID, wdata, 4'hF, write ? "first write after reset" :
              "first read after reset");
    if (cycle - shown > RELEASE_LIMIT)
      fail($sformatf("node %0d ID access shown at the release took %0d edges", n, cycle - shown));
  endtask

  task automatic id_reset_both(input logic [1:0] first_write, input logic [31:0] wdata);
    @(posedge clk);
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (5) @(posedge clk);
    tb_rst_n   <= 1'b1;
    node_rst_n <= '1;
    fork
      id_first_access(0, first_write[0], wdata);
      id_first_access(1, first_write[1], wdata);
    join
    for (int n = 0; n < NUM_NODES; n++) id_access(n, 1'b0, REG_ID, '0, 4'h0, "read after reset");
  endtask

  // The other node keeps answering while one node is held in reset.
  task automatic id_reset_one(input int n, input logic first_write, input logic [31:0] wdata);
    @(posedge clk);
    node_rst_n[n] <= 1'b0;
    for (int k = 0; k < 3; k++) id_access(1 - n, 1'b0, REG_ID, '0, 4'h0, "read beside a reset");
    @(posedge clk);
    node_rst_n[n] <= 1'b1;
    id_first_access(n, first_write, wdata);
    id_access(n, 1'b0, REG_ID, '0, 4'h0, "read after its own reset");
    id_access(1 - n, 1'b0, REG_ID, '0, 4'h0, "read after the other node's reset");
  endtask

  task automatic test_id_register();
    // Reads and writes in the first cycle after a reset of both nodes
    id_reset_both(2'b00, '0);
    id_reset_both(2'b11, 32'hFFFF_FFFF);
    id_reset_both(2'b01, ~ID_VALUE);
    id_reset_both(2'b10, 32'h0000_0000);

    // Each node reset alone
    for (int n = 0; n < NUM_NODES; n++) begin
      id_reset_one(n, 1'b0, '0);
      id_reset_one(n, 1'b1, ~ID_VALUE);
    end
    repeat (20) @(posedge clk);

    // Writes of every pattern, strobes and ignored address bits
    for (int n = 0; n < NUM_NODES; n++) begin
      foreach (ID_WRITES[k]) begin
        logic [3:0] strb;
        strb = k % 2 == 0 ? 4'hF : 4'($urandom_range(15, 1));
        id_access(n, 1'b1, REG_ID + 16'(k % 4), ID_WRITES[k], strb, "write");
        id_access(n, 1'b0, REG_ID + 16'((k + 1) % 4), '0, 4'h0, "read after a write");
      end
    end

    // Writes and reads back to back, with no idle cycle between them
    for (int n = 0; n < NUM_NODES; n++) begin
      logic        write [16];
      logic [15:0] addr  [16];
      logic [31:0] wdata [16];
      logic [31:0] rdata [16];
      logic        slverr[16];
      for (int k = 0; k < 16; k++) begin
        write[k] = k % 2 == 0;
        addr[k]  = REG_ID;
        wdata[k] = ID_WRITES[(k/2)%6];
      end
      host_back_to_back(n, 16, write, addr, wdata, rdata, slverr);
      for (int k = 0; k < 16; k++) begin
        if (slverr[k] !== 1'b0)
          fail($sformatf("node %0d back-to-back ID access %0d: PSLVERR %b", n, k, slverr[k]));
        if (!write[k] && rdata[k] !== ID_VALUE)
          fail($sformatf("node %0d back-to-back ID read %0d: %h, expected %h", n, k, rdata[k],
                         ID_VALUE));
      end
    end
    $display("ID register: %h expected on both nodes", ID_VALUE);
  endtask
