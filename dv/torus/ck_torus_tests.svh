// TEST SETTINGS
// Host back-pressure, connections and traffic of each test, before bring-up.
function automatic void configure();
  int unsigned conns;
  int unsigned window;
  int unsigned value;
  if (!$value$plusargs("conns=%d", conns)) conns = 4;
  if (!$value$plusargs("conn_window=%d", window)) window = 16;
  env_h.set_conns(conns, window, $test$plusargs("overcommit"));
  if ($value$plusargs("max_bytes=%d", value)) env_h.max_bytes = value;
  if ($value$plusargs("eager_max=%d", value)) env_h.eager_max = value;
  if (!$value$plusargs("messages=%d", env_h.messages_per_node)) env_h.messages_per_node = 20;
  if ($value$plusargs("offered_pct=%d", value)) env_h.offer_bisection(value, saturation_rate());
  else if ($value$plusargs("load_pct=%d", value)) env_h.offer_injection(value);
  else if (test == "power") env_h.offer_injection(40);
  if ($value$plusargs("pwr_idle=%d", value)) env_h.pwr_idle = value;
  else if (test == "power") env_h.pwr_idle = 256;
  configure_pattern();
  if ($test$plusargs("backpressure")) begin
    env_h.host_random   = 1;
    env_h.mem_ready_pct = 50;
    env_h.mem_valid_pct = 40;
    env_h.mem_latency   = 30;
    env_h.cmd_valid_pct = 40;
    env_h.cpl_ready_pct = 30;
  end
  $display("connections per pair %0d, window %0d, eager up to %0d bytes, messages up to %0d, PWR_IDLE %0d",
           env_h.conns_per_pair, env_h.window, env_h.eager_max, env_h.max_bytes, env_h.pwr_idle);
endfunction

// Destinations of the random and load traffic. A pattern that the torus cannot take stops the
// run, so that a row never passes with traffic other than the one it names.
function automatic void configure_pattern();
  string name;
  int unsigned value;
  if (!$value$plusargs("pattern=%s", name)) name = "uniform";
  case (name)
    "uniform": env_h.pattern = PATTERN_UNIFORM;
    "tornado": env_h.pattern = PATTERN_TORNADO;
    "transpose": env_h.pattern = PATTERN_TRANSPOSE;
    "complement": env_h.pattern = PATTERN_COMPLEMENT;
    "neighbour": env_h.pattern = PATTERN_NEIGHBOUR;
    "hotspot": env_h.pattern = PATTERN_HOTSPOT;
    default: $fatal(1, "unknown traffic pattern %s", name);
  endcase
  if (env_h.pattern == PATTERN_TRANSPOSE && X != Y)
    $fatal(1, "transpose traffic needs rings of one size in X and Y, not %0d and %0d", X, Y);
  if ($value$plusargs("hot_node=%d", value)) env_h.hot_node = value;
  if ($value$plusargs("hot_pct=%d", value)) env_h.hot_pct = value;
  if (env_h.hot_node >= N) $fatal(1, "hot node %0d outside the torus", env_h.hot_node);
  $display("traffic pattern %s%s, %0d of %0d nodes send", env_h.pattern.name(),
           env_h.pattern == PATTERN_HOTSPOT ?
               $sformatf(" (%0d %% of messages to node %0d)", env_h.hot_pct, env_h.hot_node) : "",
           senders(), N);
endfunction

function automatic int unsigned senders();
  int unsigned count;
  count = 0;
  for (int n = 0; n < N; n++) count += !env_h.silent(n);
  return count;
endfunction

task automatic run_test();
  case (test)
    "random": test_random();
    "load": test_load();
    "power": test_power();
    "rdv_reorder": test_rdv_reorder();
    "eager_after_rdv": test_eager_after_rdv();
    "tracker_full": test_tracker_full();
    "old_gen": test_old_gen();
    "escape_drop": test_escape_drop();
    "adapt_room": test_adapt_room();
    "resets": test_resets();
    "transit_reset": test_transit_reset();
    default: fail($sformatf("unknown test %s", test));
  endcase
endtask

// RANDOM MIX
task automatic test_random();
  env_h.traffic = TRAFFIC_RANDOM;
  wait_finished(max_cycles);
endtask

// THROUGHPUT
// Channels crossing the smallest bisection in each direction: a cut across an even ring of k
// nodes crosses 2 N / k channels each way.
function automatic int unsigned bisection_channels();
  int unsigned best;
  best = 0;
  for (int d = 0; d < 3; d++) begin
    if (DIMS[d] >= 2 && DIMS[d] % 2 == 0 && (best == 0 || 2 * N / DIMS[d] < best))
      best = 2 * N / DIMS[d];
  end
  return best;
endfunction

// Flits per cycle per node that saturate the bisection under uniform random traffic.
function automatic real saturation_rate();
  real half;
  half = real'(N) / 2.0;
  return real'(bisection_channels()) * real'(N - 1) / (half * half);
endfunction

// Counters of every node at the start and end of a window: link flits per port from the
// monitors, router port counters, and host port activity.
typedef struct {
  longint unsigned link_flits[NODES][NUM_LINKS];
  logic [31:0] port[NODES][NUM_PORTS][3];  // flit_out, escape_entry, stall
  longint unsigned host[NODES][7];
  longint unsigned cycle;
  ck_probe_t probe[NODES];
  longint unsigned credit[NUM_LINKS][3];
  longint unsigned place[NUM_LINKS][CREDIT_PLACES];
  longint unsigned place_cycles;
} ck_torus_sample_t;

