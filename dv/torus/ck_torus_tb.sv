// Torus of X x Y x Z cusk-ICN nodes joined by PHY models, checked against the reference model.
module ck_torus_tb;
  import ck_pkg::*;
  import ck_ref_pkg::*;
  import ck_torus_pkg::*;
  import ck_torus_probe_pkg::*;

  // One build serves every torus of up to NODES nodes. The size is chosen at run time, and
  // nodes beyond it stay in reset with their links unused.
  parameter int unsigned NODES = 9;

  localparam int unsigned RELEASE_LIMIT = 6;  // edges from reset release to a held access
  localparam int unsigned NUM_RINGS = 6 * MAX_NODES;
  localparam int unsigned IBUF_FLITS = 192;  // per input, the specification's

  // SIZE
  int unsigned X;
  int unsigned Y;
  int unsigned Z;
  int unsigned N;
  int unsigned DIMS[3];
  int unsigned latency;  // PHY and cable, each direction
  int unsigned plus_of[NODES][3];
  int unsigned minus_of[NODES][3];
  logic [NODES-1:0] node_present;
  logic [NODES-1:0] node_clk;  // stopped at nodes beyond the torus
  logic [2:0] dim_used;

  // SETTINGS
  string test;
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned msg_watchdog;
  longint unsigned progress_watchdog;
  int unsigned msg_timeout;
  bit adaptive;
  int unsigned warmup;
  int unsigned window_cycles;
  int unsigned error_one_in;
  int unsigned phy_error_one_in;
  int trace_link;  // node times 6 plus port, printed from trace_from for 400 cycles
  longint unsigned trace_from;
  string dump_file;
  int dump_node;
  longint unsigned dump_start;
  longint unsigned dump_cycles;

  // STATE
  logic clk;
  logic tb_rst_n;
  logic [NODES-1:0] node_rst_n;
  longint unsigned cycle;
  longint unsigned release_cycle[NODES];
  logic [NODES-1:0] node_rst_n_d;
  ck_ref_model model;
  ck_torus_env env_h;
  ck_ref_escape_mon esc;
  ck_ref_link_mon monitors[NODES*NUM_LINKS];
  ck_phy_tx_t [NUM_LINKS-1:0] phy_tx[NODES];
  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx[NODES];
  ck_phy_rx_t rx_plus[NODES][3];
  ck_phy_rx_t rx_back[NODES][3];  // from the PHY of node n in dimension d to its + neighbour
  logic irq[NODES];
  longint unsigned phy_words[NODES][3];
  longint unsigned phy_errors[NODES][3];
  int unsigned errors;
  logic [5:0] links_used;
  int unsigned node_errors[NODES];
  int unsigned host_errors[NODES];
  // Read beats, write beats, command stalls, no command, open sends summed, acceptance to send
  // completion summed, send completions
  longint unsigned host_activity[NODES][7];
  longint unsigned wall_start;
  bit memory_check;
  bit memory_checked[NODES];

  // STALL PROBES
  bit breakdown;
  bit occupancy;
  ck_probe_t probes[NODES];
  longint unsigned credit_waits[NUM_LINKS][3];  // VC-cycles: all, room downstream, slots full too
  typedef enum int unsigned {
    PLACE_WIRE,    // taken, header not yet in the input buffer
    PLACE_BUFFER,  // in the input buffer
    PLACE_BACK,    // freed, not yet returned upstream
    PLACE_IDLE,    // returned, not taken again
    CREDIT_PLACES
  } ck_credit_place_e;
  longint unsigned credit_place[NUM_LINKS][CREDIT_PLACES];  // credit-cycles per input link
  longint unsigned credit_cycles;  // cycles summed into credit_place
  ck_probe_count_t [NUM_LINKS-1:0][LINK_COUNTERS-1:0] credit_base[NODES];
  int unsigned credit_faults;

  // CLOCK AND WATCHDOGS
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random initial state can raise a gated clock at time zero, before the resets fall at time
  // one, so the design's assertions are switched on once the resets are low, ahead of the first
  // clock edge.
  initial begin
    $assertoff;
    #2;
    $asserton;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    node_rst_n_d <= node_rst_n;
    for (int n = 0; n < NODES; n++) begin
      if (node_rst_n[n] && !node_rst_n_d[n]) release_cycle[n] <= cycle;
    end
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test, max_cycles));
      finish_test();
    end
  end

  // Per message and for the whole machine, checked every 256 cycles. Expiry of either fails the
  // test. A message that a reset allows to be lost must still get its send completion when
  // MSG_TIMEOUT is set, unless its own node was reset.
  always @(posedge clk) begin
    if (model != null && cycle[7:0] == '0 && cycle != 0) begin
      ck_ref_msg stuck;
      stuck = null;
      foreach (model.open_msgs[id]) begin
        if (!model.open_msgs[id].free && cycle - model.open_msgs[id].accept_cycle > msg_watchdog) begin
          stuck = model.open_msgs[id];
          break;
        end
      end
      if (stuck == null && msg_timeout != 0) begin
        foreach (model.unsent[id]) begin
          if (cycle - model.unsent[id].accept_cycle > msg_watchdog) begin
            stuck = model.unsent[id];
            break;
          end
        end
      end
      if (stuck != null) begin
        fail($sformatf("watchdog: %s unfinished %0d cycles after acceptance, %s", stuck.name(),
                       cycle - stuck.accept_cycle, progress_of(stuck)));
        finish_test();
      end
      if ((env_h.created != model.finished_count || model.unsent.size() != 0) &&
          cycle - model.last_progress > progress_watchdog) begin
        fail($sformatf("watchdog: no packet delivered and no completion for %0d cycles, %0d messages open, %0d without send completion",
                       cycle - model.last_progress, env_h.created - model.finished_count,
                       model.unsent.size()));
        stuck = oldest_waiting();
        if (stuck != null)
          fail($sformatf("watchdog: oldest waiting is %s, accepted at cycle %0d, %s", stuck.name(),
                         stuck.accept_cycle, progress_of(stuck)));
        finish_test();
      end
    end
  end

  function automatic ck_ref_msg oldest_waiting();
    ck_ref_msg oldest;
    oldest = null;
    foreach (model.unsent[id]) begin
      if (oldest == null || model.unsent[id].accept_cycle < oldest.accept_cycle)
        oldest = model.unsent[id];
    end
    foreach (model.open_msgs[id]) begin
      if (oldest == null || model.open_msgs[id].accept_cycle < oldest.accept_cycle)
        oldest = model.open_msgs[id];
    end
    return oldest;
  endfunction

  function automatic string progress_of(input ck_ref_msg m);
    int unsigned seen;
    if (!m.accepted) return "command not taken";
    if (m.first_header_cycle == 0) return "no packet sent (not issued)";
    seen = 0;
    for (int k = 0; k < m.packets; k++) seen += m.packet_seen[k];
    return $sformatf("first packet sent at cycle %0d, %0d of %0d payload packets seen, send %s, receive %s",
                     m.first_header_cycle, seen, m.packets,
                     m.send_done ? m.send_status.name() : "open",
                     m.recv_done ? m.recv_status.name() : "open");
  endfunction

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $display("%%Error: tb cycle %0d: %s", cycle, what);
  endfunction

  // NODES AND CABLES
  // The + link of each node is cabled to the - link of its neighbour at coordinate + 1 mod k.
  function automatic int unsigned neighbour(input int unsigned n, input int unsigned d,
                                            input int step);
    int unsigned c[3];
    c = '{n % X, (n / X) % Y, n / (X * Y)};
    c[d] = (c[d] + DIMS[d] + step) % DIMS[d];
    return c[0] + X * (c[1] + Y * c[2]);
  endfunction

  function automatic int unsigned plus_neighbour(input int unsigned n, input int unsigned d);
    return neighbour(n, d, 1);
  endfunction

  function automatic int unsigned minus_neighbour(input int unsigned n, input int unsigned d);
    return neighbour(n, d, -1);
  endfunction

  // A node beyond the torus and its cables get no clock, so that a small torus costs little
  // in a build of many nodes.
  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign node_clk[n] = clk && node_present[n];

    ck_torus_node u_node (
        .clk       (node_clk[n]),
        .rst_n     (node_rst_n[n]),
        .node_index(n),
        .phy_tx    (phy_tx[n]),
        .phy_rx    (phy_rx[n]),
        .irq       (irq[n]),
        .probe     (probes[n])
    );

    for (genvar d = 0; d < 3; d++) begin : g_dim
      ck_phy_tx_t a_tx;
      ck_phy_tx_t b_tx;
      logic used;
      assign used = node_present[n] && dim_used[d];
      assign a_tx = used ? phy_tx[n][2*d] : '0;
      assign b_tx = used ? phy_tx[plus_of[n][d]][2*d+1] : '0;

      ck_phy_bfm u_phy (
          .clk  (node_clk[n]),
          .rst_n(tb_rst_n),
          .a_tx (a_tx),
          .a_rx (rx_plus[n][d]),
          .b_tx (b_tx),
          .b_rx (rx_back[n][d])
      );

      always @(posedge clk) begin
        if (!tb_rst_n) u_phy.latency = latency;
        u_phy.error_one_in[0] = phy_error_one_in;
        u_phy.error_one_in[1] = phy_error_one_in;
        phy_words[n][d]  = u_phy.word_count[0] + u_phy.word_count[1];
        phy_errors[n][d] = u_phy.error_count[0] + u_phy.error_count[1];
      end
    end

    always_comb begin
      for (int d = 0; d < 3; d++) begin
        logic used;
        used = node_present[n] && dim_used[d];
        phy_rx[n][2*d]   = used ? rx_plus[n][d] : '0;
        phy_rx[n][2*d+1] = used ? rx_back[minus_of[n][d]][d] : '0;
      end
    end

    always @(posedge clk) begin
      if (memory_check && !memory_checked[n]) begin
        u_node.check_memory();
        memory_checked[n] = 1;
      end
      node_errors[n] = u_node.errors;
      host_errors[n] = u_node.u_mem.errors + u_node.u_apb.errors + u_node.u_cmd.errors;
      host_activity[n] = '{u_node.u_mem.read_beats, u_node.u_mem.write_beats,
                           u_node.cmd_stall_cycles, u_node.cmd_empty_cycles,
                           u_node.sends_open_sum, u_node.send_wait_sum,
                           u_node.send_done_count};
    end

    // Activity of one node for power, between a start cycle and a stop cycle
