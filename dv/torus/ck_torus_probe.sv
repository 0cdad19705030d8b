// Stall probes of one node, bound into ck_icn and read by the torus testbench's load report.
package ck_torus_probe_pkg;
  import ck_pkg::*;

  // Per router input. The first group splits the cycles in which a head packet waits, one cause
  // a cycle. The second counts heads without an output VC, one per VC and cycle, by the kind of
  // VC they need.
  typedef enum int unsigned {
    IN_WAITING,
    IN_GRANTED,
    IN_SENDING,        // joined, a flit read
    IN_SEND_STALLED,   // joined, no flit read
    IN_NO_VC,
    IN_LOST,           // lost switch allocation
    IN_JOINED,         // output joined to another input
    IN_HELD,           // output held for another input
    IN_HOLD_RULE,      // own hold or the old-head rule stops other bids
    IN_CLOCK_OFF,
    IN_OTHER,
    VC_DATELINE,
    VC_ADAPTIVE,       // no adaptive VC on any productive port, escape entry closed
    VC_ESCAPE,
    VC_ESCAPE_ENTRY,
    VC_EJECT,
    VC_CHOICE,         // credit present, registered choice not yet made
    IN_COUNTERS
  } ck_probe_input_e;

  typedef enum int unsigned {
    NODE_CYCLES,
    NODE_INJECT_FLITS,
    NODE_READ_BEATS,
    NODE_READS_NONE,     // no AXI read burst outstanding
    NODE_READS_FULL,     // read bursts at the interface's limit
    NODE_CMD_WINDOW,     // a queue head waits for its connection window
    NODE_CMD_ROOM,       // a queue head waits for message room at its host port
    NODE_CMD_TABLE,      // issue waits for a free message table entry
    NODE_CTS_WAITING,    // rendezvous messages waiting for a CTS, summed per cycle
    NODE_NACKS,          // RTS refused here by a full tracker
    NODE_INJECT_CREDIT,  // packet ready, no credit at its router host input
    NODE_ADAPTIVE_HOPS,  // adaptive packets sent on adaptive VCs of the links
    NODE_ESCAPE_DROPS,   // adaptive packets sent on an escape VC
    NODE_WRITE_BEATS,
    NODE_EJECT_REFUSED_H0,  // router host output holds a flit the interface does not take
    NODE_EJECT_REFUSED_H1,
    NODE_COUNTERS
  } ck_probe_node_e;

  // Per torus link. Taken and returned count at the output that feeds the link, the others at
  // the input it feeds. The held counts sum packets once a cycle.
  typedef enum int unsigned {
    LINK_TAKEN,         // credits taken by grants and holds
    LINK_RETURNED,      // credits returned by the partner
    LINK_ARRIVED,       // headers written into the input buffer
    LINK_FREED,         // packets freed by the input buffer
    LINK_HELD_NO_VC,    // packets of VCs whose head has no output VC
    LINK_HELD_BLOCKED,  // packets of VCs whose head waits on an output joined or held
    LINK_COUNTERS
  } ck_probe_link_e;

  // Per node, what each message holds. The sums add the occupancy once a cycle, the full
  // counts add a cycle in which the resource is at its size.
  typedef enum int unsigned {
    HOLD_CYCLES,
    HOLD_CMD_USED,          // commands queued, all queues
    HOLD_CMD_FULL,          // a queue at its depth
    HOLD_WINDOW_USED,       // messages outstanding, all connections
    HOLD_WINDOW_FULL,       // a connection at its window
    HOLD_WINDOW_CONN_FULL,  // connections at their window, summed
    HOLD_WINDOW_CONNS,      // enabled connections, summed
    HOLD_TABLE_USED,        // message table entries
    HOLD_TABLE_FULL,
    HOLD_TABLE_UNSENT,      // payload or RTS not all injected
    HOLD_TABLE_CTS_WAIT,    // RTS out, no CTS
    HOLD_TABLE_SENDING,     // CTS in, DATA not all injected
    HOLD_TABLE_UNANSWERED,  // all injected, no ACK
    HOLD_TABLE_ANSWERED,    // answered, completion not yet taken
    HOLD_STAGE_USED,        // staging slots reserved
    HOLD_STAGE_FULL,
    HOLD_STAGE_NO_ROOM,     // less than a maximum packet free
    HOLD_READS_USED,        // read bursts issued, last beat not in
    HOLD_READS_FULL,
    HOLD_WRITES_USED,       // write bursts issued, no response
    HOLD_WRITES_FULL,
    HOLD_TRACKER_USED,
    HOLD_TRACKER_FULL,
    HOLD_TRACKER_DATA_WAIT, // rendezvous, DATA still due
    HOLD_TRACKER_WRITING,   // write responses outstanding
    HOLD_TRACKER_DONE,      // complete, in its list, not yet released
    HOLD_TRACKER_HELD,      // released, write responses outstanding
    HOLD_ISSUED,            // messages issued
    HOLD_RTS_SENT,
    HOLD_CTS_TAKEN,
    HOLD_CTS_WAIT_SUM,      // cycles from RTS injected to CTS taken, summed
    HOLD_RELEASED,          // send completions taken from the table
    HOLD_COUNTERS
  } ck_probe_hold_e;

  localparam int unsigned PROBE_COUNT_W = 32;

  // A waiting cycle blamed on joined outputs is shared between the outputs wanted, in units of
  // 1/840 cycle, so that any split among one to eight outputs is exact.
  localparam int unsigned JOINED_SHARE = 840;

  typedef logic [PROBE_COUNT_W-1:0] ck_probe_count_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0][NUM_VCS-1:0] credit_wait;  // per output link, VCs heads wait on
    logic [NUM_LINKS-1:0][15:0] held_flits;  // per input link, written and not read
    logic [NUM_LINKS-1:0][15:0] used_slots;  // per input link, packets held
    ck_probe_count_t [NUM_PORTS-1:0][IN_COUNTERS-1:0] port;
    ck_probe_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] joined_to;  // [input][output wanted]
    ck_probe_count_t [NODE_COUNTERS-1:0] node;
    ck_probe_count_t [NUM_LINKS-1:0][LINK_COUNTERS-1:0] link;
    ck_probe_count_t [HOLD_COUNTERS-1:0] hold;
  } ck_probe_t;