task automatic sample(output ck_torus_sample_t snap);
  ck_torus_apb_op ops[NODES][NUM_PORTS][3];
  for (int n = 0; n < N; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < 3; c++) ops[n][p][c] = env_h.apb(n, 0, REG_PORT_CNT + 16'(16 * p + 4 * c));
    end
  end
  snap.cycle = cycle;
  snap.host = host_activity;
  snap.probe = probes;
  snap.credit = credit_waits;
  snap.place = credit_place;
  snap.place_cycles = credit_cycles;
  for (int n = 0; n < N; n++) begin
    for (int l = 0; l < NUM_LINKS; l++) snap.link_flits[n][l] = monitors[n*NUM_LINKS+l].flits;
  end
  for (int n = 0; n < N; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < 3; c++) begin
        while (!ops[n][p][c].done) @(posedge clk);
        snap.port[n][p][c] = ops[n][p][c].rdata;
      end
    end
  end
endtask

// Where the load goes: link use per port, the host outputs, input stalls and the host side.
function automatic void load_report(input ck_torus_sample_t first, input ck_torus_sample_t last);
  string names[NUM_PORTS] = '{"X+", "X-", "Y+", "Y-", "Z+", "Z-", "H0", "H1"};
  real cycles;
  string line;
  cycles = real'(last.cycle - first.cycle);
  $display("per port, mean over nodes (max): link flits per cycle, router flit_out per cycle, input stall per cycle, escape entries");
  for (int p = 0; p < NUM_PORTS; p++) begin
    real link_sum;
    real link_max;
    real out_sum;
    real out_max;
    real stall_sum;
    real stall_max;
    longint unsigned escapes;
    link_sum = 0.0;
    link_max = 0.0;
    out_sum = 0.0;
    out_max = 0.0;
    stall_sum = 0.0;
    stall_max = 0.0;
    escapes = 0;
    for (int n = 0; n < N; n++) begin
      real value;
      if (p < NUM_LINKS) begin
        value = real'(last.link_flits[n][p] - first.link_flits[n][p]) / cycles;
        link_sum += value;
        if (value > link_max) link_max = value;
      end
      value = real'(32'(last.port[n][p][0] - first.port[n][p][0])) / cycles;
      out_sum += value;
      if (value > out_max) out_max = value;
      value = real'(32'(last.port[n][p][2] - first.port[n][p][2])) / cycles;
      stall_sum += value;
      if (value > stall_max) stall_max = value;
      escapes += 32'(last.port[n][p][1] - first.port[n][p][1]);
    end
    if (p < NUM_LINKS && !links_used[p]) continue;
    line = p < NUM_LINKS ? $sformatf("link %0.3f (%0.3f), ", link_sum / N, link_max) : "";
    $display("  %s: %sflit_out %0.3f (%0.3f), stall %0.3f (%0.3f), escape entries %0d", names[p],
             line, out_sum / N, out_max, stall_sum / N, stall_max, escapes);
  end
  begin
    real values[5];
    real lowest[5];
    for (int k = 0; k < 5; k++) begin
      values[k] = 0.0;
      lowest[k] = 1.0e9;
    end
    for (int n = 0; n < N; n++) begin
      for (int k = 0; k < 5; k++) begin
        real value;
        value = real'(last.host[n][k] - first.host[n][k]) / cycles;
        values[k] += value;
        if (value < lowest[k]) lowest[k] = value;
      end
    end
    $display("host, mean over nodes (min): AXI read beats %0.3f (%0.3f), write beats %0.3f (%0.3f) per cycle",
             values[0] / N, lowest[0], values[1] / N, lowest[1]);
    $display("host, mean over nodes: command port stalled %0.1f %% and empty %0.1f %% of cycles, %0.1f messages issued or queued without send completion",
             100.0 * values[2] / N, 100.0 * values[3] / N, values[4] / N);
  end
endfunction

// STALL BREAKDOWN
// Cycles in which a head packet waits at a router input, by what kept it there, as a share of
// all cycles and the mean over nodes. Sending means the input is joined to an output and reads
// a flit, so only the other columns are throughput lost at that input.
function automatic real probe_delta(input ck_torus_sample_t first, input ck_torus_sample_t last,
                                    input int unsigned n, input int p, input int unsigned index);
  if (p < 0) return real'(32'(last.probe[n].node[index] - first.probe[n].node[index]));
  return real'(32'(last.probe[n].port[p][index] - first.probe[n].port[p][index]));
endfunction

