  // POWER GATES
  // Every gated clock of a node is counted while both nodes are in low power, and the outputs of
  // each gated unit are compared with their value in the cycle before. The links without a
  // partner (2 to 5) keep training, so their ports and link clocks are not expected to stop.
  localparam int unsigned POWER_WATCH = 2000;  // cycles watched in low power
  localparam int unsigned POWER_SETTLE = 20;  // cycles from PWR_STATUS LOW to a parked link core
  localparam int unsigned POWER_GATES = 22;  // per node: router 9, NI 2, links 4, ck_pwr 6, ck_csr 1
  localparam int unsigned POWER_UNITS = 5;  // per node: router, inject, eject, links 0 and 1
  localparam int POWER_PORTS[4] = '{0, 1, 6, 7};

  bit power_watch;
  bit power_count;  // counting edges, with or without the watch
  int unsigned power_edges[NUM_NODES][POWER_GATES];
  int unsigned power_changes[NUM_NODES][POWER_UNITS];

  // Gate g of a node: input units of the watched ports (0 to 3), their output units (4 to 7),
  // allocators (8), ck_inject (9), ck_eject (10), link cores (11, 12), replay SRAM sleep (13, 14,
  // counted as cycles awake), idle counters of the watched ports (15 to 18), the allocators' idle
  // counter (19), power events (20) and the APB read register (21).
// The gate-level test replaces ck_pwr by its netlist, which has no gated_clk nets, so the power
// manager's gates are not watched there. That test runs only the single transfer.
`ifdef CK_GATE_ck_pwr
`define CK_TOP_POWER_MANAGER(NODE_INDEX, DUT)
`else
`define CK_TOP_POWER_MANAGER(NODE_INDEX, DUT)                                                   \
  for (genvar k = 0; k < 4; k++) begin : g_power_idle_``NODE_INDEX                              \
    always @(posedge DUT.u_pwr.g_idle[POWER_PORTS[k]].u_idle_gate.gated_clk)                    \
      if (power_count) power_edges[NODE_INDEX][15+k]++;                                         \
  end                                                                                           \
  always @(posedge DUT.u_pwr.u_alloc_gate.gated_clk)                                            \
    if (power_count) power_edges[NODE_INDEX][19]++;                                             \
  always @(posedge DUT.u_pwr.u_evt_gate.gated_clk)                                              \
    if (power_count) power_edges[NODE_INDEX][20]++;
`endif

// Likewise the ck_csr netlist has no gated_clk net for its read register.
`ifdef CK_GATE_ck_csr
`define CK_TOP_POWER_READ_GATE(NODE_INDEX, DUT)
`else
`define CK_TOP_POWER_READ_GATE(NODE_INDEX, DUT)                                                 \
  always @(posedge DUT.u_csr.u_read_gate.gated_clk)                                             \
    if (power_count) power_edges[NODE_INDEX][21]++;
`endif