`ifdef CK_TORUS_DUMP
    initial begin
      wait (cycle != 0);
      if (dump_node == n && dump_file != "") begin
        wait (cycle >= dump_start);
        $dumpfile(dump_file);
        $dumpvars(0, u_node.u_dut);
        $display("dump of node %0d to %s from cycle %0d", n, dump_file, cycle);
        wait (cycle >= dump_start + dump_cycles);
        $dumpflush;
        $dumpoff;
        $display("dump of node %0d stopped at cycle %0d", n, cycle);
      end
    end
`endif
  end

  // LINK MONITORS
  // Every word a node sends is decoded, and each escape ring is summed once a cycle.
  always @(posedge clk) begin
    if (model != null) begin
      model.now = cycle;
      for (int n = 0; n < N; n++) begin
        if (!node_rst_n[n]) continue;
        for (int l = 0; l < NUM_LINKS; l++) begin
          if (phy_tx[n][l].valid !== 1'b1) continue;
          if (!links_used[l]) fail($sformatf("node %0d sends on unconnected link %0d", n, l));
          else monitors[n*NUM_LINKS+l].observe(phy_tx[n][l].word, cycle);
        end
      end
      esc.check(cycle);
    end
  end

  // DOWNSTREAM ROOM OF ONE NODE
  // The links of node room_node are decoded at its own PHY ports: packets sent from the headers
  // on phy_tx, packets credited back from the counters on phy_rx. Each cycle's totals are kept
  // for ROOM_HISTORY cycles, so that a check can leave out what the router has not seen yet.
  localparam int unsigned ROOM_HISTORY = 1024;
  typedef enum int {
    ROOM_OTHER,    // out of sequence, as in a replay
    ROOM_CONTROL,
    ROOM_HEADER,
    ROOM_PAYLOAD
  } ck_room_word_e;
  typedef struct {
    logic [7:0] next_seq;
    int unsigned remaining;  // payload flits still to come
  } ck_room_stream_t;
  int room_node;  // -1 for none
  ck_room_stream_t room_stream[2][NUM_LINKS];  // transmit, receive
  logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] room_counter[NUM_LINKS];
  longint unsigned room_sent[NUM_LINKS][ROOM_HISTORY];  // by cycle modulo ROOM_HISTORY
  longint unsigned room_credited[NUM_LINKS][ROOM_HISTORY];
  longint unsigned room_last_header[NUM_LINKS];  // cycle of the header before, per link
  longint unsigned room_stray;

  function automatic ck_room_word_e room_decode(input int unsigned direction, input int unsigned l,
                                                input ck_phy_word_t word);
    logic [31:0] data_crc;
    ck_hdr_flit_t header;
    data_crc = ck_ref_crc::data(word.data);
    if (ck_ref_crc::finish(data_crc, 8'd0, WK_CTRL) == word.side) return ROOM_CONTROL;
    if (ck_ref_crc::finish(data_crc, room_stream[direction][l].next_seq, WK_SEQ) != word.side &&
        ck_ref_crc::finish(data_crc, room_stream[direction][l].next_seq, WK_POISON) != word.side)
    begin
      room_stray++;
      return ROOM_OTHER;
    end
    room_stream[direction][l].next_seq++;
    if (room_stream[direction][l].remaining != 0) begin
      room_stream[direction][l].remaining--;
      return ROOM_PAYLOAD;
    end
    header = ck_hdr_flit_t'(word.data);
    room_stream[direction][l].remaining = int'(header.hdr.route.len);
    return ROOM_HEADER;
  endfunction

  // Packets freed since the last counter of link l, over all VCs
  function automatic int unsigned room_freed(input int unsigned l, input ck_link_region_t region);
    int unsigned total;
    total = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [CREDIT_CNT_W-1:0] change;
      change = region.credit[v] - room_counter[l][v];
      if (change > 4'd10)
        fail($sformatf("node %0d link %0d VC %0d credit counter moved by %0d", room_node, l, v,
                       change));
      total += int'(change);
    end
    room_counter[l] = region.credit;
    return total;
  endfunction

  function automatic longint unsigned room_sent_at(input int unsigned l,
                                                   input longint unsigned when);
    return room_sent[l][when%ROOM_HISTORY];
  endfunction

  function automatic longint unsigned room_credited_at(input int unsigned l,
                                                       input longint unsigned when);
    return room_credited[l][when%ROOM_HISTORY];
  endfunction

  // Credits of a cycle are counted before its headers, and a header is shown to the test before
  // it is counted.
  always @(posedge clk) begin
    if (model != null && room_node >= 0 && node_rst_n[room_node]) begin
      int unsigned slot;
      int unsigned last;
      slot = int'(cycle % ROOM_HISTORY);
      last = int'((cycle + ROOM_HISTORY - 1) % ROOM_HISTORY);
      for (int l = 0; l < NUM_LINKS; l++) begin
        ck_phy_rx_t rx;
        room_credited[l][slot] = room_credited[l][last];
        rx = phy_rx[room_node][l];
        if (!links_used[l] || rx.valid !== 1'b1) continue;
        // Headers and link-control words carry the link region in the same bits
        if (room_decode(1, l, rx.word) inside {ROOM_CONTROL, ROOM_HEADER}) begin
          ck_link_region_t region;
          region = ck_link_region_t'(rx.word.data[LINK_REGION_LSB+:LINK_REGION_W]);
          room_credited[l][slot] += room_freed(l, region);
        end
      end
      for (int l = 0; l < NUM_LINKS; l++) begin
        ck_phy_tx_t tx;
        room_sent[l][slot] = room_sent[l][last];
        tx = phy_tx[room_node][l];
        if (!links_used[l] || tx.valid !== 1'b1) continue;
        if (room_decode(0, l, tx.word) == ROOM_HEADER) begin
          room_header(l, ck_hdr_flit_t'(tx.word.data));
          room_sent[l][slot]++;
          room_last_header[l] = cycle;
        end
      end
    end
  end

  // CREDIT WAITS AGAINST DOWNSTREAM ROOM
  // A VC that waits on credits is compared with the input buffer it feeds. Room for a maximum
  // packet there means the packet slot credits, not the flits, held the packet back.
  always @(posedge clk) begin
    if (breakdown && model != null) begin
      for (int n = 0; n < N; n++) begin
        for (int l = 0; l < NUM_LINKS; l++) begin
          int unsigned waits;
          int unsigned partner;
          int unsigned free_flits;
          if (!links_used[l]) continue;
          waits = $countones(probes[n].credit_wait[l]);
          if (waits == 0) continue;
          partner = l % 2 == 0 ? plus_of[n][l/2] : minus_of[n][l/2];
          free_flits = IBUF_FLITS - int'(probes[partner].held_flits[l^1]);
          credit_waits[l][0] += waits;
          if (free_flits >= MAX_PKT_FLITS) begin
            credit_waits[l][1] += waits;
            if (probes[partner].used_slots[l^1] >= 16'(CK_CFG_DEFAULT.ibuf_credits))
              credit_waits[l][2] += waits;
          end
        end
      end
    end
  end

  // WHERE EACH LINK'S CREDITS ARE
  // Every packet credit of a link input is in one place: taken and on its way (router output,
  // link, PHY), in the input buffer, freed and on its way back, or idle at the upstream output.
  // Each place is the difference of two event counts since the network was last quiet, so only
  // levels are summed, and only inside a measured window.
  function automatic void mark_credits_quiet();
    for (int n = 0; n < N; n++) credit_base[n] = probes[n].link;
  endfunction

  always @(posedge clk) begin
    if (breakdown && model != null && model.measuring) begin
      credit_cycles++;
      for (int n = 0; n < N; n++) begin
        for (int p = 0; p < NUM_LINKS; p++) begin
          int unsigned up;
          int level[CREDIT_PLACES];
          int taken;
          int returned;
          int arrived;
          int freed;
          if (!links_used[p]) continue;
          up = p % 2 == 0 ? plus_of[n][p/2] : minus_of[n][p/2];
          taken = int'(probes[up].link[p^1][LINK_TAKEN] - credit_base[up][p^1][LINK_TAKEN]);
          returned = int'(probes[up].link[p^1][LINK_RETURNED] - credit_base[up][p^1][LINK_RETURNED]);
          arrived = int'(probes[n].link[p][LINK_ARRIVED] - credit_base[n][p][LINK_ARRIVED]);
          freed = int'(probes[n].link[p][LINK_FREED] - credit_base[n][p][LINK_FREED]);
          level[PLACE_WIRE] = taken - arrived;
          level[PLACE_BUFFER] = arrived - freed;
          level[PLACE_BACK] = freed - returned;
          level[PLACE_IDLE] = int'(CK_CFG_DEFAULT.ibuf_credits) - (taken - returned);
          foreach (level[k]) begin
            if (level[k] < 0 || level[k] > int'(CK_CFG_DEFAULT.ibuf_credits)) begin
              if (credit_faults++ < 5)
                fail($sformatf("credit count of node %0d input %0d: %0d taken, %0d arrived, %0d freed, %0d returned",
                               n, p, taken, arrived, freed, returned));
              break;
            end
            credit_place[p][k] += longint'(level[k]);
          end
        end
      end
    end
  end

  // SETUP
  function automatic int unsigned ring_index(input int unsigned n, input int unsigned l);
    int unsigned c[3];
    int unsigned d;
    int unsigned rest;
    c = '{n % X, (n / X) % Y, n / (X * Y)};
    d = l / 2;
    case (d)
      0: rest = c[1] + Y * c[2];
      1: rest = c[0] + X * c[2];
      default: rest = c[0] + X * c[1];
    endcase
    return l * MAX_NODES + rest;
  endfunction

  function automatic void build_monitors();
    esc = new(N * NUM_LINKS, NUM_RINGS);
    model.esc = esc;
    links_used = '0;
    for (int d = 0; d < 3; d++) if (DIMS[d] > 1) links_used[2*d+:2] = 2'b11;
    for (int n = 0; n < NODES; n++) begin
      for (int d = 0; d < 3; d++) begin
        plus_of[n][d]  = n < N ? plus_neighbour(n, d) : 0;
        minus_of[n][d] = n < N ? minus_neighbour(n, d) : 0;
      end
    end
    for (int n = 0; n < N; n++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        int unsigned link;
        link = n * NUM_LINKS + l;
        monitors[link] = new(n, l, model);
        monitors[link].train_restarts = 0;
        if (link == trace_link) begin
          monitors[link].trace_from = trace_from;
          monitors[link].trace_to = trace_from + 400;
        end
        if (!links_used[l]) continue;
        monitors[link].esc = esc;
        esc.add_link(link, ring_index(n, l));
      end
    end

    // A direction carries back the credits of the link that feeds its own input
    for (int n = 0; n < N; n++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        int unsigned d;
        int unsigned partner;
        if (!links_used[l]) continue;
        d = l / 2;
        partner = l % 2 == 0 ? plus_neighbour(n, d) : minus_neighbour(n, d);
        monitors[n*NUM_LINKS+l].esc_link = int'(partner * NUM_LINKS + (l ^ 1));
      end
    end
  endfunction


  // REGISTER ACCESS
  task automatic wait_apb_idle();
    for (int n = 0; n < N; n++) while (!env_h.apb_idle(n)) @(posedge clk);
  endtask

  task automatic read_reg(input int unsigned n, input logic [15:0] addr,
                          output logic [31:0] value);
    ck_torus_apb_op op;
    op = env_h.apb(n, 0, addr);
    while (!op.done) @(posedge clk);
    value = op.rdata;
  endtask

  function automatic bit all_up(input logic [31:0] status);
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (links_used[l] && status[3*l+:2] != 2'(LINK_UP) && status[3*l+:2] != 2'd3) return 0;
    end
    return 1;
  endfunction

  task automatic wait_links_up(input int unsigned n);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      repeat (50) @(posedge clk);
      read_reg(n, REG_LINK_STATUS, status);
      if (cycle - start > 40000) begin
        fail($sformatf("node %0d links not up, LINK_STATUS %h", n, status));
        finish_test();
      end
    end while (!all_up(status));
  endtask

  task automatic wait_all_links_up();
    for (int n = 0; n < N; n++) wait_links_up(n);
  endtask

  // Resets change by nonblocking assignment, so every model samples the old value at that edge.
  task automatic reset_all(input int cycles);
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (cycles) @(posedge clk);
    tb_rst_n   <= 1'b1;
    node_rst_n <= node_present;
  endtask

  task automatic bring_up();
    reset_all(20);
    repeat (5) @(posedge clk);
    for (int n = 0; n < N; n++) env_h.program_node(n, adaptive, msg_timeout, links_used);
    wait_apb_idle();
    wait_all_links_up();
    $display("cycle %0d: %0d nodes up", cycle, N);
  endtask

  task automatic check_counter(input int unsigned n, input int unsigned index,
                               input int unsigned low, input int unsigned high,
                               input string what);
    logic [31:0] value;
    read_reg(n, REG_NI_CNT + 16'(4 * index), value);
    $display("node %0d %s counter: %0d", n, what, value);
    if (value < low || value > high)
      fail($sformatf("node %0d %s counter %0d, expected %0d to %0d", n, what, value, low, high));
  endtask

  // END OF TEST
  function automatic int unsigned total_errors();
    int unsigned total;
    total = errors + model.errors + env_h.errors + esc.errors;
    for (int n = 0; n < N; n++) total += node_errors[n] + host_errors[n];
    return total;
  endfunction

  task automatic wait_finished(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!env_h.traffic_done() || model.finished_count != env_h.created) begin
      repeat (100) @(posedge clk);
      if (total_errors() > 100) begin
        fail("stopped early after too many errors");
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("%0d of %0d messages unfinished after %0d cycles",
                       env_h.created - model.finished_count, env_h.created, limit));
        break;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  function automatic void report();
    longint unsigned headers;
    longint unsigned duplicates;
    longint unsigned words;
    longint unsigned injected;
    headers = 0;
    duplicates = 0;
    words = 0;
    injected = 0;
    foreach (monitors[k]) begin
      if (monitors[k] == null) continue;
      headers += monitors[k].headers;
      duplicates += monitors[k].duplicate_words;
    end
    for (int n = 0; n < N; n++) for (int d = 0; d < 3; d++) begin
      words += phy_words[n][d];
      injected += phy_errors[n][d];
    end
    $display("messages %0d, finished %0d, packets delivered %0d, link headers %0d, replayed words %0d",
             model.messages.size(), model.finished_count, model.delivered_packets, headers,
             duplicates);
    $display("link words %0d, words with injected errors %0d, NACKs %0d, sequence gaps %0d, timeouts %0d",
             words, injected, model.nack_count, model.seq_gap_count, model.timeout_count);
    $display("escape: %0d ring entries, %0d adaptive drops (%0d to an empty buffer), peak ring occupancy %0d packets",
             esc.entries, esc.drops, esc.drops_at_empty, esc.max_peak());
  endfunction

  task automatic finish_test();
    int unsigned total;
    real seconds;
    model.final_check();
    memory_check = 1;
    repeat (2) @(posedge clk);
    report();
    total = total_errors();
    seconds = real'(wall_clock() - wall_start);
    if (seconds > 0)
      $display("speed: %0d cycles in %0.0f s, %0.1f cycles per second (%0d nodes)", cycle, seconds,
               real'(cycle) / seconds, N);
    $display("test %s: %0d errors in %0d cycles", test, total, cycle);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
    forever @(posedge clk);
  endtask

  function automatic longint unsigned wall_clock();
    int fd;
    longint unsigned value;
    value = 0;
    fd = $fopen("/proc/uptime", "r");
    if (fd != 0) begin
      real up;
      void'($fscanf(fd, "%f", up));
      value = longint'(up);
      $fclose(fd);
    end
    return value;
  endfunction

  `include "ck_torus_tests.svh"

  // MAIN
  initial begin
    // Drive the resets high first, so that their fall is an edge for the asynchronous resets.
    tb_rst_n   = 1'b1;
    node_rst_n = '1;
    #1;
    tb_rst_n   = 1'b0;
    node_rst_n = '0;
    cycle      = 0;
    errors     = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("msg_watchdog=%d", msg_watchdog)) msg_watchdog = 100_000;
    if (!$value$plusargs("progress_watchdog=%d", progress_watchdog)) progress_watchdog = 20_000;
    if (!$value$plusargs("timeout=%d", msg_timeout)) msg_timeout = 0;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 20000;
    if (!$value$plusargs("error_one_in=%d", error_one_in)) error_one_in = 0;
    if (!$value$plusargs("trace_link=%d", trace_link)) trace_link = -1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("dump=%s", dump_file)) dump_file = "";
    if (!$value$plusargs("dump_node=%d", dump_node)) dump_node = 0;
    if (!$value$plusargs("dump_start=%d", dump_start)) dump_start = 0;
    if (!$value$plusargs("dump_cycles=%d", dump_cycles)) dump_cycles = 10000;
    if (!$value$plusargs("x=%d", X)) X = 3;
    if (!$value$plusargs("y=%d", Y)) Y = 3;
    if (!$value$plusargs("z=%d", Z)) Z = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 20;
    DIMS = '{X, Y, Z};
    N = X * Y * Z;
    if (N > NODES || N < 2) $fatal(1, "a %0d x %0d x %0d torus does not fit this build of %0d nodes", X, Y, Z, NODES);
    for (int n = 0; n < NODES; n++) node_present[n] = n < N;
    for (int d = 0; d < 3; d++) dim_used[d] = DIMS[d] > 1;
    adaptive = $test$plusargs("adaptive");
    breakdown = $test$plusargs("breakdown");
    occupancy = $test$plusargs("occupancy");
    credit_waits = '{default: 0};
    credit_place = '{default: 0};
    credit_cycles = 0;
    credit_faults = 0;
    phy_error_one_in = 0;
    room_node = -1;
    room_stray = 0;
    room_sent = '{default: 0};
    room_credited = '{default: 0};
    room_counter = '{default: '0};
    room_last_header = '{default: 0};
    for (int direction = 0; direction < 2; direction++) begin
      for (int l = 0; l < NUM_LINKS; l++) room_stream[direction][l] = '{next_seq: '0, remaining: 0};
    end
    void'($urandom(seed));
    wall_start = wall_clock();
    $display("test %s seed %0d, %0d x %0d x %0d torus, PHY latency %0d each way", test, seed, X,
             Y, Z, latency);

    model = new(N);
    env_h = new(model, X, Y, Z);
    ck_torus_pkg::env = env_h;
    build_monitors();
    configure();
    bring_up();
    run_test();
    finish_test();
  end

endmodule
