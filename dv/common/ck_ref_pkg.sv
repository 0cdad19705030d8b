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
    bit nack_ok;  // the receiver may refuse it
    bit poisoned;  // a source beat is read with an error
    bit send_done;
    ck_status_e send_status;
    longint unsigned send_cycle;
    bit recv_done;
    ck_status_e recv_status;
    bit response_seen;
    bit must_be_refused;  // a later message completed at the receiver first
    int unsigned packets;
    bit packet_seen[];
    longint unsigned first_header_cycle;
    int hops[];  // link hops seen per packet
    int last_port[];
    ck_vc_t last_vc[];
    int last_node[];

    function new(input int unsigned id);
      this.id = id;
      seq = -1;
      first_header_cycle = 0;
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

    int unsigned errors;
    int unsigned max_errors = 20;
    bit reset_window;  // a node reset is in progress, gaps are expected
    int unsigned bad_cmd_bound;  // cycles from acceptance to BAD_CMD, 0 for no check
    int unsigned seq_gap_count;
    int unsigned nack_count;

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

    // Everything of a reset node that has not finished may end in any one way, or not at all.
    function void node_reset(input int unsigned node);
      foreach (messages[k]) begin
        ck_ref_msg m;
        m = messages[k];
        if (m.src != node && m.dst != node) continue;
        if (m.bad && m.send_done) continue;
        if (m.send_done && (m.recv_done || m.send_status == ST_NACK)) continue;
        m.free = 1;
      end
      for (int c = 0; c < REF_CONNS; c++) begin
        next_seq[node][c]  = 0;
        sconn_dst[node][c] = -1;
        rconn_src[node][c] = -1;
      end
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
        m.hops = new[m.packets];
        m.last_port = new[m.packets];
        m.last_vc = new[m.packets];
        m.last_node = new[m.packets];
        for (int n = 0; n < m.packets; n++) begin
          m.packet_seen[n] = 0;
          m.hops[n] = 0;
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
      if (m.bad) return;
      m.seq = int'(next_seq[node][m.sconn]);
      next_seq[node][m.sconn] = (next_seq[node][m.sconn] + 1) % (1 << MSG_SEQ_W);
      by_request[request_key(m.dst, m.rconn, m.gen, m.seq)] = m;
      by_response[request_key(m.src, m.sconn, m.gen, m.seq)] = m;
      send_list[list_key(m.src, m.sconn, m.gen)].push_back(m);
      recv_list[list_key(m.dst, m.rconn, m.gen)].push_back(m);
    endfunction

    // Receive completion status the model expects of a message.
    function ck_status_e expected_status(input ck_ref_msg m);
      return m.poisoned ? ST_READ_ERR : ST_OK;
    endfunction

    // Every earlier message of the list must be finished already or be free.
    function void check_order(input ck_ref_msg list[$], input ck_ref_msg m, input bit recv,
                              input string what);
      foreach (list[k]) begin
        if (list[k] == m) return;
        if ((recv ? list[k].recv_done : list[k].send_done) || list[k].free || m.free) continue;
        if (recv && list[k].nack_ok) begin
          list[k].must_be_refused = 1;
          continue;
        end
        fail($sformatf("%s completion of seq %0d before seq %0d", what, m.seq, list[k].seq));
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
        end else if (cpl.status != expected_status(m)) begin
          fail($sformatf(
               "send completion of %s with status %s, expected %s",
               m.name(),
               cpl.status.name(),
               expected_status(
                   m
               ).name()
               ));
        end
        check_order(send_list[list_key(m.src, m.sconn, m.gen)], m, 0, "send");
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
      check_order(recv_list[list_key(m.dst, m.rconn, m.gen)], m, 1, "receive");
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
    // A header left node's link port. Returns the message and packet number, or null.
    function ck_ref_msg on_header(input int unsigned node, input int unsigned port,
                                  input ck_hdr_flit_t flit, input bit poisoned,
                                  input longint unsigned cycle, output int packet);
      ck_hdr_t   hdr;
      ck_ref_msg m;
      int        dst;
      int        src;
      int        here;
      bit        response;
      string     where;
      hdr = flit.hdr;
      packet = -1;
      where = $sformatf("node %0d port %0d cycle %0d", node, port, cycle);
      if (poisoned) fail($sformatf("%s: poisoned header", where));
      dst = node_of(hdr.route.dst);
      src = node_of(hdr.route.src);
      if (dst < 0 || src < 0) begin
        fail($sformatf(
             "%s: header with unknown node, dst %h src %h", where, hdr.route.dst, hdr.route.src));
        return null;
      end
      response = hdr.route.ptype == PT_ACK || hdr.route.ptype == PT_NACK;
      if (!response && hdr.route.ptype != PT_EAGER_FIRST && hdr.route.ptype != PT_EAGER_NEXT) begin
        fail($sformatf("%s: unexpected packet type %h", where, hdr.route.ptype));
        return null;
      end
      if (response) begin
        string key;
        key = request_key(dst, int'(hdr.conn), hdr.gen, int'(hdr.seq));
        if (!by_response.exists(key)) begin
          if (!reset_window) fail($sformatf("%s: response %s matches no message", where, key));
          return null;
        end
        m = by_response[key];
        if (src != m.dst) fail($sformatf("%s: response of %s from node %0d", where, m.name(), src));
        if (m.response_seen && !m.free)
          fail($sformatf("%s: second response of %s", where, m.name()));
        m.response_seen = 1;
        if (hdr.route.len != 0)
          fail($sformatf("%s: response with %0d flits", where, hdr.route.len));
        if (hdr.route.ptype == PT_NACK) begin
          if (hdr.msg.ack.status != ST_NACK)
            fail($sformatf("%s: NACK status %0d", where, hdr.msg.ack.status));
          if (!m.nack_ok && !m.free) fail($sformatf("%s: NACK of %s", where, m.name()));
        end else if (!m.free && hdr.msg.ack.status != expected_status(m)) begin
          fail($sformatf("%s: ACK of %s with status %0d", where, m.name(), hdr.msg.ack.status));
        end
      end else begin
        string key;
        int unsigned offset;
        key = request_key(dst, int'(hdr.conn), hdr.gen, int'(hdr.seq));
        if (!by_request.exists(key)) begin
          if (!reset_window) fail($sformatf("%s: request %s matches no message", where, key));
          return null;
        end
        m = by_request[key];
        if (src != m.src) fail($sformatf("%s: request of %s from node %0d", where, m.name(), src));
        offset = hdr.route.ptype == PT_EAGER_FIRST ? 0 : int'(hdr.msg.data.offset);
        if (offset % PACKET_BYTES != 0 || offset >= m.length()) begin
          fail($sformatf("%s: %s packet at offset %0d", where, m.name(), offset));
          return null;
        end
        packet = offset / PACKET_BYTES;
        if ((packet == 0) != (hdr.route.ptype == PT_EAGER_FIRST)) begin
          fail($sformatf("%s: %s packet %0d has type %h", where, m.name(), packet, hdr.route.ptype
               ));
        end
        if (int'(hdr.route.len) != ck_ref_packet_len(m.length(), packet)) begin
          fail($sformatf("%s: %s packet %0d has %0d flits", where, m.name(), packet, hdr.route.len
               ));
        end
        if (packet == 0) begin
          if (hdr.msg.first.addr != m.desc.remote_addr || hdr.msg.first.total != m.desc.length ||
              hdr.msg.first.imm != m.desc.imm) begin
            fail($sformatf(
                 "%s: %s first packet names addr %h total %0d imm %h",
                 where,
                 m.name(),
                 hdr.msg.first.addr,
                 hdr.msg.first.total,
                 hdr.msg.first.imm
                 ));
          end
        end
        if (m.hops[packet] == 0 && m.packet_seen[packet] && !m.free) begin
          fail($sformatf("%s: %s packet %0d sent twice", where, m.name(), packet));
        end
        m.packet_seen[packet] = 1;
        if (m.first_header_cycle == 0) m.first_header_cycle = cycle;
      end
      if (hdr.route.adaptive)
        fail($sformatf("%s: adaptive packet, only eager traffic expected", where));
      if (hdr.route.dst_host != ck_ref_pair_host(hdr.route.src, hdr.route.dst)) begin
        fail($sformatf("%s: dst_host %0d for an ordered pair", where, hdr.route.dst_host));
      end
      check_hop(m, response ? -1 : packet, node, port, hdr, flit.link.vc, where);
      return response ? null : m;
    endfunction

    // Output port and VC against the route rules, and the lookahead for the next router.
    function void check_hop(input ck_ref_msg m, input int packet, input int unsigned node,
                            input int unsigned port, input ck_hdr_t hdr, input ck_vc_t vc,
                            input string where);
      int            in_port;
      ck_vc_t        in_vc;
      int            cls;
      int            verdict;
      ck_xyz_t       next;
      ck_la_t        la;
      ck_route_cfg_t rc;
      rc  = node_cfg[node];
      cls = int'(ck_ptype_class(hdr.route.ptype));
      if (packet >= 0 && m.hops[packet] != 0) begin
        if (ck_ref_neighbour(
                node_cfg[m.last_node[packet]],
                node_cfg[m.last_node[packet]].here,
                m.last_port[packet]
            ) != rc.here) begin
          fail($sformatf("%s: %s packet %0d left a node it never reached", where, m.name(), packet
               ));
        end
        in_port = int'(ck_port_opposite(ck_port_e'(m.last_port[packet])));
        in_vc   = m.last_vc[packet];
      end else begin
        if (node_of(hdr.route.src) != int'(node)) begin
          if (packet >= 0)
            fail($sformatf("%s: %s first seen away from its source", where, m.name()));
          return;
        end
        in_port = ck_ref_pair_host(hdr.route.src, hdr.route.dst) ? int'(PORT_H1) : int'(PORT_H0);
        in_vc   = ck_ref_vc(cls, KIND_D0);
      end
      verdict =
          ck_ref_route_check(rc, in_port, in_vc, hdr.route.dst, hdr.route.dst_host, int'(port), vc);
      if (verdict == CK_REF_ILLEGAL) begin
        fail($sformatf(
             "%s: packet type %h to node %h on VC %0d, illegal from port %0d VC %0d",
             where,
             hdr.route.ptype,
             hdr.route.dst,
             vc,
             in_port,
             in_vc
             ));
      end
      next = ck_ref_neighbour(rc, rc.here, int'(port));
      la   = ck_ref_lookahead(rc, next, hdr.route.dst, hdr.route.dst_host);
      if (hdr.route.la_port != la.port || hdr.route.la_prod != la.prod) begin
        fail($sformatf(
             "%s: lookahead port %0d prod %b, expected port %0d prod %b",
             where,
             hdr.route.la_port,
             hdr.route.la_prod,
             la.port,
             la.prod
             ));
      end
      if (packet >= 0) begin
        m.hops[packet]++;
        m.last_node[packet] = int'(node);
        m.last_port[packet] = int'(port);
        m.last_vc[packet]   = vc;
      end
    endfunction

    // Payload flit beat of a packet seen on a link.
    function void on_payload(input ck_ref_msg m, input int packet, input int beat,
                             input logic [FLIT_W-1:0] data, input bit poisoned, input string where);
      int unsigned     offset;
      longint unsigned source;
      bit              bad_read;
      offset   = packet * PACKET_BYTES + beat * FLIT_BYTES;
      source   = longint'(m.desc.local_addr) + offset;
      bad_read = read_error_at(m.src, source);
      if (poisoned != bad_read && !m.free) begin
        fail($sformatf(
             "%s: %s packet %0d flit %0d poisoned %0d, expected %0d",
             where,
             m.name(),
             packet,
             beat,
             poisoned,
             bad_read
             ));
      end
      if (poisoned) return;
      for (int b = 0; b < FLIT_BYTES; b++) begin
        if (offset + b >= m.length()) break;
        if (data[8*b+:8] != ck_ref_fill_byte(m.src, source + b)) begin
          fail($sformatf(
               "%s: %s packet %0d flit %0d byte %0d is %h, expected %h",
               where,
               m.name(),
               packet,
               beat,
               b,
               data[8*b+:8],
               ck_ref_fill_byte(
                   m.src, source + b
               )
               ));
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
        if (!m.recv_done && !(m.send_done && m.send_status == ST_NACK)) begin
          fail($sformatf("%s has no receive completion", m.name()));
        end
        if (m.src != m.dst) begin
          for (int n = 0; n < m.packets; n++) begin
            if (!m.packet_seen[n])
              fail($sformatf("%s packet %0d never seen on a link", m.name(), n));
          end
          if (!m.response_seen) fail($sformatf("%s response never seen on a link", m.name()));
        end
      end
    endfunction

    function int unsigned count_finished();
      int unsigned finished;
      finished = 0;
      foreach (messages[k]) begin
        if (messages[k].free || (messages[k].send_done &&
            (messages[k].bad || messages[k].recv_done || messages[k].send_status == ST_NACK)))
          finished++;
      end
      return finished;
    endfunction
  endclass

  // LINK MONITOR
  // Decodes one transmit direction of a link from its sidewords and hands headers and payload
  // to the model. Replayed words are recognized by sequence number and skipped.
  class ck_ref_link_mon;
    int unsigned           node;
    int unsigned           port;
    ck_ref_model           model;
    bit                    synced;
    logic            [7:0] next_seq;
    bit                    in_packet;
    int                    remaining;
    int                    beat;
    int                    packet;
    ck_ref_msg             msg;
    longint unsigned       sequenced_words;
    longint unsigned       control_words;
    longint unsigned       duplicate_words;
    longint unsigned       headers;
    longint unsigned       gaps;
    longint unsigned       bad_words;

    function new(input int unsigned node, input int unsigned port, input ck_ref_model model);
      this.node  = node;
      this.port  = port;
      this.model = model;
    endfunction

    function automatic logic [31:0] finish(input logic [31:0] data_crc, input logic [7:0] seq,
                                           input ck_word_kind_e kind);
      logic [31:0] crc;
      crc = ck_crc32_update(data_crc, {6'd0, kind});
      crc = ck_crc32_update(crc, seq);
      return ~crc;
    endfunction

    function void observe(input ck_phy_word_t word, input longint unsigned cycle);
      logic  [31:0] data_crc;
      bit           found;
      bit           poisoned;
      logic  [ 7:0] seq;
      string        where;
      data_crc = 32'hFFFF_FFFF;
      for (int b = 0; b < FLIT_BYTES; b++) data_crc = ck_crc32_update(data_crc, word.data[8*b+:8]);
      where = $sformatf("node %0d port %0d cycle %0d", node, port, cycle);

      // Link control
      if (finish(data_crc, 8'd0, WK_CTRL) == word.side) begin
        ck_ctl_word_t ctl;
        ctl = ck_ctl_word_t'(word.data);
        control_words++;
        if (ctl.ctl == CTL_TRAIN) begin
          synced = 0;
          in_packet = 0;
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
        model.fail($sformatf("%s: word matches no sideword", where));
        return;
      end
      sequenced_words++;
      if (synced && seq != next_seq) begin
        logic [7:0] behind;
        behind = next_seq - seq;
        if (behind != 0 && behind <= 8'd128) begin
          duplicate_words++;
          return;
        end
        gaps++;
        if (!model.reset_window)
          model.fail($sformatf("%s: sequence %0d, expected %0d", where, seq, next_seq));
        in_packet = 0;
      end
      synced   = 1;
      next_seq = seq + 1'b1;

      if (!in_packet) begin
        ck_hdr_flit_t header;
        header = ck_hdr_flit_t'(word.data);
        headers++;
        msg = model.on_header(node, port, header, poisoned, cycle, packet);
        remaining = int'(header.hdr.route.len);
        beat = 0;
        in_packet = remaining != 0;
      end else begin
        if (msg != null) model.on_payload(msg, packet, beat, word.data, poisoned, where);
        beat++;
        remaining--;
        in_packet = remaining != 0;
      end
    endfunction
  endclass

endpackage