endpackage

module ck_torus_probe
  import ck_pkg::*;
  import ck_torus_probe_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    localparam int unsigned ENTRIES = CFG.xfer_entries,
    localparam int unsigned MAX_READS = CFG.axi_max_reads,
    localparam int unsigned TRACKERS = CFG.tracker_entries,
    localparam int unsigned STAGE_SLOTS = CFG.axi_max_reads * MAX_PAYLOAD
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // ROUTER
    input  ck_bid_t          [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid,
    input  ck_vc_req_t       [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] req,
    input  ck_grant_t        [NUM_PORTS-1:0]                   grant,
    input  ck_grant_t        [NUM_PORTS-1:0]                   take,
    input  ck_credit_state_t [NUM_PORTS-1:0]                   credit_state,
    input  logic             [NUM_PORTS-1:0]                   in_busy,
    input  logic             [NUM_PORTS-1:0]                   in_last,
    input  logic             [NUM_PORTS-1:0]                   in_valid,
    input  ck_flit_t         [NUM_PORTS-1:0]                   in_flit,
    input  logic             [NUM_PORTS-1:0]                   in_free,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit,
    input  logic             [NUM_PORTS-1:0]                   read_valid,
    input  logic             [NUM_PORTS-1:0]                   out_valid,
    input  logic             [NUM_PORTS-1:0]                   out_ready,
    input  logic             [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] occupancy,
    input  logic             [NUM_PORTS-1:0]                   out_enable,
    // SWITCH ALLOCATOR
    input  logic             [NUM_PORTS-1:0]                   out_joined,
    input  logic             [NUM_PORTS-1:0]                   out_held,
    input  logic             [NUM_PORTS-1:0]                   hold_valid,  // per input
    input  ck_grant_t        [NUM_PORTS-1:0]                   hold,
    input  logic             [NUM_PORTS-1:0]                   hold_start,
    input  logic             [NUM_PORTS-1:0]                   picked,  // per input, a bid made
    input  logic             [NUM_PORTS-1:0][NUM_PORTS-1:0]    pick_hot,  // [input][output]
    input  logic             [NUM_PORTS-1:0][NUM_PORTS-1:0]    out_win,  // [output][input]
    input  logic             [NUM_PORTS-1:0]                   old_blocked,  // per input
    input  logic             [NUM_PORTS-1:0][NUM_VCS-1:0]      soon_bid,
    // INTERFACE
    input  ck_axi_req_t                                        axi_req,
    input  ck_axi_rsp_t                                        axi_rsp,
    input  logic             [3:0]                             cmd_head_valid,
    input  logic             [3:0]                             cmd_window_ok,
    input  logic             [3:0]                             cmd_head_host,
    input  logic             [NUM_HOSTS-1:0]                   msg_room,
    input  logic                                              issue_valid,
    input  logic                                              issue_ready,
    input  logic                                              entry_valid[ENTRIES],
    input  logic                                              entry_rdv[ENTRIES],
    input  logic                                              entry_rts_out[ENTRIES],
    input  logic                                              entry_cts[ENTRIES],
    input  logic                                              nack_sent,
    input  logic                                              pkt_valid,
    input  logic                                              pkt_ready,
    input  logic                                              pkt_host,
    input  logic             [NUM_HOSTS-1:0]                   pkt_credit,
    // RESOURCES HELD PER MESSAGE
    input  logic [$clog2(CFG.cmd_queue_depth+1)-1:0]           cmd_count[4],
    input  ck_sconn_t        [CFG.send_conns-1:0]              sconn,
    input  logic             [4:0]                             conn_outstanding[CFG.send_conns],
    input  logic                                              entry_sent[ENTRIES],
    input  logic                                              entry_answered[ENTRIES],
    input  logic                                              issue_fire,
    input  logic                                              rts_sent_valid,
    input  logic             [XFER_W-1:0]                      rts_sent_entry,
    input  logic                                              cts_valid,
    input  logic             [XFER_W-1:0]                      cts_entry,
    input  logic                                              table_release,
    input  logic             [$clog2(STAGE_SLOTS+1)-1:0]       stage_free,
    input  logic             [$clog2(MAX_READS+1)-1:0]         reads,
    input  logic             [$clog2(CFG.axi_max_writes+1)-1:0] writes,
    input  logic             [TRACKER_W:0]                     tracker_free,
    input  logic             [TRACKERS-1:0]                    tracker_data_wait,
    input  logic             [TRACKERS-1:0][4:0]               tracker_writes,
    input  logic             [TRACKERS-1:0]                    tracker_done,
    input  logic             [TRACKERS-1:0]                    tracker_held,
    input  logic             [TRACKERS-1:0]                    tracker_unused,
    output ck_probe_t                                          probe
);

  bit enabled;
  bit counting;
  int unsigned reads_out;
  logic [NUM_PORTS-1:0] sending;  // joined last cycle, outcome known from this cycle's read
  ck_probe_t stall;
  ck_probe_count_t [HOLD_COUNTERS-1:0] held;
  int unsigned now;
  int unsigned rts_cycle[ENTRIES];

  initial enabled = $test$plusargs("breakdown");
  initial counting = $test$plusargs("occupancy");

  always_comb begin
    probe = stall;
    probe.hold = held;
  end

  function automatic bit is_adaptive(input ck_vc_t vc);
    return ck_vc_kind(vc) == KIND_A0 || ck_vc_kind(vc) == KIND_A1;
  endfunction

  // Kind of VC a head without an output VC needs, and the output VCs it waits on
  function automatic ck_probe_input_e head_cause(
      input ck_route_t route, output logic [NUM_LINKS-1:0][NUM_VCS-1:0] wanted);
    ck_credit_state_t dor;
    logic any_adaptive;
    ck_vc_t vc;
    wanted = '0;
    dor = credit_state[route.dor_port];
    if (route.eject) begin
      return dor.avail[ck_vc(route.cls, KIND_D0)] ? VC_CHOICE : VC_EJECT;
    end
    if (route.adapt_ports != '0) begin
      any_adaptive = 1'b0;
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (!route.adapt_ports[l]) continue;
        any_adaptive |= credit_state[l].avail[ck_vc(route.cls, KIND_A0)]
            || credit_state[l].avail[ck_vc(route.cls, KIND_A1)];
        wanted[l][ck_vc(route.cls, KIND_A0)] = 1'b1;
        wanted[l][ck_vc(route.cls, KIND_A1)] = 1'b1;
      end
      wanted[route.dor_port][ck_vc(route.cls, KIND_E)] = 1'b1;
      if (any_adaptive || dor.esc_free[route.cls] == 2'd2) begin
        wanted = '0;
        return VC_CHOICE;
      end
      return VC_ADAPTIVE;
    end
    if (route.dor_kind == KIND_E) begin
      if (dor.esc_free[route.cls] >= (route.esc_enter ? 2'd2 : 2'd1)) return VC_CHOICE;
      wanted[route.dor_port][ck_vc(route.cls, KIND_E)] = 1'b1;
      return route.esc_enter ? VC_ESCAPE_ENTRY : VC_ESCAPE;
    end
    vc = ck_vc(route.cls, route.dor_kind);
    if (dor.avail[vc]) return VC_CHOICE;
    wanted[route.dor_port][vc] = 1'b1;
    return VC_DATELINE;
  endfunction

  // Why a waiting head at a free input was not granted
  function automatic ck_probe_input_e input_cause(input int unsigned p);
    logic [NUM_PORTS-1:0] free_outputs;
    logic [NUM_PORTS-1:0] targets;
    logic other_open;
    free_outputs = ~out_joined & ~out_held & out_enable;
    targets = '0;
    other_open = 1'b0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (!req[p][vc][slot].valid) continue;
        targets[req[p][vc][slot].out_port] = 1'b1;
        if (free_outputs[req[p][vc][slot].out_port] && ck_vc_t'(vc) != hold[p].in_vc) other_open = 1'b1;
      end
    end
    if (hold_valid[p]) return other_open ? IN_HOLD_RULE : IN_JOINED;
    if (hold_start[p]) return IN_JOINED;
    if (picked[p]) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (!pick_hot[p][o]) continue;
        if (!out_win[o][p]) return IN_LOST;
        if (!out_enable[o]) return IN_CLOCK_OFF;
      end
      return IN_OTHER;
    end
    if (targets == '0) return IN_NO_VC;
    if (old_blocked[p] && soon_bid[p] != '0) return IN_HOLD_RULE;
    if ((targets & out_joined) != '0) return IN_JOINED;
    if ((targets & out_held) != '0) return IN_HELD;
    if ((targets & ~out_enable) != '0) return IN_CLOCK_OFF;
    return IN_OTHER;
  endfunction

  // Joined outputs that the waiting packets of an input want. An input stopped by its own hold
  // counts at the output it holds.
  function automatic logic [NUM_PORTS-1:0] joined_wanted(input int unsigned p);
    logic [NUM_PORTS-1:0] targets;
    targets = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (req[p][vc][slot].valid) targets[req[p][vc][slot].out_port] = 1'b1;
      end
    end
    targets &= out_joined;
    if (targets == '0) targets[hold[p].out_port] = 1'b1;
    return targets;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= ck_probe_t'(0);
      reads_out <= 0;
      sending <= '0;
    end else if (enabled) begin
      ck_probe_t next;
      next = stall;
      next.credit_wait = '0;

      // ROUTER INPUTS
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic waiting;
        ck_probe_input_e cause;
        waiting = 1'b0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          logic [NUM_LINKS-1:0][NUM_VCS-1:0] wanted;
          if (!bid[p][vc][0].valid) continue;
          waiting = 1'b1;
          if (req[p][vc][0].valid) continue;
          cause = head_cause(bid[p][vc][0].route, wanted);
          next.port[p][cause] += 1;
          next.credit_wait |= wanted;
        end
        // A flit read shows on read_valid one cycle later, so a joined cycle is counted then
        if (sending[p]) next.port[p][read_valid[p] ? IN_SENDING : IN_SEND_STALLED] += 1;
        sending[p] <= 1'b0;
        if (waiting) begin
          next.port[p][IN_WAITING] += 1;
          if (grant[p].valid) next.port[p][IN_GRANTED] += 1;
          else if (in_busy[p] && !in_last[p]) sending[p] <= 1'b1;
          else begin
            cause = input_cause(p);
            next.port[p][cause] += 1;
            if (cause == IN_JOINED) begin
              logic [NUM_PORTS-1:0] wanted_out;
              int unsigned share;
              wanted_out = joined_wanted(p);
              share = JOINED_SHARE / $countones(wanted_out);
              for (int o = 0; o < NUM_PORTS; o++) begin
                if (wanted_out[o]) next.joined_to[p][o] += share;
              end
            end
          end
        end
        if (p < NUM_LINKS) begin
          logic [15:0] slots;
          slots = '0;
          for (int vc = 0; vc < NUM_VCS; vc++) slots += 16'(occupancy[p][vc]);
          next.used_slots[p] = slots;
          next.held_flits[p] = stall.held_flits[p] + 16'(in_valid[p]) - 16'(read_valid[p]);
        end
      end

      // CREDITS OF EACH LINK
      for (int l = 0; l < NUM_LINKS; l++) begin
        next.link[l][LINK_TAKEN] += 32'(take[l].valid);
        for (int vc = 0; vc < NUM_VCS; vc++) next.link[l][LINK_RETURNED] += 32'(out_credit[l][vc]);
        next.link[l][LINK_ARRIVED] += 32'(in_valid[l] && in_flit[l].head);
        next.link[l][LINK_FREED] += 32'(in_free[l]);
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (!bid[l][vc][0].valid) continue;
          if (!req[l][vc][0].valid) next.link[l][LINK_HELD_NO_VC] += 32'(occupancy[l][vc]);
          else if ((out_joined[req[l][vc][0].out_port] || out_held[req[l][vc][0].out_port])
                   && !(grant[l].valid && grant[l].in_vc == ck_vc_t'(vc)))
            next.link[l][LINK_HELD_BLOCKED] += 32'(occupancy[l][vc]);
        end
      end

      // ESCAPE DROPS
      for (int o = 0; o < NUM_LINKS; o++) begin
        if (!take[o].valid || !is_adaptive(take[o].in_vc)) continue;
        if (ck_vc_kind(take[o].out_vc) == KIND_E) next.node[NODE_ESCAPE_DROPS] += 1;
        else next.node[NODE_ADAPTIVE_HOPS] += 1;
      end

      // INTERFACE
      next.node[NODE_CYCLES] += 1;
      next.node[NODE_INJECT_FLITS] += 32'(in_valid[PORT_H0]) + 32'(in_valid[PORT_H1]);
      if (axi_rsp.r_valid && axi_req.r_ready) next.node[NODE_READ_BEATS] += 1;
      if (axi_req.w_valid && axi_rsp.w_ready) next.node[NODE_WRITE_BEATS] += 1;
      if (out_valid[PORT_H0] && !out_ready[PORT_H0]) next.node[NODE_EJECT_REFUSED_H0] += 1;
      if (out_valid[PORT_H1] && !out_ready[PORT_H1]) next.node[NODE_EJECT_REFUSED_H1] += 1;
      if (reads_out == 0) next.node[NODE_READS_NONE] += 1;
      if (reads_out >= MAX_READS) next.node[NODE_READS_FULL] += 1;
      reads_out <= reads_out + 32'(axi_req.ar_valid && axi_rsp.ar_ready)
          - 32'(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last);
      if ((cmd_head_valid & ~cmd_window_ok) != '0) next.node[NODE_CMD_WINDOW] += 1;
      for (int q = 0; q < 4; q++) begin
        if (cmd_head_valid[q] && cmd_window_ok[q] && !msg_room[cmd_head_host[q]]) begin
          next.node[NODE_CMD_ROOM] += 1;
          break;
        end
      end
      if (issue_valid && !issue_ready) next.node[NODE_CMD_TABLE] += 1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[e] && entry_rdv[e] && entry_rts_out[e] && !entry_cts[e])
          next.node[NODE_CTS_WAITING] += 1;
      end
      if (nack_sent) next.node[NODE_NACKS] += 1;
      if (pkt_valid && !pkt_ready && !pkt_credit[pkt_host]) next.node[NODE_INJECT_CREDIT] += 1;
      stall <= next;
    end
  end

  // A window setting of zero acts as one and one above the largest as the largest, as in
  // ck_inject_msg.
  function automatic int unsigned window_limit(input logic [4:0] window);
    if (window == '0) return 1;
    if (32'(window) > CFG.max_window) return CFG.max_window;
    return 32'(window);
  endfunction

  // RESOURCES HELD PER MESSAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      now  <= 0;
    end else if (counting) begin
      ck_probe_count_t [HOLD_COUNTERS-1:0] next;
      int unsigned used;
      int unsigned full;
      next = held;
      now <= now + 1;
      next[HOLD_CYCLES] += 1;

      // Command queues
      used = 0;
      full = 0;
      for (int q = 0; q < 4; q++) begin
        used += 32'(cmd_count[q]);
        if (32'(cmd_count[q]) >= CFG.cmd_queue_depth) full = 1;
      end
      next[HOLD_CMD_USED] += used;
      next[HOLD_CMD_FULL] += full;

      // Send windows
      used = 0;
      full = 0;
      for (int c = 0; c < CFG.send_conns; c++) begin
        if (!sconn[c].enable) continue;
        next[HOLD_WINDOW_CONNS] += 1;
        used += 32'(conn_outstanding[c]);
        if (32'(conn_outstanding[c]) >= window_limit(sconn[c].window)) full++;
      end
      next[HOLD_WINDOW_USED] += used;
      next[HOLD_WINDOW_CONN_FULL] += full;
      next[HOLD_WINDOW_FULL] += 32'(full != 0);

      // Message table, each entry in one state
      used = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        ck_probe_hold_e state;
        if (!entry_valid[e]) continue;
        used++;
        if (entry_answered[e]) state = HOLD_TABLE_ANSWERED;
        else if (entry_sent[e]) state = HOLD_TABLE_UNANSWERED;
        else if (entry_rdv[e] && entry_cts[e]) state = HOLD_TABLE_SENDING;
        else if (entry_rdv[e] && entry_rts_out[e]) state = HOLD_TABLE_CTS_WAIT;
        else state = HOLD_TABLE_UNSENT;
        next[state] += 1;
      end
      next[HOLD_TABLE_USED] += used;
      next[HOLD_TABLE_FULL] += 32'(used == ENTRIES);

      // Staging and AXI bursts
      next[HOLD_STAGE_USED] += STAGE_SLOTS - 32'(stage_free);
      next[HOLD_STAGE_FULL] += 32'(stage_free == '0);
      next[HOLD_STAGE_NO_ROOM] += 32'(32'(stage_free) < MAX_PAYLOAD);
      next[HOLD_READS_USED] += 32'(reads);
      next[HOLD_READS_FULL] += 32'(32'(reads) >= MAX_READS);
      next[HOLD_WRITES_USED] += 32'(writes);
      next[HOLD_WRITES_FULL] += 32'(32'(writes) >= CFG.axi_max_writes);

      // Receive tracker
      next[HOLD_TRACKER_USED] += TRACKERS - 32'(tracker_free);
      next[HOLD_TRACKER_FULL] += 32'(tracker_free == '0);
      next[HOLD_TRACKER_DATA_WAIT] += $countones(tracker_data_wait);
      used = 0;
      for (int t = 0; t < TRACKERS; t++) used += 32'(tracker_writes[t] != '0);
      next[HOLD_TRACKER_WRITING] += used;
      // A freed entry keeps its done flag until it is allocated again
      next[HOLD_TRACKER_DONE] += $countones(tracker_done & ~tracker_held & ~tracker_unused);
      next[HOLD_TRACKER_HELD] += $countones(tracker_held);

      // Events and the wait for each CTS
      next[HOLD_ISSUED] += 32'(issue_fire);
      next[HOLD_RTS_SENT] += 32'(rts_sent_valid);
      next[HOLD_RELEASED] += 32'(table_release);
      if (rts_sent_valid) rts_cycle[rts_sent_entry[$clog2(ENTRIES)-1:0]] <= now;
      if (cts_valid) begin
        next[HOLD_CTS_TAKEN] += 1;
        next[HOLD_CTS_WAIT_SUM] += now - rts_cycle[cts_entry[$clog2(ENTRIES)-1:0]];
      end
      held <= next;
    end
  end

endmodule

// SIGNALS OBSERVED
// Every internal name the probes depend on is in this bind. The power build dumps ck_icn and
// leaves the probes out.
`ifndef CK_TORUS_DUMP
bind ck_icn ck_torus_probe #(
    .CFG(CFG)
) u_probe (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .bid           (u_router.bid),
    .req           (u_router.vc_req),
    .grant         (u_router.grant),
    .take          (u_router.take),
    .credit_state  (u_router.credit_state),
    .in_busy       (u_router.in_busy),
    .in_last       (u_router.in_last),
    .in_valid      (u_router.in_valid),
    .in_flit       (in_flit),
    .in_free       (in_free_valid),
    .out_credit    (out_credit),
    .read_valid    (u_router.read_valid),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .occupancy     (u_router.in_occupancy),
    .out_enable    (u_router.out_enable),
    .out_joined    (u_router.u_swalloc.out_joined),
    .out_held      (u_router.u_swalloc.out_held),
    .hold_valid    (u_router.u_swalloc.hold_valid),
    .hold          (u_router.u_swalloc.hold),
    .hold_start    (u_router.u_swalloc.hold_start),
    .picked        (u_router.u_swalloc.in_pick_old | u_router.u_swalloc.in_rr_used
                    | u_router.u_swalloc.in_soon_used),
    .pick_hot      (u_router.u_swalloc.pick_hot),
    .out_win       (u_router.u_swalloc.out_win),
    .old_blocked   (u_router.u_swalloc.chosen_blocked_now),
    .soon_bid      (u_router.u_swalloc.vc_soon_bid),
    .axi_req       (axi_req),
    .axi_rsp       (axi_rsp),
    .cmd_head_valid(u_inject.u_cmdq.head_valid),
    .cmd_window_ok (u_inject.head_window_ok),
    .cmd_head_host (u_inject.head_host),
    .msg_room      (u_inject.msg_room),
    .issue_valid   (u_inject.issue_valid),
    .issue_ready   (u_inject.issue_ready),
    .entry_valid   (u_inject.u_msg.entry_valid),
    .entry_rdv     (u_inject.u_msg.entry_rdv),
    .entry_rts_out (u_inject.u_msg.entry_rts_out),
    .entry_cts     (u_inject.u_msg.entry_cts),
    .nack_sent     (eject_evt.nack_sent),
    .pkt_valid     (u_inject.pkt_valid),
    .pkt_ready     (u_inject.pkt_ready),
    .pkt_host      (u_inject.pkt.host),
    .pkt_credit    (u_inject.u_send.pkt_credit),
    .cmd_count        (u_inject.u_cmdq.queue_count),
    .sconn            (u_inject.sconn),
    .conn_outstanding (u_inject.u_msg.conn_outstanding),
    .entry_sent       (u_inject.u_msg.entry_sent),
    .entry_answered   (u_inject.u_msg.entry_answered),
    .issue_fire       (u_inject.issue_fire),
    .rts_sent_valid   (u_inject.rts_sent_valid),
    .rts_sent_entry   (u_inject.rts_sent_entry),
    .cts_valid        (u_inject.cts_valid),
    .cts_entry        (u_inject.cts_entry),
    .table_release    (u_inject.u_msg.take_entry),
    .stage_free       (u_inject.stage_free),
    .reads            (u_inject.u_fetch.reads),
    .writes           (u_eject.u_wr.burst_count),
    .tracker_free     (u_eject.u_msg.free_count),
    .tracker_data_wait(u_eject.u_msg.u_trk.rdv_open_q),
    .tracker_writes   (u_eject.u_msg.u_trk.outstanding_q),
    .tracker_done     (u_eject.u_msg.u_trk.done),
    .tracker_held     (u_eject.u_msg.u_trk.held_q),
    .tracker_unused   (u_eject.u_msg.u_trk.free_q),
    .probe         ()
);
`endif