function automatic void breakdown_report(input ck_torus_sample_t first,
                                         input ck_torus_sample_t last);
  string names[NUM_PORTS] = '{"X+", "X-", "Y+", "Y-", "Z+", "Z-", "H0", "H1"};
  real cycles;
  real total[IN_COUNTERS];
  cycles = real'(last.cycle - first.cycle);
  foreach (total[k]) total[k] = 0.0;
  $display("stall breakdown per router input, %% of cycles, mean over nodes");
  $display("  port  waiting  granted  sending  send-stalled  no-VC  lost-SA  out-joined  out-held  hold-rule  clock-off  other");
  for (int p = 0; p < NUM_PORTS; p++) begin
    real value[IN_COUNTERS];
    if (p < NUM_LINKS && !links_used[p]) continue;
    foreach (value[k]) begin
      value[k] = 0.0;
      for (int n = 0; n < N; n++) value[k] += probe_delta(first, last, n, p, k);
      value[k] = value[k] / real'(N) / cycles;
      if (p < NUM_LINKS) total[k] += value[k];
    end
    $display("  %-4s %8.1f %8.1f %8.1f %13.1f %6.1f %8.1f %11.1f %9.1f %10.1f %10.1f %6.1f", names[p],
             100.0 * value[IN_WAITING], 100.0 * value[IN_GRANTED], 100.0 * value[IN_SENDING],
             100.0 * value[IN_SEND_STALLED], 100.0 * value[IN_NO_VC], 100.0 * value[IN_LOST],
             100.0 * value[IN_JOINED], 100.0 * value[IN_HELD], 100.0 * value[IN_HOLD_RULE],
             100.0 * value[IN_CLOCK_OFF], 100.0 * value[IN_OTHER]);
  end
  begin
    real links;
    links = real'($countones(links_used));
    $display("  %-4s %8.1f %8.1f %8.1f %13.1f %6.1f %8.1f %11.1f %9.1f %10.1f %10.1f %6.1f", "link",
             100.0 * total[IN_WAITING] / links, 100.0 * total[IN_GRANTED] / links,
             100.0 * total[IN_SENDING] / links, 100.0 * total[IN_SEND_STALLED] / links,
             100.0 * total[IN_NO_VC] / links, 100.0 * total[IN_LOST] / links,
             100.0 * total[IN_JOINED] / links, 100.0 * total[IN_HELD] / links,
             100.0 * total[IN_HOLD_RULE] / links, 100.0 * total[IN_CLOCK_OFF] / links,
             100.0 * total[IN_OTHER] / links);
  end

  // Heads without an output VC
  $display("heads without an output VC per input, mean per cycle, by the VC they need");
  $display("  port  dateline  adaptive  escape  escape-entry  eject  choice-pending");
  for (int p = 0; p < NUM_PORTS; p++) begin
    real value[IN_COUNTERS];
    if (p < NUM_LINKS && !links_used[p]) continue;
    for (int k = VC_DATELINE; k <= VC_CHOICE; k++) begin
      value[k] = 0.0;
      for (int n = 0; n < N; n++) value[k] += probe_delta(first, last, n, p, k);
      value[k] = value[k] / real'(N) / cycles;
    end
    $display("  %-4s %9.3f %9.3f %7.3f %13.3f %6.3f %15.3f", names[p], value[VC_DATELINE],
             value[VC_ADAPTIVE], value[VC_ESCAPE], value[VC_ESCAPE_ENTRY], value[VC_EJECT],
             value[VC_CHOICE]);
  end

  // Credit waits against the room downstream
  $display("VCs waiting on credits per output link, mean per cycle, and the share with a maximum packet free downstream (all %0d packet slots in use)",
           CK_CFG_DEFAULT.ibuf_credits);
  for (int l = 0; l < NUM_LINKS; l++) begin
    real waits;
    real room;
    real full;
    if (!links_used[l]) continue;
    waits = real'(last.credit[l][0] - first.credit[l][0]);
    room = real'(last.credit[l][1] - first.credit[l][1]);
    full = real'(last.credit[l][2] - first.credit[l][2]);
    $display("  %s: %0.3f, %0.1f %% (%0.1f %%)", names[l], waits / real'(N) / cycles,
             waits == 0.0 ? 0.0 : 100.0 * room / waits, waits == 0.0 ? 0.0 : 100.0 * full / waits);
  end

  // Where the credits of each link input are. By Little's law the mean wait from a free to the
  // next take upstream is the mean of freed credits not yet taken over the take rate, which is
  // the wait of each freed credit when takes use freed credits in the order they were freed.
  $display("packet credits per link input, mean over nodes and cycles: taken and on the wire, in the input buffer (of which behind a head without output VC, behind a head whose output is joined or held), freed and on the way back, idle upstream; mean cycles from a free to its return upstream, from a return to the next take, from a free to the next take");
  $display("  port   wire  buffer  no-VC  blocked   back   idle   total   return  idle-wait  free-to-take");
  for (int p = 0; p < NUM_LINKS; p++) begin
    real value[CREDIT_PLACES];
    real no_vc;
    real blocked;
    real takes;
    real frees;
    if (!links_used[p]) continue;
    // The places are summed only over the measured cycles, which exclude the counter reads
    foreach (value[k])
      value[k] = real'(last.place[p][k] - first.place[p][k]) / real'(N)
          / real'(last.place_cycles - first.place_cycles);
    no_vc = 0.0;
    blocked = 0.0;
    takes = 0.0;
    frees = 0.0;
    for (int n = 0; n < N; n++) begin
      int unsigned up;
      up = p % 2 == 0 ? plus_of[n][p/2] : minus_of[n][p/2];
      no_vc += real'(32'(last.probe[n].link[p][LINK_HELD_NO_VC] - first.probe[n].link[p][LINK_HELD_NO_VC]));
      blocked += real'(32'(last.probe[n].link[p][LINK_HELD_BLOCKED]
          - first.probe[n].link[p][LINK_HELD_BLOCKED]));
      frees += real'(32'(last.probe[n].link[p][LINK_FREED] - first.probe[n].link[p][LINK_FREED]));
      takes += real'(32'(last.probe[up].link[p^1][LINK_TAKEN] - first.probe[up].link[p^1][LINK_TAKEN]));
    end
    takes = takes / real'(N) / cycles;
    frees = frees / real'(N) / cycles;
    $display("  %-4s %6.2f %7.2f %6.2f %8.2f %6.2f %6.2f %7.2f %8.1f %10.1f %13.1f", names[p],
             value[PLACE_WIRE], value[PLACE_BUFFER], no_vc / real'(N) / cycles,
             blocked / real'(N) / cycles, value[PLACE_BACK], value[PLACE_IDLE],
             value[PLACE_WIRE] + value[PLACE_BUFFER] + value[PLACE_BACK] + value[PLACE_IDLE],
             frees == 0.0 ? 0.0 : value[PLACE_BACK] / frees,
             takes == 0.0 ? 0.0 : value[PLACE_IDLE] / takes,
             takes == 0.0 ? 0.0 : (value[PLACE_BACK] + value[PLACE_IDLE]) / takes);
  end

  // Host side per node
  $display("per node: injected flits per cycle, AXI read beats %%, no read out %%, reads at limit %%, command head waiting on window, host room, message table %%, rendezvous waiting for CTS, NACKs sent, packet waiting on host input credit %%, adaptive hops dropped to escape %%");
  begin
    real sum[NODE_COUNTERS];
    foreach (sum[k]) sum[k] = 0.0;
    for (int n = 0; n < N; n++) begin
      real value[NODE_COUNTERS];
      real hops;
      foreach (value[k]) begin
        value[k] = probe_delta(first, last, n, -1, k);
        sum[k] += value[k];
      end
      hops = value[NODE_ADAPTIVE_HOPS] + value[NODE_ESCAPE_DROPS];
      $display("  node %2d: %5.3f %6.1f %5.1f %5.1f %6.1f %5.1f %5.1f %6.2f %5.0f %5.1f %6.2f", n,
               value[NODE_INJECT_FLITS] / cycles, 100.0 * value[NODE_READ_BEATS] / cycles,
               100.0 * value[NODE_READS_NONE] / cycles, 100.0 * value[NODE_READS_FULL] / cycles,
               100.0 * value[NODE_CMD_WINDOW] / cycles, 100.0 * value[NODE_CMD_ROOM] / cycles,
               100.0 * value[NODE_CMD_TABLE] / cycles, value[NODE_CTS_WAITING] / cycles,
               value[NODE_NACKS], 100.0 * value[NODE_INJECT_CREDIT] / cycles,
               hops == 0.0 ? 0.0 : 100.0 * value[NODE_ESCAPE_DROPS] / hops);
    end
    $display("  mean   : %5.3f %6.1f %5.1f %5.1f %6.1f %5.1f %5.1f %6.2f %5.0f %5.1f %6.2f",
             sum[NODE_INJECT_FLITS] / N / cycles, 100.0 * sum[NODE_READ_BEATS] / N / cycles,
             100.0 * sum[NODE_READS_NONE] / N / cycles, 100.0 * sum[NODE_READS_FULL] / N / cycles,
             100.0 * sum[NODE_CMD_WINDOW] / N / cycles, 100.0 * sum[NODE_CMD_ROOM] / N / cycles,
             100.0 * sum[NODE_CMD_TABLE] / N / cycles, sum[NODE_CTS_WAITING] / N / cycles,
             sum[NODE_NACKS] / N, 100.0 * sum[NODE_INJECT_CREDIT] / N / cycles,
             sum[NODE_ADAPTIVE_HOPS] + sum[NODE_ESCAPE_DROPS] == 0.0 ? 0.0 :
             100.0 * sum[NODE_ESCAPE_DROPS] / (sum[NODE_ADAPTIVE_HOPS] + sum[NODE_ESCAPE_DROPS]));
  end

  // Host ends per node
  $display("host ends per node, %% of cycles: AXI read beat, AXI write beat, H0 output holds a flit not taken, H1 the same");
  begin
    real sum[4];
    int unsigned index[4];
    index = '{NODE_READ_BEATS, NODE_WRITE_BEATS, NODE_EJECT_REFUSED_H0, NODE_EJECT_REFUSED_H1};
    sum = '{0.0, 0.0, 0.0, 0.0};
    for (int n = 0; n < N; n++) begin
      real value[4];
      for (int k = 0; k < 4; k++) begin
        value[k] = 100.0 * probe_delta(first, last, n, -1, index[k]) / cycles;
        sum[k] += value[k];
      end
      $display("  node %2d: %6.1f %6.1f %6.1f %6.1f", n, value[0], value[1], value[2], value[3]);
    end
    $display("  mean   : %6.1f %6.1f %6.1f %6.1f", sum[0] / N, sum[1] / N, sum[2] / N, sum[3] / N);
  end

  // Output joined elsewhere, by the output wanted
  $display("output joined elsewhere by the output wanted, %% of cycles, mean over nodes");
  $display("  port      X+     X-     Y+     Y-     Z+     Z-     H0     H1    all");
  for (int p = 0; p < NUM_PORTS; p++) begin
    real value[NUM_PORTS];
    real all;
    string line;
    if (p < NUM_LINKS && !links_used[p]) continue;
    all = 0.0;
    line = "";
    for (int o = 0; o < NUM_PORTS; o++) begin
      value[o] = 0.0;
      for (int n = 0; n < N; n++)
        value[o] += real'(32'(last.probe[n].joined_to[p][o] - first.probe[n].joined_to[p][o]));
      value[o] = 100.0 * value[o] / real'(JOINED_SHARE) / real'(N) / cycles;
      all += value[o];
      line = {line, $sformatf(" %6.1f", value[o])};
    end
    $display("  %-4s%s %6.1f", names[p], line, all);
  end
