// Transaction-level reference model of message delivery, memory contents and completion order.
package ck_ref_pkg;
  import ck_pkg::*;

  `include "ck_ref_route.svh"

  localparam int unsigned REF_MAX_NODES = 32;
  localparam int unsigned REF_CONNS = 64;
  localparam int unsigned PACKET_BYTES = MAX_PAYLOAD * FLIT_BYTES;

  // What the receiver may do with one byte of a message.
  typedef enum int {
    BYTE_MUST,     // written exactly once with the source data
    BYTE_MAY,      // written at most once, with the source data if written
    BYTE_MUST_NOT  // never written
  } ck_ref_byte_e;

  // SOURCE DATA
  // Memory that was never written reads as this pattern, so every source buffer is known.
  function automatic logic [7:0] ck_ref_fill_byte(input int unsigned node,
                                                  input longint unsigned addr);
    logic [63:0] mix;
    mix = 64'(addr) ^ (64'(node + 1) << 52);
    mix = mix * 64'h9E37_79B9_7F4A_7C15;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hBF58_476D_1CE4_E5B9;
    mix = mix ^ (mix >> 32);
    return mix[7:0];
  endfunction

  function automatic logic [FLIT_W-1:0] ck_ref_fill_line(input int unsigned node,
                                                         input longint unsigned addr);
    logic [FLIT_W-1:0] line;
    for (int b = 0; b < FLIT_BYTES; b++) line[8*b+:8] = ck_ref_fill_byte(node, addr + b);
    return line;
  endfunction

  function automatic int unsigned ck_ref_packets(input int unsigned length);
    return (length + PACKET_BYTES - 1) / PACKET_BYTES;
  endfunction

  // Payload flits of packet n of a message.
  function automatic int unsigned ck_ref_packet_len(input int unsigned length,
                                                    input int unsigned n);
    int unsigned left;
    left = length - n * PACKET_BYTES;
    if (left > PACKET_BYTES) left = PACKET_BYTES;
    return (left + FLIT_BYTES - 1) / FLIT_BYTES;
  endfunction

  // Ordered traffic of a pair uses H1 when the sum of both nodes' coordinates is odd.
  function automatic bit ck_ref_pair_host(input ck_xyz_t a, input ck_xyz_t b);
    int unsigned sum;
    sum = int'(a.x) + int'(a.y) + int'(a.z) + int'(b.x) + int'(b.y) + int'(b.z);
    return sum % 2 == 1;
  endfunction

  // MESSAGE
  class ck_ref_msg;
    int unsigned id;
    int unsigned src;
    int unsigned dst;
    int unsigned sconn;
    int unsigned rconn;
    logic [GEN_W-1:0] gen;
    logic [1:0] qid;
    ck_cmd_desc_t desc;
    bit bad;  // refused at acceptance
    bit accepted;
    longint unsigned accept_cycle;
    int seq;
    bit free;  // caught by a reset, any single outcome accepted
    bit source_reset;  // its own node was reset after the command was queued, never issued
    bit nack_ok;  // the receiver may refuse it
    bit poisoned;  // a source beat is read with an error
    bit send_done;
    ck_status_e send_status;
    longint unsigned send_cycle;
    bit recv_done;
    ck_status_e recv_status;
    longint unsigned recv_cycle;
    bit response_seen;
    bit must_be_refused;  // a later message completed at the receiver first
    bit timeout_ok;  // a send connection reset may end it with TIMEOUT at the sender
    bit close_ok;  // a receive connection reset may close it, with no completion and no answer
    bit must_be_closed;  // a later message completed at the receiver first
    int unsigned packets;
    bit packet_seen[];
    longint unsigned first_header_cycle;
    longint unsigned last_header_cycle;  // last payload packet or RTS on its first link
    // Per packet slot: payload packets 0 to packets-1, then RTS, CTS and the ACK or NACK.
    int hops[];  // link hops seen
    int last_port[];
    ck_vc_t last_vc[];
    int last_node[];
    int delivered[];  // arrivals at the destination node
    int order[];  // position among the ordered packets of its node pair and class
    longint unsigned path_sig[];
    bit rendezvous;  // the sender must use RTS, CTS and DATA
    int tracker;  // index named by the CTS
    int arrivals;  // payload packets delivered so far
    bit out_of_order;  // a payload packet arrived before an earlier one
    longint unsigned last_data_cycle;  // last payload packet delivered
    bit finished_counted;
    bit retired;

    function new(input int unsigned id);
      this.id = id;
      seq = -1;
      first_header_cycle = 0;
      tracker = -1;
    endfunction

    function int unsigned rts_slot();
      return packets;
    endfunction

    function int unsigned cts_slot();
      return packets + 1;
    endfunction

    function int unsigned resp_slot();
      return packets + 2;
    endfunction

    // Payload packets delivered over more than one path.
    function bit multi_path();
      for (int n = 1; n < int'(packets); n++) if (path_sig[n] != path_sig[0]) return 1;
      return 0;
    endfunction

    function int unsigned length();
      return int'(desc.length);
    endfunction

    function string name();
      return $sformatf(
          "msg %0d (node %0d conn %0d -> node %0d conn %0d, %0d bytes, tag %h seq %0d)",
          id,
          src,
          sconn,
          dst,
          rconn,
          desc.length,
          desc.tag,
          seq
      );
    endfunction
  endclass

  typedef struct {
    int unsigned     node;
    longint unsigned low;
    longint unsigned high;
  } ck_ref_range_t;

  typedef class ck_ref_escape_mon;

  // MODEL
  class ck_ref_model;
    int unsigned num_nodes;
    ck_route_cfg_t node_cfg[REF_MAX_NODES];
    int sconn_dst[REF_MAX_NODES][REF_CONNS];
    int sconn_remote[REF_MAX_NODES][REF_CONNS];
    logic [GEN_W-1:0] sconn_gen[REF_MAX_NODES][REF_CONNS];
    int rconn_src[REF_MAX_NODES][REF_CONNS];
    int rconn_remote[REF_MAX_NODES][REF_CONNS];
    logic [GEN_W-1:0] rconn_gen[REF_MAX_NODES][REF_CONNS];
    int unsigned next_seq[REF_MAX_NODES][REF_CONNS];

    ck_ref_msg messages[$];
    ck_ref_msg by_tag[int unsigned];
    ck_ref_msg by_imm[int unsigned];
    ck_ref_msg by_request[string];  // destination, receive connection, gen, seq
    ck_ref_msg by_response[string];  // source, send connection, gen, seq
    ck_ref_msg send_list[string][$];  // source, send connection, gen, in seq order
    ck_ref_msg recv_list[string][$];  // destination, receive connection, gen
    ck_ref_msg dest_line[longint unsigned];
    ck_ref_range_t read_errors[$];
    ck_ref_range_t write_errors[$];  // destination bytes answered with SLVERR or DECERR

    int unsigned errors;
    int unsigned max_errors = 20;
    bit reset_window;  // a node reset is in progress, gaps are expected
    int unsigned bad_cmd_bound;  // cycles from acceptance to BAD_CMD, 0 for no check
    int unsigned seq_gap_count;
    int unsigned nack_count;
    int unsigned timeout_count;  // send completions with TIMEOUT
    int unsigned rx_timeout_count;  // receive completions with TIMEOUT
    bit check_reserved;  // reserved header fields must be zero on the links
    bit node_adaptive[REF_MAX_NODES];
    int unsigned node_eager_max[REF_MAX_NODES];

    // Progress, delivery and throughput
    int unsigned finished_count;
    ck_ref_msg open_msgs[int unsigned];  // accepted and not finished, by id
    ck_ref_msg unsent[int unsigned];  // accepted, no send completion yet, by id
    bit node_down[REF_MAX_NODES];  // reset and not yet back, packets sent to it are lost
    longint unsigned last_progress;
    bit measuring;
    longint unsigned delivered_flits[NUM_CLASSES];  // flits crossing their last link while measuring
    int last_hop_class;  // class of the header just seen if it crossed its last link, else -1
    longint unsigned delivered_packets;
    int unsigned pair_sent[string];
    int unsigned pair_seen[string];
    int unsigned send_head[string];  // first list entry not yet finished
    int unsigned recv_head[string];
    ck_ref_escape_mon esc;
    longint unsigned now;

    function new(input int unsigned num_nodes);
      this.num_nodes = num_nodes;
      for (int n = 0; n < REF_MAX_NODES; n++) begin
        node_cfg[n] = '0;
        for (int c = 0; c < REF_CONNS; c++) begin
          sconn_dst[n][c] = -1;
          rconn_src[n][c] = -1;
          sconn_remote[n][c] = 0;
          rconn_remote[n][c] = 0;
          sconn_gen[n][c] = '0;
          rconn_gen[n][c] = '0;
          next_seq[n][c] = 0;
        end
        node_adaptive[n]  = 0;
        node_eager_max[n] = 4096;
        node_down[n] = 0;
      end
    endfunction

    // Routing mode and eager threshold of a node, as written to MODE and EAGER_MAX.
    function void set_mode(input int unsigned node, input bit adaptive,
                           input int unsigned eager_max);
      node_adaptive[node]  = adaptive;
      node_eager_max[node] = eager_max;
      node_cfg[node].adaptive_en = adaptive;
    endfunction

    function bit finished(input ck_ref_msg m);
      return m.free || (m.send_done && (m.bad || m.recv_done || m.send_status == ST_NACK ||
                                         m.send_status == ST_TIMEOUT));
    endfunction

    // A message that a receive connection reset closed ends with TIMEOUT at its sender.
    function bit closed(input ck_ref_msg m);
      return m.close_ok && !m.recv_done && m.send_done && m.send_status == ST_TIMEOUT;
    endfunction

    // Counts a message once when it finishes, for the progress watchdogs.
    function void note_progress(input ck_ref_msg m);
      last_progress = now;
      if (m == null || m.finished_counted || !finished(m)) return;
      m.finished_counted = 1;
      finished_count++;
      if (open_msgs.exists(m.id)) open_msgs.delete(m.id);
    endfunction

    // Marks every unfinished message as caught by a fault, so that any single outcome passes.
    function void free_unfinished();
      foreach (open_msgs[id]) begin
        open_msgs[id].free = 1;
      end
      foreach (open_msgs[id]) note_progress(open_msgs[id]);
    endfunction

    // Drops a finished message from the lookup tables, so that a long test keeps them small and
    // the destination buffer may be used again.
    function void retire(input ck_ref_msg m);
      if (m.retired || !finished(m)) return;
      m.retired = 1;
      if (m.bad) return;
      for (int o = 0; o < m.length(); o += FLIT_BYTES) begin
        longint unsigned line;
        line = (longint'(m.dst) << 48) | ((longint'(m.desc.remote_addr) + o) >> 5);
        if (dest_line.exists(line) && dest_line[line] == m) dest_line.delete(line);
      end
    endfunction

    function void fail(input string what);
      errors++;
      if (errors <= max_errors) $display("%%Error: ref: %s", what);
      if (errors == max_errors) $display("ref: further errors are counted only");
    endfunction

    // CONFIGURATION
    function void set_node(input int unsigned node, input ck_route_cfg_t cfg);
      node_cfg[node] = cfg;
    endfunction

    function int node_of(input ck_xyz_t coord);
      for (int n = 0; n < num_nodes; n++) if (node_cfg[n].here == coord) return n;
      return -1;
    endfunction

    function void set_sconn(input int unsigned node, input int unsigned conn, input int dst,
                            input int unsigned remote, input logic [GEN_W-1:0] gen);
      sconn_dst[node][conn] = dst;
      sconn_remote[node][conn] = remote;
      sconn_gen[node][conn] = gen;
    endfunction

    function void set_rconn(input int unsigned node, input int unsigned conn, input int src,
                            input int unsigned remote, input logic [GEN_W-1:0] gen);
      rconn_src[node][conn] = src;
      rconn_remote[node][conn] = remote;
      rconn_gen[node][conn] = gen;
    endfunction

    // Software reset of a connection: numbering starts again at zero.
    function void reset_sconn(input int unsigned node, input int unsigned conn);
      next_seq[node][conn] = 0;
    endfunction

    // Commands still queued at SCONN_RESET take their sequence numbers and generation at issue,
    // after the reset. The caller has already given the connection its new generation and reset
    // its numbering, and names the queued messages in queue order.
    function void renumber_queued(input ck_ref_msg queued[$]);
      foreach (queued[k]) begin
        ck_ref_msg m;
        string     send_key;
        string     recv_key;
        m = queued[k];
        send_key = list_key(m.src, m.sconn, m.gen);
        recv_key = list_key(m.dst, m.rconn, m.gen);
        by_request.delete(request_key(m.dst, m.rconn, m.gen, m.seq));
        by_response.delete(request_key(m.src, m.sconn, m.gen, m.seq));
        for (int j = 0; j < send_list[send_key].size(); j++) begin
          if (send_list[send_key][j] == m) begin
            send_list[send_key].delete(j);
            break;
          end
        end
        for (int j = 0; j < recv_list[recv_key].size(); j++) begin
          if (recv_list[recv_key][j] == m) begin
            recv_list[recv_key].delete(j);
            break;
          end
        end
        m.rconn = sconn_remote[m.src][m.sconn];
        m.gen = sconn_gen[m.src][m.sconn];
        m.seq = int'(next_seq[m.src][m.sconn]);
        next_seq[m.src][m.sconn] = (next_seq[m.src][m.sconn] + 1) % (1 << MSG_SEQ_W);
        by_request[request_key(m.dst, m.rconn, m.gen, m.seq)] = m;
        by_response[request_key(m.src, m.sconn, m.gen, m.seq)] = m;
        send_list[list_key(m.src, m.sconn, m.gen)].push_back(m);
        recv_list[list_key(m.dst, m.rconn, m.gen)].push_back(m);
      end
    endfunction

    // Everything of a reset node that has not finished may end in any one way, or not at all.
    function void node_reset(input int unsigned node);
      foreach (messages[k]) begin
        ck_ref_msg m;
        m = messages[k];
        if (m.src != node && m.dst != node) continue;
        if (m.src == node && !m.send_done) begin
          m.source_reset = 1;
          if (unsent.exists(m.id)) unsent.delete(m.id);
        end
        if (m.bad && m.send_done) continue;
        if (m.send_done && (m.recv_done || m.send_status == ST_NACK)) continue;
        m.free = 1;
        note_progress(m);
      end
      for (int c = 0; c < REF_CONNS; c++) begin
        next_seq[node][c]  = 0;
        sconn_dst[node][c] = -1;
        rconn_src[node][c] = -1;
      end
    endfunction

    // From a node's reset until its links are up again, a packet sent towards it on a link can be
    // lost with the rest of the survivor's replay buffer, whatever its destination.
    function void node_gone(input int unsigned node);
      node_down[node] = 1;
    endfunction

    function void node_back(input int unsigned node);
      node_down[node] = 0;
    endfunction

    // Source bytes [low, high) of a node are read with an error response.
    function void add_read_error(input int unsigned node, input longint unsigned low,
                                 input longint unsigned high);
      read_errors.push_back('{node: node, low: low, high: high});
    endfunction

    function bit read_error_at(input int unsigned node, input longint unsigned addr);
      foreach (read_errors[k]) begin
        if (read_errors[k].node == node && addr >= read_errors[k].low && addr < read_errors[k].high)
          return 1;
      end
      return 0;
    endfunction

    // Destination bytes [low, high) of a node get an error write response.
    function void add_write_error(input int unsigned node, input longint unsigned low,
                                  input longint unsigned high);
      write_errors.push_back('{node: node, low: low, high: high});
    endfunction

    function bit write_error_at(input int unsigned node, input longint unsigned addr);
      foreach (write_errors[k]) begin
        if (write_errors[k].node == node && addr >= write_errors[k].low &&
            addr < write_errors[k].high)
          return 1;
      end
      return 0;
    endfunction

    function bit write_error_in(input ck_ref_msg m);
      for (int o = 0; o < m.length(); o += FLIT_BYTES) begin
        if (write_error_at(m.dst, longint'(m.desc.remote_addr) + o)) return 1;
      end
      return 0;
    endfunction

    // MESSAGES
    // Registers a command before it is pushed. Tags and immediates must be unique in a test.
    function ck_ref_msg add_message(input int unsigned src, input logic [1:0] qid,
                                    input ck_cmd_desc_t desc);
      ck_ref_msg m;
      m = new(messages.size());
      m.src = src;
      m.qid = qid;
      m.desc = desc;
      m.sconn = int'(desc.conn);
      m.bad = desc.opcode != OP_PUT || desc.local_addr[4:0] != '0 ||
          desc.remote_addr[4:0] != '0 || desc.length == '0 ||
          int'(desc.length) > int'(MAX_MSG_BYTES) || sconn_dst[src][desc.conn] < 0;
      if (!m.bad) begin
        m.dst = sconn_dst[src][desc.conn];
        m.rconn = sconn_remote[src][desc.conn];
        m.gen = sconn_gen[src][desc.conn];
        m.packets = ck_ref_packets(m.length());
        m.packet_seen = new[m.packets];
        m.hops = new[m.packets + 3];
        m.last_port = new[m.packets + 3];
        m.last_vc = new[m.packets + 3];
        m.last_node = new[m.packets + 3];
        m.delivered = new[m.packets + 3];
        m.order = new[m.packets + 3];
        m.path_sig = new[m.packets + 3];
        for (int n = 0; n < m.packets; n++) m.packet_seen[n] = 0;
        for (int n = 0; n < m.packets + 3; n++) begin
          m.hops[n] = 0;
          m.delivered[n] = 0;
          m.order[n] = -1;
          m.path_sig[n] = 0;
        end
        for (int o = 0; o < m.length(); o += FLIT_BYTES) begin
          if (read_error_at(src, longint'(desc.local_addr) + o)) m.poisoned = 1;
        end
        for (int o = 0; o < m.length(); o += FLIT_BYTES) begin
          longint unsigned line;
          line = (longint'(m.dst) << 48) | ((longint'(desc.remote_addr) + o) >> 5);
          if (dest_line.exists(line)) fail($sformatf("%s overlaps another destination", m.name()));
          dest_line[line] = m;
        end
      end
      if (by_tag.exists(int'(desc.tag) | (src << 16))) fail("tag used twice");
      if (by_imm.exists(int'(desc.imm))) fail("immediate used twice");
      by_tag[int'(desc.tag)|(src<<16)] = m;
      by_imm[int'(desc.imm)] = m;
      messages.push_back(m);
      return m;
    endfunction

    function string request_key(input int unsigned dst, input int unsigned rconn,
                                input logic [GEN_W-1:0] gen, input int unsigned seq);
      return $sformatf("%0d/%0d/%0d/%0d", dst, rconn, gen, seq);
    endfunction

    function string list_key(input int unsigned node, input int unsigned conn,
                             input logic [GEN_W-1:0] gen);
      return $sformatf("%0d/%0d/%0d", node, conn, gen);
    endfunction

    // The command port took a command. Commands of one connection must use one queue, so they are
    // issued in the order they are taken and their sequence numbers are known here.
    function void on_accept(input int unsigned node, input ck_cmd_desc_t desc,
                            input longint unsigned cycle);
      ck_ref_msg m;
      int key;
      key = int'(desc.tag) | (node << 16);
      if (!by_tag.exists(key)) begin
        fail($sformatf("node %0d accepted an unknown command, tag %h", node, desc.tag));
        return;
      end
      m = by_tag[key];
      if (m.accepted) fail($sformatf("%s accepted twice", m.name()));
      m.accepted = 1;
      m.accept_cycle = cycle;
      open_msgs[m.id] = m;
      last_progress = cycle;
      if (m.source_reset) return;
      unsent[m.id] = m;
      if (m.bad) return;
      m.rendezvous = node_adaptive[node] && m.length() > int'(node_eager_max[node]);
      m.seq = int'(next_seq[node][m.sconn]);
      next_seq[node][m.sconn] = (next_seq[node][m.sconn] + 1) % (1 << MSG_SEQ_W);
      by_request[request_key(m.dst, m.rconn, m.gen, m.seq)] = m;
      by_response[request_key(m.src, m.sconn, m.gen, m.seq)] = m;
      send_list[list_key(m.src, m.sconn, m.gen)].push_back(m);
      recv_list[list_key(m.dst, m.rconn, m.gen)].push_back(m);
    endfunction

    // Receive completion status the model expects of a message.
    function ck_status_e expected_status(input ck_ref_msg m);
      if (write_error_in(m)) return ST_WRITE_ERR;
      return m.poisoned ? ST_READ_ERR : ST_OK;
    endfunction

    // Every earlier message of the list must be finished already or be free.
    // Every earlier message of the list must be finished already or be free. The head index
    // skips the finished front of the list, so long runs stay linear.
    function void check_order(input string key, input ck_ref_msg m, input bit recv,
                              input string what);
      int unsigned head;
      if (recv) begin
        head = recv_head.exists(key) ? recv_head[key] : 0;
        while (head < recv_list[key].size() && recv_list[key][head] != m &&
               (recv_list[key][head].recv_done || recv_list[key][head].free))
          head++;
        recv_head[key] = head;
        for (int k = int'(head); k < recv_list[key].size(); k++) begin
          ck_ref_msg e;
          e = recv_list[key][k];
          if (e == m) return;
          if (e.recv_done || e.free || m.free) continue;
          if (e.nack_ok) begin
            e.must_be_refused = 1;
            continue;
          end
          if (e.close_ok) begin
            e.must_be_closed = 1;
            continue;
          end
          fail($sformatf("%s completion of seq %0d before seq %0d", what, m.seq, e.seq));
        end
      end else begin
        head = send_head.exists(key) ? send_head[key] : 0;
        while (head < send_list[key].size() && send_list[key][head] != m &&
               (send_list[key][head].send_done || send_list[key][head].free))
          head++;
        send_head[key] = head;
        for (int k = int'(head); k < send_list[key].size(); k++) begin
          ck_ref_msg e;
          e = send_list[key][k];
          if (e == m) return;
          if (e.send_done || e.free || m.free) continue;
          fail($sformatf("%s completion of seq %0d before seq %0d", what, m.seq, e.seq));
        end
      end
    endfunction

    // COMPLETIONS
    function ck_ref_msg on_completion(input int unsigned node, input ck_cpl_t cpl,
                                      input longint unsigned cycle);
      ck_ref_msg m;
      if (!cpl.recv) begin
        int key;
        key = int'(cpl.tag) | (node << 16);
        if (!by_tag.exists(key)) begin
          fail($sformatf("node %0d send completion with unknown tag %h", node, cpl.tag));
          return null;
        end
        m = by_tag[key];
        if (m.send_done) begin
          fail($sformatf("second send completion of %s", m.name()));
          return null;
        end
        m.send_done   = 1;
        m.send_status = cpl.status;
        m.send_cycle  = cycle;
        if (unsent.exists(m.id)) unsent.delete(m.id);
        if (!m.accepted) fail($sformatf("send completion of %s before acceptance", m.name()));
        if (int'(cpl.conn) != int'(m.desc.conn)) begin
          fail($sformatf("send completion of %s names conn %0d", m.name(), cpl.conn));
        end
        if (m.bad) begin
          if (cpl.status != ST_BAD_CMD) begin
            fail($sformatf("refused %s completed with status %s", m.name(), cpl.status.name()));
          end
          if (cpl.seq != '0)
            fail($sformatf("refused %s completed with seq %0d", m.name(), cpl.seq));
          if (bad_cmd_bound != 0 && cycle - m.accept_cycle > bad_cmd_bound) begin
            fail(
                $sformatf(
                "refused %s completed %0d cycles after acceptance", m.name(), cycle - m.accept_cycle
                ));
          end
          return m;
        end
        if (cpl.status == ST_TIMEOUT) timeout_count++;
        if (m.free) return m;
        if (int'(cpl.seq) != m.seq) begin
          fail($sformatf("send completion of %s carries seq %0d", m.name(), cpl.seq));
        end
        if (cpl.status == ST_NACK) begin
          nack_count++;
          if (!m.nack_ok) fail($sformatf("%s refused by the receiver", m.name()));
          if (m.recv_done && m.recv_status != ST_SEQ_GAP) begin
            fail($sformatf("%s refused after its receive completion", m.name()));
          end
        end else if (cpl.status != expected_status(m) &&
                     !(cpl.status == ST_TIMEOUT && (m.timeout_ok || m.close_ok))) begin
          fail($sformatf(
               "send completion of %s with status %s, expected %s",
               m.name(),
               cpl.status.name(),
               expected_status(
                   m
               ).name()
               ));
        end
        check_order(list_key(m.src, m.sconn, m.gen), m, 0, "send");
        return m;
      end

      // Receive completion, matched by its immediate, or a sequence gap by its number.
      if (cpl.status == ST_SEQ_GAP) begin
        string key;
        seq_gap_count++;
        key = request_key(node, int'(cpl.conn), rconn_gen[node][cpl.conn], int'(cpl.seq));
        if (!by_request.exists(key)) begin
          fail($sformatf(
               "node %0d sequence gap at conn %0d seq %0d matches no message",
               node,
               cpl.conn,
               cpl.seq
               ));
          return null;
        end
        m = by_request[key];
        if (!m.free && !m.nack_ok) fail($sformatf("sequence gap reported for %s", m.name()));
        return m;
      end
      if (!by_imm.exists(int'(cpl.imm))) begin
        fail($sformatf("node %0d receive completion with unknown immediate %h", node, cpl.imm));
        return null;
      end
      m = by_imm[int'(cpl.imm)];
      if (m.bad) begin
        fail($sformatf("receive completion of refused %s", m.name()));
        return null;
      end
      if (m.recv_done) begin
        fail($sformatf("second receive completion of %s", m.name()));
        return null;
      end
      m.recv_done   = 1;
      m.recv_status = cpl.status;
      m.recv_cycle  = cycle;
      if (cpl.status == ST_TIMEOUT) rx_timeout_count++;
      if (m.free) return m;
      if (node != m.dst || int'(cpl.conn) != m.rconn || int'(cpl.seq) != m.seq ||
          int'(cpl.length) != m.length()) begin
        fail($sformatf(
             "receive completion of %s at node %0d names conn %0d seq %0d length %0d",
             m.name(),
             node,
             cpl.conn,
             cpl.seq,
             cpl.length
             ));
      end
      if (m.send_done && m.send_status == ST_NACK) begin
        fail($sformatf("receive completion of refused %s", m.name()));
      end
      if (m.must_be_closed) begin
        fail($sformatf("receive completion of %s after a later message of its connection",
                       m.name()));
      end
      if (m.send_done && m.send_status == ST_TIMEOUT && m.close_ok && !m.timeout_ok) begin
        fail($sformatf("receive completion of %s after its sender timed it out", m.name()));
      end
      if (cpl.status != expected_status(m)) begin
        fail($sformatf(
             "receive completion of %s with status %s, expected %s",
             m.name(),
             cpl.status.name(),
             expected_status(
                 m
             ).name()
             ));
      end
      check_order(list_key(m.dst, m.rconn, m.gen), m, 1, "receive");
      return m;
    endfunction

    // MEMORY
    // Rule for byte o of a message at its destination.
    // Only the bytes of a poisoned flit are kept out of memory; the other flits of its packet are
    // written like any other.
    function ck_ref_byte_e byte_rule(input ck_ref_msg m, input int unsigned o);
      if (m.free) return BYTE_MAY;
      if (m.send_done && m.send_status == ST_NACK) return BYTE_MUST_NOT;
      if (m.nack_ok && !m.recv_done) return BYTE_MAY;
      if (m.close_ok && !m.recv_done) return BYTE_MAY;
      if (write_error_at(m.dst, longint'(m.desc.remote_addr) + o)) return BYTE_MAY;
      if (read_error_at(m.src, longint'(m.desc.local_addr) + (o & ~32'(FLIT_BYTES - 1)))) begin
        return BYTE_MUST_NOT;
      end
      return BYTE_MUST;
    endfunction

    function ck_ref_msg message_at(input int unsigned node, input longint unsigned addr);
      longint unsigned line;
      ck_ref_msg m;
      line = (longint'(node) << 48) | (addr >> 5);
      if (!dest_line.exists(line)) return null;
      m = dest_line[line];
      if (addr >= longint'(m.desc.remote_addr) + m.length()) return null;
      return m;
    endfunction

    function logic [7:0] expected_byte(input ck_ref_msg m, input int unsigned o);
      return ck_ref_fill_byte(m.src, longint'(m.desc.local_addr) + o);
    endfunction

    // LINKS
    function string pair_key(input int src, input int dst, input int cls);
      return $sformatf("%0d/%0d/%0d", src, dst, cls);
    endfunction

    // A header left node's link port. Returns the message and its packet slot, or null.
    function ck_ref_msg on_header(input int unsigned node, input int unsigned port,
                                  input ck_hdr_flit_t flit, input bit poisoned,
                                  input longint unsigned cycle, output int packet);
      ck_hdr_t   hdr;
      ck_ref_msg m;
      ck_ptype_e ptype;
      int        dst;
      int        src;
      int        next;
      int        slot;
      bit        response;
      bit        adaptive;
      string     where;
      string     key;
      hdr = flit.hdr;
      ptype = hdr.route.ptype;
      packet = -1;
      last_hop_class = -1;
      where = $sformatf("node %0d port %0d cycle %0d", node, port, cycle);
      if (poisoned) fail($sformatf("%s: poisoned header", where));
      dst = node_of(hdr.route.dst);
      src = node_of(hdr.route.src);
      if (dst < 0 || src < 0) begin
        fail($sformatf(
             "%s: header with unknown node, dst %h src %h", where, hdr.route.dst, hdr.route.src));
        return null;
      end
      if (!(ptype inside {PT_EAGER_FIRST, PT_EAGER_NEXT, PT_RTS, PT_DATA, PT_CTS, PT_ACK, PT_NACK}))
      begin
        fail($sformatf("%s: unknown packet type %h", where, ptype));
        return null;
      end
      response = ck_ptype_class(ptype) == CLASS_RSP;
      adaptive = ptype == PT_DATA || ptype == PT_CTS;
      key = request_key(dst, int'(hdr.conn), hdr.gen, int'(hdr.seq));
      if (response ? !by_response.exists(key) : !by_request.exists(key)) begin
        if (!reset_window) begin
          fail($sformatf("%s: %s type %h %s matches no message", where,
                         response ? "response" : "request", ptype, key));
        end
        return null;
      end
      m = response ? by_response[key] : by_request[key];
      if (src != (response ? int'(m.dst) : int'(m.src))) begin
        fail($sformatf("%s: type %h of %s from node %0d", where, ptype, m.name(), src));
      end

      // Packet type against the message and the sender's mode
      if (ptype inside {PT_EAGER_FIRST, PT_EAGER_NEXT} && m.rendezvous && !m.free)
        fail($sformatf("%s: %s sent eager, expected a rendezvous", where, m.name()));
      if (ptype inside {PT_RTS, PT_DATA, PT_CTS} && !m.rendezvous && !m.free)
        fail($sformatf("%s: %s packet type %h, expected eager", where, m.name(), ptype));
      if (hdr.route.adaptive != adaptive)
        fail($sformatf("%s: type %h with adaptive bit %0d", where, ptype, hdr.route.adaptive));
      if (!adaptive && hdr.route.dst_host != ck_ref_pair_host(hdr.route.src, hdr.route.dst)) begin
        fail($sformatf("%s: dst_host %0d for an ordered pair", where, hdr.route.dst_host));
      end

      if (check_reserved) check_reserved_fields(flit, ptype, where);

      case (ptype)
        PT_ACK, PT_NACK: begin
          slot = int'(m.resp_slot());
          if (hdr.route.len != 0)
            fail($sformatf("%s: response with %0d flits", where, hdr.route.len));
          if (ptype == PT_NACK) begin
            if (hdr.msg.ack.status != ST_NACK)
              fail($sformatf("%s: NACK status %0d", where, hdr.msg.ack.status));
            if (!m.nack_ok && !m.free) fail($sformatf("%s: NACK of %s", where, m.name()));
          end else if (!m.free && hdr.msg.ack.status != expected_status(m)) begin
            fail($sformatf("%s: ACK of %s with status %0d", where, m.name(), hdr.msg.ack.status));
          end
          m.response_seen = 1;
        end
        PT_CTS: begin
          slot = int'(m.cts_slot());
          if (hdr.route.len != 0) fail($sformatf("%s: CTS with %0d flits", where, hdr.route.len));
          if (m.delivered[m.rts_slot()] == 0 && !m.free)
            fail($sformatf("%s: CTS of %s before its RTS arrived", where, m.name()));
          if (m.tracker >= 0 && int'(hdr.msg.cts.tracker) != m.tracker && !m.free)
            fail($sformatf("%s: CTS of %s changed tracker", where, m.name()));
          m.tracker = int'(hdr.msg.cts.tracker);
        end
        PT_RTS: begin
          slot = int'(m.rts_slot());
          if (hdr.route.len != 0) fail($sformatf("%s: RTS with %0d flits", where, hdr.route.len));
          check_first_fields(m, hdr, where);
        end
        default: begin
          int unsigned offset;
          offset = ptype == PT_EAGER_FIRST ? 0 : int'(hdr.msg.data.offset);
          if (offset % PACKET_BYTES != 0 || offset >= m.length()) begin
            fail($sformatf("%s: %s packet at offset %0d", where, m.name(), offset));
            return null;
          end
          slot = int'(offset / PACKET_BYTES);
          if (ptype != PT_DATA && (slot == 0) != (ptype == PT_EAGER_FIRST)) begin
            fail($sformatf("%s: %s packet %0d has type %h", where, m.name(), slot, ptype));
          end
          if (int'(hdr.route.len) != ck_ref_packet_len(m.length(), slot)) begin
            fail($sformatf("%s: %s packet %0d has %0d flits", where, m.name(), slot,
                           hdr.route.len));
          end
          if (ptype == PT_EAGER_FIRST) check_first_fields(m, hdr, where);
          if (ptype == PT_DATA && !m.free) begin
            if (m.tracker < 0 || m.delivered[m.cts_slot()] == 0)
              fail($sformatf("%s: DATA of %s before its CTS arrived", where, m.name()));
            else if (int'(hdr.msg.data.tracker) != m.tracker)
              fail($sformatf("%s: DATA of %s names tracker %0d, CTS gave %0d", where, m.name(),
                             hdr.msg.data.tracker, m.tracker));
          end
          m.packet_seen[slot] = 1;
          packet = slot;
        end
      endcase

      // First hop, order and path
      if (node == (response ? m.dst : m.src)) begin
        if (m.hops[slot] != 0 && !m.free)
          fail($sformatf("%s: %s packet slot %0d sent twice", where, m.name(), slot));
        if (!adaptive) m.order[slot] = int'(pair_sent[pair_key(src, dst, int'(response))]++);
        if (!response && m.first_header_cycle == 0) m.first_header_cycle = cycle;
        if (!response) m.last_header_cycle = cycle;
      end
      check_hop(m, slot, node, port, hdr, flit.link.vc, adaptive, response, where);

      // Delivery at the next node
      next = node_of(ck_ref_neighbour(node_cfg[node], node_cfg[node].here, int'(port)));
      if (next >= 0 && node_down[next] && !m.free) begin
        m.free = 1;
        note_progress(m);
      end
      if (next == dst) begin
        m.delivered[slot]++;
        last_progress = cycle;
        delivered_packets++;
        last_hop_class = int'(response);
        if (measuring) delivered_flits[int'(response)]++;
        if (m.delivered[slot] > 1 && !m.free)
          fail($sformatf("%s: %s packet slot %0d delivered twice", where, m.name(), slot));
        if (!adaptive && m.order[slot] >= 0) begin
          string pk;
          pk = pair_key(src, dst, int'(response));
          if (!pair_seen.exists(pk)) pair_seen[pk] = 0;
          if (m.order[slot] < int'(pair_seen[pk]) && !m.free && !reset_window) begin
            fail($sformatf("%s: ordered packet %0d of pair %s arrived after packet %0d", where,
                           m.order[slot], pk, pair_seen[pk] - 1));
          end
          if (m.order[slot] >= int'(pair_seen[pk])) pair_seen[pk] = m.order[slot] + 1;
        end
        if (slot < int'(m.packets)) begin
          if (slot < m.arrivals) m.out_of_order = 1;
          for (int n = 0; n < slot; n++) if (m.delivered[n] == 0) m.out_of_order = 1;
          m.arrivals = slot + 1 > m.arrivals ? slot + 1 : m.arrivals;
          m.last_data_cycle = cycle;
        end
      end
      return packet >= 0 ? m : null;
    endfunction

    // Reserved and unused header bits are sent as zero.
    function void check_reserved_fields(input ck_hdr_flit_t flit, input ck_ptype_e ptype,
                                        input string where);
      ck_msg_u msg;
      bit      clean;
      msg = flit.hdr.msg;
      case (ptype)
        PT_EAGER_FIRST: clean = msg.first.rsvd == '0 && msg.first.xfer == '0;
        PT_RTS: clean = msg.first.rsvd == '0;
        PT_EAGER_NEXT: clean = msg.data.rsvd == '0 && msg.data.tracker == '0;
        PT_DATA: clean = msg.data.rsvd == '0;
        PT_CTS: clean = msg.cts.rsvd == '0;
        default: clean = msg.ack.rsvd == '0;
      endcase
      if (!clean || flit.hdr.route.rsvd != '0 || flit.link.rsvd != '0) begin
        fail($sformatf("%s: type %h header with reserved bits set: route %h link %h message %h",
                       where, ptype, flit.hdr.route.rsvd, flit.link.rsvd, msg));
      end
    endfunction

    function void check_first_fields(input ck_ref_msg m, input ck_hdr_t hdr, input string where);
      if (hdr.msg.first.addr != m.desc.remote_addr || hdr.msg.first.total != m.desc.length ||
          hdr.msg.first.imm != m.desc.imm) begin
        fail($sformatf("%s: %s first packet names addr %h total %0d imm %h", where, m.name(),
                       hdr.msg.first.addr, hdr.msg.first.total, hdr.msg.first.imm));
      end
    endfunction

    // Output port and VC against the route rules, the bubble rule against the escape
    // occupancy seen on the link, and the lookahead for the next router.
    function void check_hop(input ck_ref_msg m, input int slot, input int unsigned node,
                            input int unsigned port, input ck_hdr_t hdr, input ck_vc_t vc,
                            input bit adaptive, input bit response, input string where);
      int            in_port;
      ck_vc_t        in_vc;
      int            cls;
      int            verdict;
      ck_xyz_t       next;
      ck_la_t        la;
      ck_route_cfg_t rc;
      rc  = node_cfg[node];
      cls = int'(ck_ptype_class(hdr.route.ptype));
      if (m.hops[slot] != 0) begin
        if (ck_ref_neighbour(
                node_cfg[m.last_node[slot]], node_cfg[m.last_node[slot]].here, m.last_port[slot]
            ) != rc.here) begin
          fail($sformatf("%s: %s packet slot %0d left a node it never reached", where, m.name(),
                         slot));
        end
        in_port = int'(ck_port_opposite(ck_port_e'(m.last_port[slot])));
        in_vc   = m.last_vc[slot];
      end else begin
        if (node != (response ? m.dst : m.src)) begin
          fail($sformatf("%s: %s packet slot %0d first seen away from its source", where,
                         m.name(), slot));
          return;
        end
        in_port = ck_ref_pair_host(hdr.route.src, hdr.route.dst) ? int'(PORT_H1) : int'(PORT_H0);
        in_vc   = ck_ref_vc(cls, adaptive ? KIND_A0 : KIND_D0);
      end
      verdict =
          ck_ref_route_check(rc, in_port, in_vc, hdr.route.dst, hdr.route.dst_host, int'(port), vc);
      if (verdict == CK_REF_ILLEGAL) begin
        fail($sformatf("%s: packet type %h to node %h on VC %0d, illegal from port %0d VC %0d",
                       where, hdr.route.ptype, hdr.route.dst, vc, in_port, in_vc));
      end
      if ((verdict == CK_REF_ESC_ONE || verdict == CK_REF_ESC_TWO) && esc != null) begin
        esc.check_entry(int'(node), int'(port), cls, verdict, where);
        if (ck_ref_vc_kind(in_vc) inside {KIND_A0, KIND_A1}) esc.note_drop(int'(node), int'(port), cls);
      end
      next = ck_ref_neighbour(rc, rc.here, int'(port));
      la   = ck_ref_lookahead(rc, next, hdr.route.dst, hdr.route.dst_host);
      if (hdr.route.la_port != la.port || hdr.route.la_prod != la.prod) begin
        fail($sformatf("%s: lookahead port %0d prod %b, expected port %0d prod %b", where,
                       hdr.route.la_port, hdr.route.la_prod, la.port, la.prod));
      end
      m.hops[slot]++;
      m.last_node[slot] = int'(node);
      m.last_port[slot] = int'(port);
      m.last_vc[slot]   = vc;
      m.path_sig[slot]  = m.path_sig[slot] * 64'd1_000_003 + 64'(node * NUM_LINKS + port + 1);
    endfunction

    // Payload flit beat of a packet seen on a link.
    function void on_payload(input ck_ref_msg m, input int packet, input int beat,
                             input logic [FLIT_W-1:0] data, input bit poisoned,
                             input int unsigned node, input int unsigned port,
                             input longint unsigned cycle);
      int unsigned     offset;
      longint unsigned source;
      bit              bad_read;
      string           where;
      offset   = packet * PACKET_BYTES + beat * FLIT_BYTES;
      source   = longint'(m.desc.local_addr) + offset;
      bad_read = read_error_at(m.src, source);
      if (poisoned != bad_read && !m.free) begin
        fail($sformatf("node %0d port %0d cycle %0d: %s packet %0d flit %0d poisoned %0d, expected %0d",
                       node, port, cycle, m.name(),
                       packet, beat, poisoned, bad_read));
      end
      if (poisoned) return;
      if (offset + FLIT_BYTES <= m.length()) begin
        if (data == ck_ref_fill_line(m.src, source)) return;
      end
      where = $sformatf("node %0d port %0d cycle %0d", node, port, cycle);
      for (int b = 0; b < FLIT_BYTES; b++) begin
        if (offset + b >= m.length()) break;
        if (data[8*b+:8] != ck_ref_fill_byte(m.src, source + b)) begin
          fail($sformatf("%s: %s packet %0d flit %0d byte %0d is %h, expected %h", where,
                         m.name(), packet, beat, b, data[8*b+:8],
                         ck_ref_fill_byte(m.src, source + b)));
          break;
        end
      end
    endfunction

    // END OF TEST
    // Every message that no reset caught is finished, with its packets seen once each.
    function void final_check(input bit links_only_between_nodes = 1);
      foreach (messages[k]) begin
        ck_ref_msg m;
        m = messages[k];
        if (m.free) continue;
        if (!m.accepted) begin
          fail($sformatf("%s never accepted", m.name()));
          continue;
        end
        if (!m.send_done) fail($sformatf("%s has no send completion", m.name()));
        if (m.bad) continue;
        if (m.must_be_refused && !(m.send_done && m.send_status == ST_NACK)) begin
          fail($sformatf("%s not refused, yet a later message completed before it", m.name()));
        end
        if (closed(m)) begin
          if (m.response_seen && !m.timeout_ok)
            fail($sformatf("%s was closed at the receiver and still answered", m.name()));
        end else if (!m.recv_done && !(m.send_done && m.send_status == ST_NACK)) begin
          fail($sformatf("%s has no receive completion", m.name()));
        end
        if (m.src != m.dst) begin
          bit refused;
          refused = m.send_done && m.send_status == ST_NACK;
          for (int n = 0; n < m.packets; n++) begin
            if (!m.packet_seen[n] && !(refused && m.rendezvous))
              fail($sformatf("%s packet %0d never seen on a link", m.name(), n));
            else if (m.packet_seen[n] && m.delivered[n] != 1)
              fail($sformatf("%s packet %0d delivered %0d times", m.name(), n, m.delivered[n]));
          end
          if (m.rendezvous) begin
            if (m.delivered[m.rts_slot()] != 1)
              fail($sformatf("%s RTS delivered %0d times", m.name(), m.delivered[m.rts_slot()]));
            if (!refused && m.delivered[m.cts_slot()] != 1)
              fail($sformatf("%s CTS delivered %0d times", m.name(), m.delivered[m.cts_slot()]));
          end
          // A closed message gets no ACK at all (Receive connection reset)
          if (!m.response_seen && !closed(m))
            fail($sformatf("%s response never seen on a link", m.name()));
          else if (m.response_seen && m.delivered[m.resp_slot()] != 1)
            fail($sformatf("%s response delivered %0d times", m.name(),
                           m.delivered[m.resp_slot()]));
        end
      end
    endfunction

    function int unsigned count_finished();
      int unsigned finished;
      finished = 0;
      foreach (messages[k]) begin
        if (messages[k].free || closed(messages[k]) || (messages[k].send_done &&
            (messages[k].bad || messages[k].recv_done || messages[k].send_status == ST_NACK)))
          finished++;
      end
      return finished;
    endfunction
  endclass

  // CRC TABLE
  // Byte-wise CRC-32 for the monitors, equal to ck_crc32_update applied to each byte.
  function automatic logic [31:0] ck_ref_crc_entry(input int unsigned index);
    logic [31:0] c;
    c = 32'(index);
    for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    return c;
  endfunction

  class ck_ref_crc;
    static logic [31:0] table_entry[256];
    static bit ready;

    static function void build();
      if (ready) return;
      for (int k = 0; k < 256; k++) table_entry[k] = ck_ref_crc_entry(k);
      ready = 1;
    endfunction

    static function logic [31:0] update(input logic [31:0] crc, input logic [7:0] value);
      return (crc >> 8) ^ table_entry[crc[7:0]^value];
    endfunction

    static function logic [31:0] data(input logic [FLIT_W-1:0] word);
      logic [31:0] crc;
      crc = 32'hFFFF_FFFF;
      for (int b = 0; b < FLIT_BYTES; b++) crc = (crc >> 8) ^ table_entry[crc[7:0]^word[8*b+:8]];
      return crc;
    endfunction

    static function logic [31:0] finish(input logic [31:0] data_crc, input logic [7:0] seq,
                                        input ck_word_kind_e kind);
      logic [31:0] crc;
      crc = update(data_crc, {6'd0, kind});
      crc = update(crc, seq);
      return ~crc;
    endfunction
  endclass

  // ESCAPE RING MONITOR
  // Counts, per link and class, the escape packets sent and not yet freed downstream, from the
  // headers on the link and the cumulative credit counters coming back on its partner link.
  // A ring is every link of one dimension and direction with the other coordinates fixed.
  class ck_ref_escape_mon;
    int unsigned num_links;
    int ring_of[];  // per link, -1 when the link is unused
    int unsigned ring_size[];  // links per ring
    int occupancy[][NUM_CLASSES];  // per link
    int ring_occupancy[][NUM_CLASSES];
    int peak[][NUM_CLASSES];
    logic [CREDIT_CNT_W-1:0] last_credit[][NUM_CLASSES];  // per link, as counted back
    bit armed;
    int unsigned errors;
    longint unsigned entries;  // packets entering a ring on the two-credit rule
    longint unsigned drops;  // adaptive packets dropping to escape
    longint unsigned drops_at_empty;  // drops with the downstream escape buffer seen empty
    ck_ref_model model;

    function new(input int unsigned num_links, input int unsigned num_rings);
      this.num_links = num_links;
      ring_of = new[num_links];
      occupancy = new[num_links];
      last_credit = new[num_links];
      ring_size = new[num_rings];
      ring_occupancy = new[num_rings];
      peak = new[num_rings];
      foreach (ring_of[l]) ring_of[l] = -1;
      foreach (ring_size[r]) ring_size[r] = 0;
      clear();
      armed = 1;
    endfunction

    function void clear();
      foreach (occupancy[l]) for (int c = 0; c < NUM_CLASSES; c++) begin
        occupancy[l][c]   = 0;
        last_credit[l][c] = '0;
      end
      foreach (ring_occupancy[r]) for (int c = 0; c < NUM_CLASSES; c++) begin
        ring_occupancy[r][c] = 0;
        peak[r][c] = 0;
      end
    endfunction

    function void add_link(input int unsigned link, input int unsigned ring);
      ring_of[link] = int'(ring);
      ring_size[ring]++;
    endfunction

    // The bubble rule seen from the link: entering needs the downstream escape buffer empty,
    // continuing needs one free packet. The count seen here never exceeds the sender's own, so a
    // violation reported here is real.
    function void check_entry(input int node, input int port, input int cls, input int verdict,
                              input string where);
      int link;
      int need;
      link = node * int'(NUM_LINKS) + port;
      need = verdict == CK_REF_ESC_TWO ? 2 : 1;
      if (verdict == CK_REF_ESC_TWO) entries++;
      if (!armed) return;
      if (occupancy[link][cls] > 2 - need) begin
        errors++;
        $display("%%Error: escape: %s: packet takes E needing %0d free, %0d of 2 held", where,
                 need, occupancy[link][cls]);
      end
    endfunction

    function void note_drop(input int node, input int port, input int cls);
      int link;
      link = node * int'(NUM_LINKS) + port;
      drops++;
      if (occupancy[link][cls] == 0) drops_at_empty++;
    endfunction

    function void sent(input int unsigned link, input int cls);
      if (ring_of[link] < 0) return;
      occupancy[link][cls]++;
      ring_occupancy[ring_of[link]][cls]++;
    endfunction

    // Credit counters of a word sent back over the partner link of link.
    function void credits(input int unsigned link, input ck_link_region_t region);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [CREDIT_CNT_W-1:0] value;
        logic [CREDIT_CNT_W-1:0] diff;
        value = region.credit[c*VCS_PER_CLASS+int'(KIND_E)];
        diff = value - last_credit[link][c];
        last_credit[link][c] = value;
        if (diff == 0 || ring_of[link] < 0) continue;
        occupancy[link][c] -= int'(diff);
        ring_occupancy[ring_of[link]][c] -= int'(diff);
        if (occupancy[link][c] < 0 && armed) begin
          errors++;
          $display("%%Error: escape: link %0d class %0d credited %0d more escape packets than sent",
                   link, c, -occupancy[link][c]);
        end
      end
    endfunction

    // Once a cycle, after every link has been observed.
    function void check(input longint unsigned cycle);
      if (!armed) return;
      foreach (ring_occupancy[r]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int limit;
          if (ring_size[r] == 0) continue;
          limit = 2 * int'(ring_size[r]) - 1;
          if (ring_occupancy[r][c] > peak[r][c]) peak[r][c] = ring_occupancy[r][c];
          if (ring_occupancy[r][c] > limit) begin
            errors++;
            if (errors < 10)
              $display("%%Error: escape: cycle %0d ring %0d class %0d holds %0d packets, limit %0d",
                       cycle, r, c, ring_occupancy[r][c], limit);
          end
        end
      end
    endfunction

    function int max_peak();
      int most;
      most = 0;
      foreach (peak[r]) for (int c = 0; c < NUM_CLASSES; c++) if (peak[r][c] > most) most = peak[r][c];
      return most;
    endfunction
  endclass

  // LINK MONITOR
  // Decodes one transmit direction of a link from its sidewords and hands headers and payload
  // to the model. Replayed words are recognized by sequence number and skipped.
  class ck_ref_link_mon;
    int unsigned           node;
    int unsigned           port;
    ck_ref_model           model;
    ck_ref_escape_mon      esc;
    int                    esc_link;  // link whose credits this direction carries back, or -1
    bit                    synced;
    bit                    train_restarts = 1;  // every TRAIN word starts the stream again
    bit                    restart_on_train;  // the partner was reset, a new stream follows
    bit                    train_seen;
    logic            [7:0] next_seq;
    bit                    in_packet;
    int                    remaining;
    int                    beat;
    int                    packet;
    int                    last_hop_class;  // of the packet being sent, -1 when not its last link
    ck_ref_msg             msg;
    bit                    was_header[256];
    longint unsigned       sequenced_words;
    longint unsigned       control_words;
    longint unsigned       duplicate_words;
    longint unsigned       headers;
    longint unsigned       gaps;
    longint unsigned       bad_words;
    longint unsigned       flits;

    function new(input int unsigned node, input int unsigned port, input ck_ref_model model);
      this.node  = node;
      this.port  = port;
      this.model = model;
      esc_link = -1;
      ck_ref_crc::build();
    endfunction

    function automatic logic [31:0] finish(input logic [31:0] data_crc, input logic [7:0] seq,
                                           input ck_word_kind_e kind);
      return ck_ref_crc::finish(data_crc, seq, kind);
    endfunction

    // Forgets the stream, as after a reset of either end.
    function void restart();
      synced = 0;
      in_packet = 0;
      restart_on_train = 0;
      train_seen = 0;
    endfunction

    // Prints every word of this direction between two cycles, for debugging.
    longint unsigned trace_from = 1;
    longint unsigned trace_to = 0;

    function void take_credits(input ck_link_region_t region);
      if (esc != null && esc_link >= 0) esc.credits(esc_link, region);
    endfunction

    function void observe(input ck_phy_word_t word, input longint unsigned cycle);
      logic  [31:0] data_crc;
      bit           found;
      bit           poisoned;
      logic  [ 7:0] seq;
      string        where;
      data_crc = ck_ref_crc::data(word.data);
      if (cycle >= trace_from && cycle <= trace_to)
        $display("trace node %0d port %0d cycle %0d: side %h data %h", node, port, cycle,
                 word.side, word.data);

      // Link control
      if (finish(data_crc, 8'd0, WK_CTRL) == word.side) begin
        ck_ctl_word_t ctl;
        ctl = ck_ctl_word_t'(word.data);
        control_words++;
        take_credits(ctl.link);
        // A retrain resumes by replay with the sequence kept, so only a partner reset, which
        // drops the rest of the packet being sent, starts the stream again.
        if (ctl.ctl == CTL_TRAIN && (train_restarts || restart_on_train)) begin
          synced = 0;
          in_packet = 0;
          train_seen = 1;
        end
        return;
      end

      // Sequenced, the expected number first
      found = 0;
      if (synced) begin
        for (int k = 0; k < 2 && !found; k++) begin
          if (finish(data_crc, next_seq, ck_word_kind_e'(k)) == word.side) begin
            found = 1;
            poisoned = k == 1;
            seq = next_seq;
          end
        end
      end
      for (int s = 0; s < 256 && !found; s++) begin
        for (int k = 0; k < 2 && !found; k++) begin
          if (finish(data_crc, 8'(s), ck_word_kind_e'(k)) == word.side) begin
            found = 1;
            poisoned = k == 1;
            seq = 8'(s);
          end
        end
      end
      if (!found) begin
        bad_words++;
        model.fail($sformatf("node %0d port %0d cycle %0d: word matches no sideword", node, port,
                             cycle));
        return;
      end
      sequenced_words++;
      if (train_seen) begin
        restart_on_train = 0;
        train_seen = 0;
      end
      if (synced && seq != next_seq) begin
        logic [7:0] behind;
        behind = next_seq - seq;
        if (behind != 0 && behind <= 8'd128) begin
          duplicate_words++;
          if (was_header[seq]) begin
            ck_hdr_flit_t replayed;
            replayed = ck_hdr_flit_t'(word.data);
            take_credits(replayed.link);
          end
          return;
        end
        gaps++;
        if (!model.reset_window)
          model.fail($sformatf("node %0d port %0d cycle %0d: sequence %0d, expected %0d", node,
                               port, cycle, seq, next_seq));
        in_packet = 0;
      end
      synced   = 1;
      next_seq = seq + 1'b1;
      flits++;
      was_header[seq] = !in_packet;

      if (!in_packet) begin
        ck_hdr_flit_t header;
        header = ck_hdr_flit_t'(word.data);
        headers++;
        take_credits(header.link);
        msg = model.on_header(node, port, header, poisoned, cycle, packet);
        last_hop_class = model.last_hop_class;
        if (esc != null && ck_ref_vc_kind(header.link.vc) == KIND_E)
          esc.sent(node * NUM_LINKS + port, ck_ref_vc_class(header.link.vc));
        remaining = int'(header.hdr.route.len);
        beat = 0;
        in_packet = remaining != 0;
      end else begin
        if (msg != null) model.on_payload(msg, packet, beat, word.data, poisoned, node, port, cycle);
        if (model.measuring && last_hop_class >= 0) model.delivered_flits[last_hop_class]++;
        beat++;
        remaining--;
        in_packet = remaining != 0;
      end
    endfunction
  endclass

endpackage
