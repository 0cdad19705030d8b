// Shared state of the torus testbench: settings, register accesses, traffic and connections.
package ck_torus_pkg;
  import ck_pkg::*;
  import ck_ref_pkg::*;

  localparam int unsigned MAX_NODES = 32;
  localparam longint unsigned SOURCE_BASE = 64'h0001_0000_0000;
  localparam longint unsigned DEST_BASE = 64'h0008_0000_0000;
  localparam longint unsigned DEST_REGION = 64'h0100_0000;  // per receive connection
  localparam longint unsigned DEST_WRAP = 64'h0080_0000;
  localparam int unsigned PACKET_TOKENS = 9 * 100_000;  // offered-load tokens per maximum packet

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
  localparam logic [15:0] REG_IRQ_STATUS = 16'h024;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h028;
  localparam logic [15:0] REG_SCONN_RESET = 16'h030;
  localparam logic [15:0] REG_RCONN_RESET = 16'h034;
  localparam logic [15:0] REG_PWR_IDLE = 16'h040;
  localparam logic [15:0] REG_PWR_STATUS = 16'h044;
  localparam logic [15:0] REG_SCONN_DST = 16'h100;
  localparam logic [15:0] REG_SCONN_CFG = 16'h104;
  localparam logic [15:0] REG_RCONN_SRC = 16'h300;
  localparam logic [15:0] REG_RCONN_CFG = 16'h304;
  localparam logic [15:0] REG_PORT_CNT = 16'hA00;
  localparam logic [15:0] REG_NI_CNT = 16'hB00;
  localparam logic [15:0] REG_PWR_CNT = 16'hC00;
  localparam logic [31:0] ID_VALUE = 32'h434B_0009;
  localparam int unsigned NI_DROP_PKT = 5;
  localparam int unsigned NI_NACK_SENT = 6;
  localparam int unsigned NI_SEQ_GAP = 8;
  localparam int unsigned NI_RX_TIMEOUT = 9;
  localparam int unsigned NI_TX_TIMEOUT = 3;
  localparam int unsigned IRQ_TX_TIMEOUT = 6;
  localparam int unsigned IRQ_SEQ_GAP = 10;
  localparam int unsigned IRQ_RX_TIMEOUT = 11;

  // One register access, run by the node's APB host in order.
  class ck_torus_apb_op;
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] mask;  // read check, zero for none
    logic [31:0] rdata;
    bit done;
  endclass

  typedef struct {
    logic [1:0]   qid;
    ck_cmd_desc_t desc;
  } ck_torus_cmd_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } ck_torus_range_t;

  // TRAFFIC KINDS
  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_RANDOM,  // mixed sizes, a message count per node
    TRAFFIC_LOAD     // maximum packets, kept offered at the load share
  } ck_torus_traffic_e;

  // DESTINATION PATTERNS
  typedef enum int {
    PATTERN_UNIFORM,
    PATTERN_TORNADO,     // half way round every ring
    PATTERN_TRANSPOSE,   // x and y swapped
    PATTERN_COMPLEMENT,  // every coordinate c to k - 1 - c
    PATTERN_NEIGHBOUR,   // one hop in a random used dimension and direction
    PATTERN_HOTSPOT      // a share of all messages to one node, the rest uniform
  } ck_torus_pattern_e;

  class ck_torus_env;
    ck_ref_model model;
    int unsigned num_nodes;
    int unsigned dims[3];
    int unsigned conns_per_pair;
    int unsigned window;
    logic [GEN_W-1:0] gen[MAX_NODES][REF_CONNS];  // per send connection, the pair's generation
    bit stopped[MAX_NODES];  // no new traffic to or from a node while it is reset

    // Host settings
    int unsigned cmd_valid_pct = 100;
    int unsigned cpl_ready_pct = 100;
    int unsigned mem_ready_pct = 100;
    int unsigned mem_valid_pct = 100;
    int unsigned mem_latency = 4;
    bit host_random;  // draw the settings above per node
    bit hold_cpl[MAX_NODES];  // completion port not ready
    bit hold_writes[MAX_NODES];  // AXI write address and data not ready
    bit flush[MAX_NODES];  // drop the commands not yet taken, once

    // Traffic
    ck_torus_traffic_e traffic = TRAFFIC_OFF;
    int unsigned messages_per_node;
    int unsigned max_bytes = 8192;
    int unsigned eager_max = 4096;
    int unsigned load_pct = 100;  // of injection, one maximum packet per 8 cycles
    int unsigned offer_rate = 0;  // flits per cycle per node times 100,000
    bit offer_limited;
    int unsigned pwr_idle = 0;  // PWR_IDLE of every node
    ck_torus_pattern_e pattern = PATTERN_UNIFORM;
    int unsigned hot_node = 0;
    int unsigned hot_pct = 25;
    int unsigned sent[MAX_NODES];
    int unsigned outstanding[MAX_NODES][REF_CONNS];
    int next_dest[MAX_NODES];
    int unsigned next_bytes[MAX_NODES];
    int unsigned tokens[MAX_NODES];  // flits times 100,000 the node may still offer
    longint unsigned dest_next[MAX_NODES][REF_CONNS];
    int unsigned next_tag[MAX_NODES];
    int unsigned next_imm;
    int unsigned created;

    // Requests to the nodes
    ck_torus_apb_op apb_ops[MAX_NODES][$];
    ck_torus_cmd_t commands[MAX_NODES][$];
    ck_torus_range_t forget[MAX_NODES][$];
    bit retire_messages = 1;

    int unsigned errors;

    function new(input ck_ref_model model, input int unsigned x, input int unsigned y,
                 input int unsigned z);
      this.model = model;
      dims = '{x, y, z};
      num_nodes = x * y * z;
      next_imm = 1;
      for (int n = 0; n < MAX_NODES; n++) begin
        next_dest[n] = -1;
        next_tag[n]  = 1;
        tokens[n]    = 0;
        for (int c = 0; c < REF_CONNS; c++) begin
          outstanding[n][c] = 0;
          gen[n][c] = 4'd1;
          dest_next[n][c] = DEST_BASE + longint'(c) * DEST_REGION;
        end
      end
    endfunction

    function void fail(input string what);
      errors++;
      $display("%%Error: torus: %s", what);
    endfunction

    // COORDINATES AND CONNECTIONS
    function ck_xyz_t coord(input int unsigned n);
      ck_xyz_t c;
      c.x = ck_coord_t'(n % dims[0]);
      c.y = ck_coord_t'((n / dims[0]) % dims[1]);
      c.z = ck_coord_t'(n / (dims[0] * dims[1]));
      return c;
    endfunction

    function ck_route_cfg_t route_cfg(input int unsigned n, input bit adaptive);
      ck_route_cfg_t rc;
      rc = '0;
      rc.here = coord(n);
      for (int d = 0; d < 3; d++) begin
        rc.ring[d] = RING_W'(dims[d]);
        rc.dateline[d] = COORD_W'(dims[d] - 1);
      end
      rc.adaptive_en = adaptive;
      return rc;
    endfunction

    // Send connection j * N + d of node n goes to node d, whose receive connection j * N + n
    // takes it.
    function int unsigned conn_of(input int unsigned peer, input int unsigned j);
      return j * num_nodes + peer;
    endfunction

    function int peer_of(input int unsigned conn);
      return conn < conns_per_pair * num_nodes ? int'(conn % num_nodes) : -1;
    endfunction

    function void set_conns(input int unsigned per_pair, input int unsigned window_size,
                            input bit overcommit);
      conns_per_pair = per_pair;
      if (conns_per_pair * num_nodes > REF_CONNS) conns_per_pair = REF_CONNS / num_nodes;
      window = window_size;
      // Windows that point at one receiver stay within its tracker, unless a test sets them
      // wrong on purpose.
      while (!overcommit && window > 1 && (num_nodes - 1) * conns_per_pair * window > 256)
        window--;
    endfunction

    // REGISTER ACCESS
    function ck_torus_apb_op apb(input int unsigned n, input bit write, input logic [15:0] addr,
                                 input logic [31:0] data = '0, input logic [31:0] mask = '0);
      ck_torus_apb_op op;
      op = new();
      op.write = write;
      op.addr = addr;
      op.data = data;
      op.expected = data;
      op.mask = write ? '0 : mask;
      apb_ops[n].push_back(op);
      return op;
    endfunction

    function void apb_write(input int unsigned n, input logic [15:0] addr,
                            input logic [31:0] data);
      void'(apb(n, 1, addr, data));
    endfunction

    function bit apb_idle(input int unsigned n);
      return apb_ops[n].size() == 0;
    endfunction

    function logic [31:0] sconn_cfg(input int unsigned n, input int unsigned conn);
      int unsigned peer;
      int unsigned j;
      peer = conn % num_nodes;
      j = conn / num_nodes;
      return {12'd0, gen[n][conn], 3'd0, 5'(window), 2'd0, 6'(conn_of(n, j))};
    endfunction

    function logic [31:0] rconn_cfg(input int unsigned n, input int unsigned conn);
      int unsigned peer;
      int unsigned j;
      peer = conn % num_nodes;
      j = conn / num_nodes;
      return {18'd0, 6'(conn_of(n, j)), 4'd0, gen[peer][conn_of(n, j)]};
    endfunction

    function logic [31:0] node_word(input int unsigned n);
      ck_xyz_t c;
      c = coord(n);
      return {11'd0, c.z, 3'd0, c.y, 3'd0, c.x};
    endfunction

    // Connections of node n to and from every other node, enabled.
    function void program_conns(input int unsigned n);
      for (int unsigned peer = 0; peer < num_nodes; peer++) begin
        if (peer == n) continue;
        for (int unsigned j = 0; j < conns_per_pair; j++) begin
          int unsigned c;
          c = conn_of(peer, j);
          apb_write(n, REG_SCONN_CFG + 16'(8 * c), sconn_cfg(n, c));
          apb_write(n, REG_SCONN_DST + 16'(8 * c), 32'h8000_0000 | node_word(peer));
          apb_write(n, REG_RCONN_CFG + 16'(8 * c), rconn_cfg(n, c));
          apb_write(n, REG_RCONN_SRC + 16'(8 * c), 32'h8000_0000 | node_word(peer));
          void'(apb(n, 0, REG_SCONN_CFG + 16'(8 * c), sconn_cfg(n, c), '1));
          model.set_sconn(n, c, int'(peer), conn_of(n, j), gen[n][c]);
          model.set_rconn(n, c, int'(peer), conn_of(n, j), gen[peer][conn_of(n, j)]);
        end
      end
    endfunction

    function void program_node(input int unsigned n, input bit adaptive,
                               input int unsigned timeout, input logic [5:0] links);
      ck_route_cfg_t rc;
      rc = route_cfg(n, adaptive);
      void'(apb(n, 0, REG_ID, ID_VALUE, '1));
      apb_write(n, REG_NODE, node_word(n));
      apb_write(n, REG_RING, {10'd0, rc.ring[2], 2'd0, rc.ring[1], 2'd0, rc.ring[0]});
      apb_write(n, REG_DATELINE, {11'd0, rc.dateline[2], 3'd0, rc.dateline[1], 3'd0,
                                  rc.dateline[0]});
      apb_write(n, REG_MODE, 32'(adaptive));
      apb_write(n, REG_EAGER_MAX, 32'(eager_max));
      apb_write(n, REG_MSG_TIMEOUT, 32'(timeout));
      apb_write(n, REG_IRQ_ENABLE, 32'hFFF);
      apb_write(n, REG_PWR_IDLE, 32'(pwr_idle));
      void'(apb(n, 0, REG_PWR_IDLE, 32'(pwr_idle), 32'hFFFF));
      model.set_node(n, rc);
      model.set_mode(n, adaptive, eager_max);
      program_conns(n);
      apb_write(n, REG_LINK_ENABLE, 32'(links));
    endfunction

    // Software reset of the connections between n and peer at both ends, with a new generation.
    function void reset_pair(input int unsigned n, input int unsigned peer);
      for (int unsigned j = 0; j < conns_per_pair; j++) begin
        int unsigned c;
        int unsigned back;
        c = conn_of(peer, j);
        back = conn_of(n, j);
        gen[n][c] = gen[n][c] + 1'b1;
        gen[peer][back] = gen[peer][back] + 1'b1;
      end
      for (int side = 0; side < 2; side++) begin
        int unsigned a;
        int unsigned b;
        a = side == 0 ? n : peer;
        b = side == 0 ? peer : n;
        for (int unsigned j = 0; j < conns_per_pair; j++) begin
          int unsigned c;
          c = conn_of(b, j);
          apb_write(a, REG_SCONN_DST + 16'(8 * c), node_word(b));
          apb_write(a, REG_RCONN_SRC + 16'(8 * c), node_word(b));
          apb_write(a, REG_SCONN_CFG + 16'(8 * c), sconn_cfg(a, c));
          apb_write(a, REG_RCONN_CFG + 16'(8 * c), rconn_cfg(a, c));
          apb_write(a, REG_SCONN_RESET, 32'(c));
          apb_write(a, REG_RCONN_RESET, 32'(c));
          apb_write(a, REG_SCONN_DST + 16'(8 * c), 32'h8000_0000 | node_word(b));
          apb_write(a, REG_RCONN_SRC + 16'(8 * c), 32'h8000_0000 | node_word(b));
          model.reset_sconn(a, c);
          model.set_sconn(a, c, int'(b), conn_of(a, j), gen[a][c]);
          model.set_rconn(a, c, int'(b), conn_of(a, j), gen[b][conn_of(a, j)]);
        end
      end
    endfunction

    // After node n was reset: every pair with n gets a new generation, n is programmed again
    // and its peers reset their connections to it.
    function void rejoin(input int unsigned n, input bit adaptive, input int unsigned timeout,
                         input logic [5:0] links);
      for (int unsigned peer = 0; peer < num_nodes; peer++) begin
        if (peer == n) continue;
        for (int unsigned j = 0; j < conns_per_pair; j++) begin
          gen[n][conn_of(peer, j)] = gen[n][conn_of(peer, j)] + 1'b1;
          gen[peer][conn_of(n, j)] = gen[peer][conn_of(n, j)] + 1'b1;
        end
        for (int c = 0; c < REF_CONNS; c++) outstanding[n][c] = 0;
      end
      program_node(n, adaptive, timeout, links);
      for (int unsigned peer = 0; peer < num_nodes; peer++) begin
        if (peer == n) continue;
        for (int unsigned j = 0; j < conns_per_pair; j++) begin
          int unsigned c;
          c = conn_of(n, j);
          apb_write(peer, REG_SCONN_DST + 16'(8 * c), node_word(n));
          apb_write(peer, REG_RCONN_SRC + 16'(8 * c), node_word(n));
          apb_write(peer, REG_SCONN_CFG + 16'(8 * c), sconn_cfg(peer, c));
          apb_write(peer, REG_RCONN_CFG + 16'(8 * c), rconn_cfg(peer, c));
          apb_write(peer, REG_SCONN_RESET, 32'(c));
          apb_write(peer, REG_RCONN_RESET, 32'(c));
          apb_write(peer, REG_SCONN_DST + 16'(8 * c), 32'h8000_0000 | node_word(n));
          apb_write(peer, REG_RCONN_SRC + 16'(8 * c), 32'h8000_0000 | node_word(n));
          model.reset_sconn(peer, c);
          model.set_sconn(peer, c, int'(n), conn_of(peer, j), gen[peer][c]);
          model.set_rconn(peer, c, int'(n), conn_of(peer, j), gen[n][conn_of(peer, j)]);
        end
      end
    endfunction

    // A command outside the connection map, for commands the model expects to be refused.
    function ck_ref_msg send_raw(input int unsigned n, input ck_cmd_desc_t desc);
      ck_ref_msg m;
      desc.tag = TAG_W'(next_tag[n]);
      next_tag[n] = next_tag[n] == 65535 ? 1 : next_tag[n] + 1;
      desc.imm = 32'(next_imm++);
      m = model.add_message(n, 2'(desc.conn % 4), desc);
      commands[n].push_back('{qid: 2'(desc.conn % 4), desc: desc});
      created++;
      return m;
    endfunction

    // MESSAGES
    function longint unsigned allocate_dest(input int unsigned dst, input int unsigned rconn,
                                            input int unsigned bytes);
      longint unsigned base;
      base = dest_next[dst][rconn] + 32 * longint'($urandom_range(15, 0));
      if (base + bytes - DEST_BASE - longint'(rconn) * DEST_REGION > DEST_WRAP)
        base = DEST_BASE + longint'(rconn) * DEST_REGION;
      dest_next[dst][rconn] = base + ((bytes + 31) / 32) * 32 + 32;
      return base;
    endfunction

    // A message from node n on send connection conn, registered with the model and queued for
    // the node's command port.
    function ck_ref_msg send(input int unsigned n, input int unsigned conn,
                             input int unsigned bytes, input longint unsigned local_addr = 0,
                             input longint unsigned remote_addr = 0);
      ck_cmd_desc_t desc;
      ck_ref_msg    m;
      int           peer;
      peer = peer_of(conn);
      desc = '0;
      desc.opcode = OP_PUT;
      desc.conn = CONN_W'(conn);
      desc.length = MSG_LEN_W'(bytes);
      desc.local_addr = ADDR_W'(local_addr != 0 ? local_addr :
                                SOURCE_BASE + 32 * longint'($urandom_range(1 << 22, 0)));
      desc.remote_addr = ADDR_W'(remote_addr != 0 ? remote_addr :
                                 allocate_dest(peer, conn_of(n, conn / num_nodes), bytes));
      desc.tag = TAG_W'(next_tag[n]);
      next_tag[n] = next_tag[n] == 65535 ? 1 : next_tag[n] + 1;
      desc.imm = 32'(next_imm++);
      m = model.add_message(n, 2'(conn % 4), desc);
      commands[n].push_back('{qid: 2'(conn % 4), desc: desc});
      outstanding[n][conn]++;
      sent[n]++;
      created++;
      return m;
    endfunction

    function int unsigned random_length();
      int unsigned pick;
      pick = $urandom_range(99, 0);
      if (pick < 25) return $urandom_range(32, 1);
      if (pick < 50) return $urandom_range(256, 33);
      if (pick < 75 || max_bytes <= eager_max) return $urandom_range(eager_max, 257);
      return $urandom_range(max_bytes, eager_max + 1);
    endfunction

    // Maximum packets only, eager and rendezvous in equal shares.
    function int unsigned load_length();
      if ($urandom_range(1, 0) == 0) return 256 * $urandom_range(eager_max / 256, 1);
      return 256 * $urandom_range(max_bytes / 256, eager_max / 256 + 1);
    endfunction

    // OFFERED LOAD
    // Offered load is kept by a token bucket per node, filled by offer_rate each cycle and
    // emptied by PACKET_TOKENS per maximum packet (256 bytes, nine flits). Control packets
    // (RTS, CTS, ACK) are not offered, so the accepted load runs slightly above the offered.
    // A share of injection, where 100 % is one maximum packet per 8 cycles (1.125 flits per
    // cycle, the AXI read channel's limit), so 40 % gives 0.45 flits per cycle.
    function void offer_injection(input int unsigned percent);
      load_pct = percent;
      offer_rate = percent * 1125;
      offer_limited = percent < 100;
    endfunction

    // A share of bisection capacity, given the saturation rate in flits per cycle per node. On
    // the 4 x 4 x 2 torus that rate is 16 x 31 / (16 x 16) = 1.9375, so 55 % offers 1.066 flits
    // per cycle per node, and above 58.1 % the offer exceeds what one AXI read channel injects.
    function void offer_bisection(input int unsigned percent, input real saturation);
      offer_rate = int'(real'(percent) * saturation * 1000.0);
      offer_limited = percent < 100;
      load_pct = int'(real'(offer_rate) / 1125.0);
    endfunction

    // Called by node n once a cycle with the number of commands its port still holds.
    function void generate_traffic(input int unsigned n, input int unsigned waiting);
      int unsigned conn;
      int unsigned cost;
      if (traffic == TRAFFIC_OFF || stopped[n] || waiting >= 2) return;
      if (traffic == TRAFFIC_RANDOM && sent[n] >= messages_per_node) return;
      if (traffic == TRAFFIC_LOAD && offer_limited) begin
        tokens[n] += offer_rate;
        if (tokens[n] > 64 * PACKET_TOKENS) tokens[n] = 64 * PACKET_TOKENS;
      end
      if (next_dest[n] < 0) begin
        next_dest[n] = pattern_dest(n);
        if (next_dest[n] < 0) return;
        next_bytes[n] = traffic == TRAFFIC_LOAD ? load_length() : random_length();
      end
      if (stopped[next_dest[n]]) begin
        next_dest[n] = -1;
        return;
      end
      conn = conn_of(next_dest[n], $urandom_range(conns_per_pair - 1, 0));
      // Under load the block's queues hold a command until its window has room, so the node
      // always has a command ready, as in the throughput measurement.
      if (traffic != TRAFFIC_LOAD && outstanding[n][conn] >= window) return;
      cost = PACKET_TOKENS * ((next_bytes[n] + 255) / 256);
      if (traffic == TRAFFIC_LOAD && offer_limited) begin
        if (tokens[n] < cost) return;
        tokens[n] -= cost;
      end
      void'(send(n, conn, next_bytes[n]));
      next_dest[n] = -1;
    endfunction

    // PATTERNS
    function int unsigned node_at(input int unsigned c[3]);
      return c[0] + dims[0] * (c[1] + dims[1] * c[2]);
    endfunction

    function int uniform_dest(input int unsigned n);
      int unsigned pick;
      pick = $urandom_range(num_nodes - 2, 0);
      return int'(pick >= n ? pick + 1 : pick);
    endfunction

    // Destination of the next message of node n, or -1 where the pattern maps n onto itself
    // and n sends nothing.
    function int pattern_dest(input int unsigned n);
      int unsigned c[3];
      int unsigned swap;
      int dest;
      c = '{n % dims[0], (n / dims[0]) % dims[1], n / (dims[0] * dims[1])};
      case (pattern)
        PATTERN_TORNADO: begin
          for (int d = 0; d < 3; d++) c[d] = (c[d] + dims[d] / 2) % dims[d];
        end
        PATTERN_TRANSPOSE: begin
          swap = c[0];
          c[0] = c[1];
          c[1] = swap;
        end
        PATTERN_COMPLEMENT: begin
          for (int d = 0; d < 3; d++) c[d] = dims[d] - 1 - c[d];
        end
        PATTERN_NEIGHBOUR: begin
          int unsigned d;
          do d = $urandom_range(2, 0); while (dims[d] < 2);
          c[d] = $urandom_range(1, 0) == 0 ? (c[d] + 1) % dims[d] : (c[d] + dims[d] - 1) % dims[d];
        end
        PATTERN_HOTSPOT: begin
          if (n != hot_node && !stopped[hot_node] && $urandom_range(99, 0) < hot_pct)
            return int'(hot_node);
          return uniform_dest(n);
        end
        default: return uniform_dest(n);
      endcase
      dest = int'(node_at(c));
      return dest == int'(n) ? -1 : dest;
    endfunction

    // A node that the pattern maps onto itself
    function bit silent(input int unsigned n);
      return pattern inside {PATTERN_TORNADO, PATTERN_TRANSPOSE, PATTERN_COMPLEMENT} &&
          pattern_dest(n) < 0;
    endfunction

    // Messages to node n not yet taken by their command port, or taken and not yet issued.
    function int unsigned pending_to(input int unsigned n);
      int unsigned count;
      count = 0;
      foreach (model.messages[k]) begin
        ck_ref_msg m;
        m = model.messages[k];
        if (m.bad || m.src == n || m.dst != n || model.finished(m)) continue;
        if (!m.accepted || m.first_header_cycle == 0) count++;
      end
      return count;
    endfunction

    function bit traffic_done();
      if (traffic != TRAFFIC_RANDOM) return 1;
      for (int n = 0; n < num_nodes; n++) begin
        if (!stopped[n] && !silent(n) && sent[n] < messages_per_node) return 0;
      end
      return 1;
    endfunction
  endclass

  ck_torus_env env;

endpackage