`define CK_TOP_POWER_NODE(NODE_INDEX, DUT)                                                      \
  for (genvar k = 0; k < 4; k++) begin : g_power_port_``NODE_INDEX                              \
    always @(posedge DUT.u_router.g_gate[POWER_PORTS[k]].u_in_gate.gated_clk)                   \
      if (power_count) power_edges[NODE_INDEX][k]++;                                            \
    always @(posedge DUT.u_router.g_gate[POWER_PORTS[k]].u_out_gate.gated_clk)                  \
      if (power_count) power_edges[NODE_INDEX][4+k]++;                                          \
  end                                                                                           \
  for (genvar l = 0; l < 2; l++) begin : g_power_link_``NODE_INDEX                              \
    always @(posedge DUT.g_link[l].u_link.core_clk)                                             \
      if (power_count) power_edges[NODE_INDEX][11+l]++;                                         \
    always @(posedge clk)                                                                       \
      if (power_count && DUT.g_link[l].u_link.u_tx.u_replay_ram.sleep !== 1'b1)                 \
        power_edges[NODE_INDEX][13+l]++;                                                        \
    always @(posedge clk)                                                                       \
      if (power_watch && $past(power_watch)                                                     \
          && {DUT.phy_tx[l], DUT.in_valid[l], DUT.in_flit[l], DUT.out_ready[l],                 \
              DUT.out_credit[l], DUT.out_restart[l], DUT.out_load[l], DUT.out_load_count[l],    \
              DUT.in_free_valid[l], DUT.link_status[l], DUT.link_evt[l], DUT.link_pwr[l]}       \
          !== $past({DUT.phy_tx[l], DUT.in_valid[l], DUT.in_flit[l], DUT.out_ready[l],          \
              DUT.out_credit[l], DUT.out_restart[l], DUT.out_load[l], DUT.out_load_count[l],    \
              DUT.in_free_valid[l], DUT.link_status[l], DUT.link_evt[l], DUT.link_pwr[l]}))     \
        power_changes[NODE_INDEX][3+l]++;                                                       \
  end                                                                                           \
  always @(posedge DUT.u_router.alloc_clk) if (power_count) power_edges[NODE_INDEX][8]++;       \
  always @(posedge DUT.inject_clk) if (power_count) power_edges[NODE_INDEX][9]++;               \
  always @(posedge DUT.eject_clk) if (power_count) power_edges[NODE_INDEX][10]++;               \
  `CK_TOP_POWER_MANAGER(NODE_INDEX, DUT)                                                        \
  `CK_TOP_POWER_READ_GATE(NODE_INDEX, DUT)                                                      \
  always @(posedge clk) begin                                                                   \
    if (power_watch && $past(power_watch)) begin                                                \
      if ({DUT.out_valid, DUT.out_flit, DUT.in_free_valid, DUT.in_free_vc, DUT.in_occupancy,    \
           DUT.out_demand, DUT.in_empty, DUT.router_evt}                                        \
          !== $past({DUT.out_valid, DUT.out_flit, DUT.in_free_valid, DUT.in_free_vc,            \
           DUT.in_occupancy, DUT.out_demand, DUT.in_empty, DUT.router_evt}))                    \
        power_changes[NODE_INDEX][0]++;                                                         \
      if ({DUT.in_valid[PORT_H1:PORT_H0], DUT.in_flit[PORT_H1:PORT_H0], DUT.cmd_rsp,            \
           DUT.axi_req_inject, DUT.resp_ready, DUT.scpl_valid, DUT.scpl, DUT.inject_evt,        \
           DUT.inject_idle}                                                                     \
          !== $past({DUT.in_valid[PORT_H1:PORT_H0], DUT.in_flit[PORT_H1:PORT_H0], DUT.cmd_rsp,  \
           DUT.axi_req_inject, DUT.resp_ready, DUT.scpl_valid, DUT.scpl, DUT.inject_evt,        \
           DUT.inject_idle}))                                                                   \
        power_changes[NODE_INDEX][1]++;                                                         \
      if ({DUT.out_ready[PORT_H1:PORT_H0], DUT.out_credit[PORT_H1:PORT_H0], DUT.axi_req_eject,  \
           DUT.resp_valid, DUT.resp, DUT.rx_resp_valid, DUT.rx_resp, DUT.scpl_ready,            \
           DUT.cpl_req, DUT.eject_evt, DUT.eject_idle}                                          \
          !== $past({DUT.out_ready[PORT_H1:PORT_H0], DUT.out_credit[PORT_H1:PORT_H0],           \
           DUT.axi_req_eject, DUT.resp_valid, DUT.resp, DUT.rx_resp_valid, DUT.rx_resp,         \
           DUT.scpl_ready, DUT.cpl_req, DUT.eject_evt, DUT.eject_idle}))                        \
        power_changes[NODE_INDEX][2]++;                                                         \
    end                                                                                         \
  end

  `CK_TOP_POWER_NODE(0, u_node0.u_dut)
  `CK_TOP_POWER_NODE(1, u_node1.u_dut)
`undef CK_TOP_POWER_NODE

  function automatic string power_gate_name(input int g);
    if (g < 4) return $sformatf("input unit %0d", POWER_PORTS[g]);
    if (g < 8) return $sformatf("output unit %0d", POWER_PORTS[g-4]);
    if (g == 8) return "allocators";
    if (g == 9) return "ck_inject";
    if (g == 10) return "ck_eject";
    if (g < 13) return $sformatf("link %0d core", g - 11);
    if (g < 15) return $sformatf("link %0d replay SRAM sleep", g - 13);
    if (g < 19) return $sformatf("idle counter %0d", POWER_PORTS[g-15]);
    if (g == 19) return "allocator idle counter";
    if (g == 20) return "power events";
    return "APB read register";
  endfunction

  function automatic string power_unit_name(input int u);
    string names[POWER_UNITS] = '{"router", "ck_inject", "ck_eject", "link 0", "link 1"};
    return names[u];
  endfunction

  // Traffic, then every connected port of both nodes in low power and every gate closed, then a
  // message that wakes the path and is checked by the model.
  task automatic test_power_gates();
    bit reached;
    ck_ref_msg m;
    // Every probe must see its clock run, or its SRAM awake, while there is traffic.
    power_edges = '{default: 0};
    power_count = 1;
    write_pwr_idle(64);
    fork
      traffic(0, num_messages, 0);
      traffic(1, num_messages, 0);
    join
    wait_finished(150000);
    wait_all_low(20000, reached);
    if (!reached) return;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int g = 0; g < POWER_GATES; g++) begin
        if (power_edges[n][g] == 0)
          fail($sformatf("node %0d %s: no clock edge seen under traffic", n, power_gate_name(g)));
      end
    end
    check_sleeping_links();
    repeat (POWER_SETTLE) @(posedge clk);

    power_edges   = '{default: 0};
    power_changes = '{default: 0};
    power_watch   = 1;
    repeat (POWER_WATCH) @(posedge clk);
    power_watch = 0;
    power_count = 0;

    for (int n = 0; n < NUM_NODES; n++) begin
      for (int g = 0; g < POWER_GATES; g++) begin
        if (power_edges[n][g] != 0)
          fail($sformatf("node %0d %s: %0d clock edges in %0d cycles of low power", n,
                         power_gate_name(g), power_edges[n][g], POWER_WATCH));
      end
      for (int u = 0; u < POWER_UNITS; u++) begin
        if (power_changes[n][u] != 0)
          fail($sformatf("node %0d %s: outputs changed in %0d cycles while gated", n,
                         power_unit_name(u), power_changes[n][u]));
      end
    end
    check_sleeping_links();

    m = send(0, 0, 256);
    wait_finished(20000);
    if (m.first_header_cycle == 0) fail("no header seen for the wake message");
    else $display("command to first flit from low power %0d cycles",
                  m.first_header_cycle - m.accept_cycle);
  endtask