endfunction

// RESOURCES HELD PER MESSAGE
// Mean occupancy and share of cycles at the size of each table a message holds, per node, with
// the mean and the worst node. Sizes come from the configuration, windows from the test.
function automatic real hold_delta(input ck_torus_sample_t first, input ck_torus_sample_t last,
                                   input int unsigned n, input ck_probe_hold_e index);
  return real'(32'(last.probe[n].hold[index] - first.probe[n].hold[index]));
endfunction

localparam int unsigned HOLD_COLUMNS = 16;

typedef real ck_hold_row_t[HOLD_COLUMNS];

function automatic void hold_table(input string title, input string heading,
                                   input ck_hold_row_t value[NODES], input int unsigned columns);
  real sum[HOLD_COLUMNS];
  real worst[HOLD_COLUMNS];
  string line;
  for (int k = 0; k < columns; k++) begin
    sum[k] = 0.0;
    worst[k] = value[0][k];
  end
  $display("%s", title);
  $display("  node  %s", heading);
  for (int n = 0; n < N; n++) begin
    line = "";
    for (int k = 0; k < columns; k++) begin
      line = {line, $sformatf(" %8.2f", value[n][k])};
      sum[k] += value[n][k];
      if (value[n][k] > worst[k]) worst[k] = value[n][k];
    end
    $display("  %4d %s", n, line);
  end
  line = "";
  for (int k = 0; k < columns; k++) line = {line, $sformatf(" %8.2f", sum[k] / real'(N))};
  $display("  mean %s", line);
  line = "";
  for (int k = 0; k < columns; k++) line = {line, $sformatf(" %8.2f", worst[k])};
  $display("  max  %s", line);
endfunction

function automatic void occupancy_report(input ck_torus_sample_t first,
                                         input ck_torus_sample_t last);
  ck_hold_row_t used[NODES];
  ck_hold_row_t full[NODES];
  ck_hold_row_t timing[NODES];
  ck_probe_hold_e used_index[HOLD_COLUMNS];
  ck_probe_hold_e full_index[7];
  used_index = '{HOLD_CMD_USED, HOLD_WINDOW_USED, HOLD_TABLE_USED, HOLD_TABLE_UNSENT,
                 HOLD_TABLE_CTS_WAIT, HOLD_TABLE_SENDING, HOLD_TABLE_UNANSWERED,
                 HOLD_TABLE_ANSWERED, HOLD_STAGE_USED, HOLD_READS_USED, HOLD_WRITES_USED,
                 HOLD_TRACKER_USED, HOLD_TRACKER_DATA_WAIT, HOLD_TRACKER_WRITING,
                 HOLD_TRACKER_DONE, HOLD_TRACKER_HELD};
  full_index = '{HOLD_CMD_FULL, HOLD_WINDOW_FULL, HOLD_TABLE_FULL, HOLD_STAGE_FULL,
                 HOLD_STAGE_NO_ROOM, HOLD_READS_FULL, HOLD_WRITES_FULL};
  for (int n = 0; n < N; n++) begin
    real cycles;
    real conns;
    real issued;
    real cts;
    real sends;
    cycles = hold_delta(first, last, n, HOLD_CYCLES);
    conns = hold_delta(first, last, n, HOLD_WINDOW_CONNS);
    issued = hold_delta(first, last, n, HOLD_ISSUED);
    cts = hold_delta(first, last, n, HOLD_CTS_TAKEN);
    sends = real'(last.host[n][6] - first.host[n][6]);
    foreach (used[n][k]) used[n][k] = hold_delta(first, last, n, used_index[k]) / cycles;
    foreach (full[n][k]) full[n][k] = 0.0;
    foreach (full_index[k])
      full[n][k] = 100.0 * hold_delta(first, last, n, full_index[k]) / cycles;
    full[n][7] = 100.0 * hold_delta(first, last, n, HOLD_TRACKER_FULL) / cycles;
    full[n][8] = conns == 0.0 ? 0.0
        : 100.0 * hold_delta(first, last, n, HOLD_WINDOW_CONN_FULL) / conns;
    foreach (timing[n][k]) timing[n][k] = 0.0;
    timing[n][0] = 1000.0 * issued / cycles;
    timing[n][1] = 1000.0 * hold_delta(first, last, n, HOLD_RELEASED) / cycles;
    timing[n][2] = issued == 0.0 ? 0.0 : hold_delta(first, last, n, HOLD_TABLE_USED) / issued;
    timing[n][3] = cts == 0.0 ? 0.0 : hold_delta(first, last, n, HOLD_CTS_WAIT_SUM) / cts;
    timing[n][4] = sends == 0.0 ? 0.0 : real'(last.host[n][5] - first.host[n][5]) / sends;
    timing[n][5] = cts;
  end
  $display("resources held per message, sizes: %0d command queues of %0d, %0d connections with a window of %0d, %0d message table entries, %0d staging slots, %0d read and %0d write bursts, %0d tracker entries",
           CK_CFG_DEFAULT.cmd_queues, CK_CFG_DEFAULT.cmd_queue_depth, N - 1, env_h.window,
           CK_CFG_DEFAULT.xfer_entries, CK_CFG_DEFAULT.axi_max_reads * MAX_PAYLOAD,
           CK_CFG_DEFAULT.axi_max_reads, CK_CFG_DEFAULT.axi_max_writes,
           CK_CFG_DEFAULT.tracker_entries);
  hold_table("mean occupancy: commands queued, messages outstanding on all windows, message table entries and those unsent, waiting for CTS, sending DATA, waiting for ACK, answered; staging slots, read bursts, write bursts, tracker entries and those waiting for DATA, with writes out, complete in list, released with writes out",
             "    cmdq   window    table   unsent cts-wait  sending ack-wait answered    stage    reads   writes  tracker trk-data trk-write trk-done trk-held",
             used, HOLD_COLUMNS);
  hold_table("% of cycles full: a command queue, a connection window, message table, staging, staging with less than a maximum packet free, read bursts, write bursts, tracker; % of connection-cycles at the window",
             "    cmdq   window    table    stage  no-room    reads   writes  tracker conn-win",
             full, 9);
  hold_table("messages issued and released per 1,000 cycles, mean cycles in the message table (occupancy over issue rate), mean cycles from RTS injected to CTS taken, mean cycles from command accepted to send completion, CTS taken",
             "  issued released  table-t  rts-cts  cmd-cpl      cts",
             timing, 6);
endfunction

real accepted_rate;  // flits per cycle per node of the last window

task automatic measure(input int unsigned cycles, output real share);
  real per_node;
  longint unsigned flits;
  ck_torus_sample_t first;
  ck_torus_sample_t last;
  longint unsigned start;
  sample(first);
  start = cycle;
  model.delivered_flits = '{0, 0};
  model.measuring = 1;
  repeat (cycles) @(posedge clk);
  model.measuring = 0;
  flits = model.delivered_flits[0] + model.delivered_flits[1];
  sample(last);
  per_node = real'(flits) / real'(cycles) / real'(N);
  accepted_rate = per_node;
  share = bisection_channels() == 0 ? 0.0 : per_node / saturation_rate();
  $display("cycles %0d to %0d: %0d flits delivered (%0d request, %0d response), %0.3f flits per cycle per node, %0.1f %% of bisection capacity",
           start, start + cycles, flits, model.delivered_flits[0], model.delivered_flits[1],
           per_node, 100.0 * share);
  load_report(first, last);
  if (breakdown) breakdown_report(first, last);
  if (occupancy) occupancy_report(first, last);
endtask

task automatic test_load();
  real base_share;
  real error_share;
  int unsigned baseline_cycles;
  string verdict;
  if (!$value$plusargs("baseline=%d", baseline_cycles)) baseline_cycles = window_cycles / 2;
  mark_credits_quiet();
  env_h.traffic = TRAFFIC_LOAD;
  $display("offered load %s, bisection %0d channels each way, saturation %0.3f flits per cycle per node",
           !env_h.offer_limited ? "full" :
               $sformatf("%0.3f flits per cycle per node, %0.1f %% of bisection capacity",
                         real'(env_h.offer_rate) / 100_000.0,
                         real'(env_h.offer_rate) / 1000.0 / saturation_rate()),
           bisection_channels(), saturation_rate());
  repeat (warmup) @(posedge clk);
  if (error_one_in == 0 && env_h.pattern != PATTERN_UNIFORM) begin
    // The target holds for uniform random traffic only
    measure(window_cycles, base_share);
    $display("accepted load under %s traffic: %0.3f flits per cycle per node, %0.1f %% of the uniform random saturation rate, no target",
             env_h.pattern.name(), accepted_rate, 100.0 * base_share);
  end else if (error_one_in == 0) begin
    measure(window_cycles, base_share);
    verdict = base_share >= 0.55 ? "met" : "MISSED";
    $display("accepted load: %0.1f %% of bisection capacity, target 55 %% (%s)", 100.0 * base_share,
             verdict);
  end else begin
    measure(baseline_cycles, base_share);
    phy_error_one_in = error_one_in;
    $display("cycle %0d: one word error in %0d on every link direction", cycle, error_one_in);
    measure(window_cycles, error_share);
    phy_error_one_in = 0;
    $display("accepted load: %0.1f %% of bisection capacity without errors, %0.1f %% with errors",
             100.0 * base_share, 100.0 * error_share);
    verdict = 1.0 - error_share / base_share <= 0.05 ? "met" : "MISSED";
    $display("loss under errors: %0.1f %%, target at most 5 %% (%s)",
             100.0 * (1.0 - error_share / base_share), verdict);
  end
  env_h.traffic = TRAFFIC_OFF;
  wait_finished(max_cycles);
endtask

// POWER ACTIVITY
// Uniform traffic at the offered share, or none, while the activity of one node is dumped. The
// run ends with the dump and leaves the open messages unchecked, and no register is accessed
// during the dump, so the activity is the traffic's alone. With PWR_IDLE set and no traffic,
// every used port of the node must be in low power when the dump starts.
task automatic test_power();
  logic [31:0] state;
  logic [31:0] entries[NUM_PORTS];
  longint unsigned flits[NUM_LINKS];
  longint unsigned reads;
  longint unsigned start;
  env_h.traffic = TRAFFIC_LOAD;
  $display("offered load %0d %% of injection, PWR_IDLE %0d, dump of node %0d from cycle %0d for %0d cycles",
           env_h.load_pct, env_h.pwr_idle, dump_node, dump_start, dump_cycles);
  while (cycle + 200 < dump_start) @(posedge clk);
  read_reg(dump_node, REG_PWR_STATUS, state);
  for (int p = 0; p < NUM_PORTS; p++) read_reg(dump_node, REG_PWR_CNT + 16'(16 * p), entries[p]);
  $display("cycle %0d: node %0d PWR_STATUS %h, lp_entry by port %0d %0d %0d %0d %0d %0d %0d %0d",
           cycle, dump_node, state, entries[0], entries[1], entries[2], entries[3], entries[4],
           entries[5], entries[6], entries[7]);
  if (env_h.pwr_idle != 0 && env_h.load_pct == 0) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((p >= NUM_LINKS || links_used[p]) && state[4*p+:2] != 2'(PWR_LOW))
        fail($sformatf("node %0d port %0d idle and not in low power before the dump", dump_node, p));
    end
  end
  while (cycle < dump_start) @(posedge clk);

  // Activity of the node during the dump
  start = cycle;
  for (int l = 0; l < NUM_LINKS; l++) flits[l] = monitors[dump_node*NUM_LINKS+l].flits;
  reads = host_activity[dump_node][0];
  model.delivered_flits = '{0, 0};
  model.measuring = 1;
  while (cycle < dump_start + dump_cycles) @(posedge clk);
  model.measuring = 0;
  $display("cycles %0d to %0d: %0.3f flits per cycle per node delivered, node %0d read %0.3f AXI beats per cycle",
           start, cycle, real'(model.delivered_flits[0] + model.delivered_flits[1]) /
           real'(cycle - start) / real'(N), dump_node,
           real'(host_activity[dump_node][0] - reads) / real'(cycle - start));
  for (int l = 0; l < NUM_LINKS; l++) begin
    if (links_used[l])
      $display("node %0d link %0d: %0.3f flits per cycle sent", dump_node, l,
               real'(monitors[dump_node*NUM_LINKS+l].flits - flits[l]) / real'(cycle - start));
  end
  foreach (model.messages[k]) begin
    if (!model.finished(model.messages[k])) model.messages[k].free = 1;
  end
endtask

// RENDEZVOUS DIRECTED TESTS
// A node two hops away in two dimensions, so adaptive packets have two minimal paths.
function automatic int unsigned diagonal(input int unsigned n);
  return plus_neighbour(plus_neighbour(n, 0), 1);
endfunction

task automatic background(input int unsigned messages);
  env_h.messages_per_node = messages;
  env_h.traffic = TRAFFIC_RANDOM;
endtask

task automatic test_rdv_reorder();
  ck_ref_msg m;
  bit seen;
  seen = 0;
  background(10);
  for (int k = 0; k < 6 && !seen; k++) begin
    m = env_h.send(0, env_h.conn_of(diagonal(0), 0), 32768);
    while (!model.finished(m) && total_errors() == 0) repeat (50) @(posedge clk);
    $display("%s: %0d payload packets, paths differ %0d, arrived out of order %0d", m.name(),
             m.packets, m.multi_path(), m.out_of_order);
    seen = m.multi_path() && m.out_of_order && m.recv_done;
  end
  if (!seen) fail("no rendezvous had its DATA packets take different paths and arrive out of order");
  wait_finished(max_cycles);
endtask

task automatic test_eager_after_rdv();
  ck_ref_msg big;
  ck_ref_msg short;
  int unsigned conn;
  conn = env_h.conn_of(diagonal(0), 0);
  big = env_h.send(0, conn, 65536);
  short = env_h.send(0, conn, 64);
  wait_finished(max_cycles);
  $display("large message data done at cycle %0d, small one at cycle %0d", big.last_data_cycle,
           short.last_data_cycle);
  if (!(short.last_data_cycle != 0 && short.last_data_cycle < big.last_data_cycle))
    fail("the small eager message did not arrive before the earlier rendezvous finished");
endtask

// The receiver holds its completion port, so tracker entries stay in use, and a rendezvous then
// finds the tracker full. The completion queue frees the entries of the first four messages, so
// 260 messages fill the 256 entries.
task automatic test_tracker_full();
  ck_ref_msg fill[$];
  ck_ref_msg rts;
  ck_ref_msg later;
  int unsigned target;
  int unsigned entries;
  if (!$value$plusargs("entries=%d", entries)) entries = 260;
  target = diagonal(0);
  env_h.hold_cpl[target] = 1;
  for (int k = 0; fill.size() < entries; k++) begin
    int unsigned src;
    src = k % N;
    if (src == target) continue;
    fill.push_back(env_h.send(src, env_h.conn_of(target, (k / N) % env_h.conns_per_pair), 64));
  end
  foreach (fill[k]) while (fill[k].delivered[0] == 0 && total_errors() == 0) @(posedge clk);
  repeat (200) @(posedge clk);
  rts = env_h.send(0, env_h.conn_of(target, 1), 16384);
  rts.nack_ok = 1;

  // The send completion of the refused RTS waits for the ACKs of the fill messages on its
  // connection, so the receiver's completion port is released once the NACK is back.
  while (rts.delivered[rts.resp_slot()] == 0 && rts.delivered[rts.cts_slot()] == 0 &&
         total_errors() == 0)
    repeat (20) @(posedge clk);
  if (rts.delivered[rts.cts_slot()] != 0) fail($sformatf("%s given a CTS by a full tracker", rts.name()));
  env_h.hold_cpl[target] = 0;
  while (!rts.send_done && total_errors() == 0) repeat (20) @(posedge clk);
  if (rts.send_status != ST_NACK)
    fail($sformatf("RTS to a full tracker completed with %s, expected NACK", rts.send_status.name()));
  later = env_h.send(0, env_h.conn_of(target, 1), 16384);
  wait_finished(max_cycles);
  if (!later.recv_done || later.recv_status != ST_OK)
    fail("the message after the refused one did not complete");
  check_counter(target, NI_NACK_SENT, 1, 1000, "nack_sent");
endtask

// DATA left in the network from before a connection reset at both ends must be dropped.
function automatic bit in_network(input ck_ref_msg m);
  for (int k = 0; k < m.packets; k++) if (m.packet_seen[k] && m.delivered[k] == 0) return 1;
  return 0;
endfunction

task automatic test_old_gen();
  ck_ref_msg old;
  ck_ref_msg fresh;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int unsigned target;
  target = diagonal(0);
  read_reg(target, REG_NI_CNT + 16'(4 * NI_DROP_PKT), drops_before);
  env_h.hold_writes[target] = 1;
  old = env_h.send(0, env_h.conn_of(target, 0), 65536);

  // The held writes back the DATA up into the network, which then stops moving
  begin
    longint unsigned start;
    longint unsigned last_delivered;
    int unsigned quiet;
    start = cycle;
    quiet = 0;
    last_delivered = 0;
    while (quiet < 10 || !in_network(old)) begin
      repeat (50) @(posedge clk);
      quiet = old.delivered[old.cts_slot()] != 0 && model.delivered_packets == last_delivered ?
          quiet + 1 : 0;
      last_delivered = model.delivered_packets;
      if (cycle - start > 20000) begin
        fail($sformatf("%s: no DATA held in the network, %s", old.name(), progress_of(old)));
        finish_test();
      end
    end
  end
  $display("cycle %0d: %s has DATA packets held in the network", cycle, old.name());
  model.reset_window = 1;
  old.free = 1;
  model.note_progress(old);
  env_h.reset_pair(0, target);
  wait_apb_idle();
  env_h.hold_writes[target] = 0;
  repeat (3000) @(posedge clk);
  model.reset_window = 0;
  fresh = env_h.send(0, env_h.conn_of(target, 0), 65536);
  wait_finished(max_cycles);
  read_reg(target, REG_NI_CNT + 16'(4 * NI_DROP_PKT), drops_after);
  $display("drop_pkt at node %0d: %0d before, %0d after", target, drops_before, drops_after);
  if (drops_after == drops_before) fail("no packet with the old generation was dropped");
  if (!fresh.recv_done || fresh.recv_status != ST_OK) fail("the new message did not complete");
endtask

// Every node sends large adaptive messages to one node, so that adaptive VCs run out and
// packets drop to escape.
task automatic test_escape_drop();
  int unsigned target;
  target = diagonal(0);
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < N; n++) begin
      if (n == target) continue;
      void'(env_h.send(n, env_h.conn_of(target, round % env_h.conns_per_pair), 32768));
    end
  end
  wait_finished(max_cycles);
  if (esc.drops == 0) fail("no adaptive packet dropped to escape");
  else if (esc.drops_at_empty == 0) fail("no drop to escape with exactly two packets free downstream");
endtask

// ADAPTIVE PORT BY DOWNSTREAM ROOM
// Node 0 sends one rendezvous to (1, 1), whose DATA may leave on X+ or Y+. The Y+ neighbour holds
// its memory writes, so one-packet eager messages from node 0 stay in its input buffer, and Y+
// owes D0's reservation and the whole pool while its output is idle. The RTS leaves on X+ in
// dimension order and the CTS comes back on the response class, so neither waits behind them.
// Node 0's read data is slowed, so X+ owes few packets when each DATA packet is chosen.
localparam int unsigned ROOM_FILL = 1 + CK_CFG_DEFAULT.ibuf_credits - (NUM_VCS - NUM_CLASSES) -
    2 * NUM_CLASSES;
// The router ranks on credits that reached phy_rx at least 6 cycles before its choice (3 cycles
// to tx_credit, then the credit state, the count and the rank registers). The choice behind a
// take of an output is made at most 2 cycles before it. A granted header is on phy_tx within 8
// cycles (5 at zero load, and 3 for link-control words sent first), and within 10 when a free
// output was held for it while its input read the last two flits of another packet. A header held
// behind another on its output may have been chosen as early as 2 cycles before that one's grant.
// So the router had counted every credit up to 18 cycles before a header and up to 16 cycles
// before the header ahead of it on its link, and the bench leaves out the credits after the
// earlier of the two.
localparam int unsigned ROOM_LAG = 18;
localparam int unsigned ROOM_LAG_BEHIND = 16;
// A packet taken for X+ before the choice of a header that leaves on Y+ is on phy_tx at most 5
// cycles after that header, also when it was held behind another, so X+ headers are counted up
// to 8 cycles after it.
localparam int unsigned ROOM_AFTER = 8;

typedef struct {
  longint unsigned cycle;
  longint unsigned previous;  // header before it on its link
  int unsigned link;
} ck_room_seen_t;

bit room_armed;
int unsigned room_target;
ck_room_seen_t room_seen[$];
int unsigned room_data[NUM_LINKS];  // DATA headers to the target per link
int unsigned room_ranked;
int unsigned room_ranked_on[NUM_LINKS];
longint room_least_margin;

function automatic longint room_owed(input int unsigned l);
  return longint'(room_sent_at(l, cycle - 1)) - longint'(room_credited_at(l, cycle - 1));
endfunction

// Called by the link decoder for every header node room_node sends, before it is counted.
function automatic void room_header(input int unsigned l, input ck_hdr_flit_t header);
  if (!room_armed || header.hdr.route.ptype != PT_DATA ||
      header.hdr.route.dst != env_h.coord(room_target))
    return;
  room_data[l]++;
  if (l == PORT_XP || l == PORT_YP)
    room_seen.push_back('{cycle: cycle, previous: room_last_header[l], link: l});
endfunction

// Each DATA header on X+ or Y+ is judged once the counts after it are known. X+ may owe at most
// the packets sent before it less the credits the router had surely seen, and Y+ at least the
// packets it had surely counted less every credit back by then.
function automatic void room_judge();
  while (room_seen.size() != 0 && room_seen[0].cycle + ROOM_AFTER + 2 <= cycle) begin
    ck_room_seen_t seen;
    longint unsigned counted;
    longint x_most;
    longint y_least;
    seen = room_seen.pop_front();
    counted = seen.cycle - ROOM_LAG;
    if (seen.previous - ROOM_LAG_BEHIND < counted) counted = seen.previous - ROOM_LAG_BEHIND;
    if (counted + ROOM_HISTORY <= cycle) counted = cycle - ROOM_HISTORY + 1;
    x_most = longint'(room_sent_at(PORT_XP, seen.cycle + ROOM_AFTER)) -
        longint'(seen.link == PORT_XP) - longint'(room_credited_at(PORT_XP, counted));
    y_least = longint'(room_sent_at(PORT_YP, counted)) -
        longint'(room_credited_at(PORT_YP, seen.cycle + ROOM_AFTER));
    if (y_least - x_most < room_least_margin) room_least_margin = y_least - x_most;
    if (y_least < x_most + 2) continue;
    room_ranked++;
    room_ranked_on[seen.link]++;
    if (seen.link != PORT_XP)
      fail($sformatf("DATA header on node 0 link %0d at cycle %0d, with X+ owing at most %0d packets and Y+ at least %0d",
                     seen.link, seen.cycle, x_most, y_least));
  end
endfunction

task automatic test_adapt_room();
  ck_ref_msg rdv;
  int unsigned held;
  int unsigned read_pct;
  int unsigned bytes;
  if (!adaptive || X < 3 || Y < 3)
    $fatal(1, "adapt_room needs adaptive mode and X and Y rings of at least three nodes");
  if (!$value$plusargs("room_read_pct=%d", read_pct)) read_pct = 5;
  if (!$value$plusargs("room_bytes=%d", bytes)) bytes = 65536;
  room_target = diagonal(0);
  held = plus_neighbour(0, 1);
  room_ranked = 0;
  room_ranked_on = '{default: 0};
  room_data = '{default: 0};
  room_least_margin = 1000;
  room_node = 0;
  env_h.hold_writes[held] = 1;

  // Y+ owes D0's reservation and the pool
  for (int k = 0; k < 32 && room_owed(PORT_YP) < ROOM_FILL; k++) begin
    void'(env_h.send(0, env_h.conn_of(held, k % env_h.conns_per_pair), 32));
    repeat (150) @(posedge clk);
  end
  repeat (300) @(posedge clk);
  $display("cycle %0d: node 0 owes %0d packets on Y+ and %0d on X+", cycle, room_owed(PORT_YP),
           room_owed(PORT_XP));
  if (room_owed(PORT_YP) != ROOM_FILL) begin
    fail($sformatf("Y+ of node 0 owes %0d packets, expected %0d", room_owed(PORT_YP), ROOM_FILL));
    finish_test();
  end

  // Rendezvous under slowed reads, judged until its last DATA header has left node 0
  g_node[0].u_node.u_mem.set_backpressure(100, read_pct);
  room_armed = 1;
  rdv = env_h.send(0, env_h.conn_of(room_target, 0), bytes);
  while (room_data.sum() < rdv.packets) begin
    @(posedge clk);
    room_judge();
  end
  repeat (ROOM_AFTER + 2) @(posedge clk);
  room_judge();
  room_armed = 0;
  $display("%s: DATA headers on X+ %0d, Y+ %0d, other links %0d; %0d met a rank (%0d on X+), least margin %0d, Y+ owing %0d, words out of sequence %0d",
           rdv.name(), room_data[PORT_XP], room_data[PORT_YP],
           room_data.sum() - room_data[PORT_XP] - room_data[PORT_YP], room_ranked,
           room_ranked_on[PORT_XP], room_least_margin, room_owed(PORT_YP), room_stray);
  if (room_data.sum() != rdv.packets)
    fail($sformatf("%0d DATA headers seen on node 0's links for %0d packets", room_data.sum(),
                   rdv.packets));
  if (room_ranked < rdv.packets / 2)
    fail($sformatf("only %0d of %0d DATA packets met a rank", room_ranked, rdv.packets));

  // Every message finishes once the writes are let go
  env_h.hold_writes[held] = 0;
  g_node[0].u_node.u_mem.set_backpressure(100, 100);
  wait_finished(max_cycles);
endtask

// RESETS
// Accesses offered on node n while it is in reset and held into the first cycles after: a
// register read and a command on a connection that is never enabled.
ck_ref_msg first_command[NODES];


task automatic offer_in_reset(input int unsigned n);
  ck_cmd_desc_t desc;
  ck_torus_apb_op op;
  desc = '0;
  desc.opcode = OP_PUT;
  desc.conn = CONN_W'(62);
  desc.length = MSG_LEN_W'(32);
  desc.local_addr = ADDR_W'(48'h7000_0000);
  desc.remote_addr = ADDR_W'(48'h7000_0000);
  first_command[n] = env_h.send_raw(n, desc);
  op = env_h.apb(n, 0, REG_ID, ID_VALUE, '1);
  fork
    begin
      while (!op.done) @(posedge clk);
      if (cycle - release_cycle[n] > RELEASE_LIMIT)
        fail($sformatf("node %0d register read held %0d cycles after reset release", n,
                       cycle - release_cycle[n]));
    end
  join_none
endtask

function automatic void check_first_command(input int unsigned n);
  ck_ref_msg m;
  m = first_command[n];
  if (!m.accepted) fail($sformatf("node %0d command offered in reset never taken", n));
  else if (m.accept_cycle - release_cycle[n] > RELEASE_LIMIT)
    fail($sformatf("node %0d command offered in reset taken %0d cycles after the release", n,
                   m.accept_cycle - release_cycle[n]));
endfunction

// The reset node starts its streams again, and each partner starts a new one after training.
function automatic void restart_monitors(input int unsigned n);
  for (int l = 0; l < NUM_LINKS; l++) begin
    int unsigned partner;
    if (!links_used[l]) continue;
    partner = l % 2 == 0 ? plus_neighbour(n, l / 2) : minus_neighbour(n, l / 2);
    monitors[n*NUM_LINKS+l].restart();
    monitors[partner*NUM_LINKS+(l^1)].restart_on_train = 1;
  end
endfunction

// Traffic to and from node n stops, and the commands already queued for it are taken first, so
// that sequence numbers and generations stay known.
task automatic quiesce(input int unsigned n);
  env_h.stopped[n] = 1;
  while (env_h.pending_to(n) != 0 && cycle < max_cycles) repeat (10) @(posedge clk);
  repeat (5) @(posedge clk);
endtask

task automatic reset_node(input int unsigned n, input bit offer);
  model.reset_window = 1;
  esc.armed = 0;
  env_h.stopped[n] = 1;
  env_h.flush[n] = 1;
  node_rst_n[n] <= 1'b0;
  model.node_reset(n);
  model.node_gone(n);
  model.free_unfinished();
  env_h.apb_ops[n].delete();
  repeat (3) @(posedge clk);
  restart_monitors(n);
  if (offer) offer_in_reset(n);
  repeat (30) @(posedge clk);
  node_rst_n[n] <= 1'b1;
  repeat (20) @(posedge clk);
  if (offer) check_first_command(n);
endtask

task automatic rejoin(input int unsigned n);
  env_h.rejoin(n, adaptive, msg_timeout, links_used);
  wait_apb_idle();
  wait_all_links_up();
  model.node_back(n);
  repeat (2000) @(posedge clk);
  model.reset_window = 0;
  env_h.stopped[n] = 0;
endtask

// Each node alone is reset in mid-traffic, and brought back.
task automatic test_resets();
  env_h.messages_per_node = 1000000;
  env_h.traffic = TRAFFIC_RANDOM;
  for (int n = 0; n < N; n++) begin
    repeat (3000 + $urandom_range(500, 0)) @(posedge clk);
    quiesce(n);
    $display("cycle %0d: reset of node %0d", cycle, n);
    reset_node(n, 1);
    rejoin(n);
  end
  repeat (3000) @(posedge clk);
  env_h.traffic = TRAFFIC_OFF;
  wait_finished(max_cycles);
endtask

// Node 1 carries node 0's messages to node 2 and is reset while it holds some of them.
task automatic test_transit_reset();
  ck_ref_msg held[$];
  ck_ref_msg later;
  ck_ref_msg recovered[$];
  logic [31:0] status;
  int unsigned src;
  int unsigned transit;
  int unsigned dst;
  int unsigned conn;
  bit holding;
  src = 0;
  transit = 1;
  dst = 2;
  conn = env_h.conn_of(dst, 0);
  env_h.hold_writes[dst] = 1;
  model.reset_window = 1;
  for (int k = 0; k < 8; k++) begin
    held.push_back(env_h.send(src, conn, 2048));
    held[k].free = 1;
    model.note_progress(held[k]);
  end

  // Wait until the transit node holds the first packet of a message, so that the whole message
  // is lost and the next one shows the gap
  holding = 0;
  for (int round = 1; !holding; round++) begin
    int unsigned first_packets;
    repeat (10) @(posedge clk);
    first_packets = 0;
    foreach (held[k]) begin
      if (held[k].hops[0] == 1 && held[k].last_node[0] == int'(src) && held[k].delivered[0] == 0)
        first_packets++;
    end
    holding = first_packets >= 1;
    if (round == 500) begin
      foreach (held[k]) begin
        fail($sformatf("%s not held by the transit node 5,000 cycles after it was queued, %s",
                       held[k].name(), progress_of(held[k])));
      end
      finish_test();
    end
  end
  repeat (200) @(posedge clk);
  $display("cycle %0d: reset of transit node %0d", cycle, transit);
  model.free_unfinished();
  reset_node(transit, 0);
  env_h.program_node(transit, adaptive, msg_timeout, links_used);
  wait_apb_idle();
  wait_all_links_up();
  model.node_back(transit);
  env_h.hold_writes[dst] = 0;

  // A later message shows the gap, and both ends time out
  repeat (2000) @(posedge clk);
  later = env_h.send(src, conn, 256);
  repeat (msg_timeout + 3000) @(posedge clk);
  model.reset_window = 0;
  $display("sequence gaps %0d, send timeouts %0d, receive timeouts %0d", model.seq_gap_count,
           model.timeout_count, model.rx_timeout_count);
  if (model.seq_gap_count == 0) fail("the receiver reported no sequence gap");
  if (model.timeout_count == 0) fail("no send message timed out");
  if (model.rx_timeout_count == 0) fail("no receive message timed out");
  read_reg(src, REG_IRQ_STATUS, status);
  if (!status[IRQ_TX_TIMEOUT] || !irq[src])
    fail($sformatf("sender IRQ_STATUS %h, irq %b, expected tx_timeout", status, irq[src]));
  read_reg(dst, REG_IRQ_STATUS, status);
  if (!status[IRQ_SEQ_GAP] || !status[IRQ_RX_TIMEOUT] || !irq[dst])
    fail($sformatf("receiver IRQ_STATUS %h, irq %b, expected seq_gap and rx_timeout", status,
                   irq[dst]));

  // Software resets the connection at both ends and it works again
  model.reset_window = 1;
  env_h.reset_pair(src, dst);
  wait_apb_idle();
  repeat (200) @(posedge clk);
  model.reset_window = 0;
  for (int k = 0; k < 4; k++) recovered.push_back(env_h.send(src, conn, 1000 + 500 * k));
  wait_finished(max_cycles);
  foreach (recovered[k]) begin
    if (!recovered[k].recv_done || recovered[k].recv_status != ST_OK)
      fail($sformatf("%s after the connection reset did not complete", recovered[k].name()));
  end
endtask
