// Torus of routers and links alone, fed and drained at the host ports by testbench models.
module ck_net_tb;
  import ck_pkg::*;
  import ck_ref_pkg::*;

  parameter int unsigned NODES = 32;

  localparam int unsigned LINK_CREDITS = 21;  // per input, the specification's
  localparam int unsigned SHARED_POOL = LINK_CREDITS - (NUM_VCS - NUM_CLASSES) - 2 * NUM_CLASSES;
  localparam int unsigned QUEUE_DEPTH = 4;  // packets waiting per host input
  localparam int unsigned PAYLOAD = MAX_PKT_FLITS - 1;
  localparam int unsigned TOKEN_CAP = 64;  // packets a node may save up under a limited offer
  localparam int unsigned PACKET_TOKENS = MAX_PKT_FLITS * 100_000;

  typedef struct {
    int unsigned id;
    int unsigned src;
    int unsigned dst;
    bit host;
    bit ordered;
    int unsigned seq;
  } ck_net_pkt_t;

  typedef struct {
    int port;
    ck_vc_t vc;
  } ck_net_hop_t;

  typedef struct {
    int unsigned host;
    ck_vc_t vc;
    int unsigned len;
    int unsigned taken;
    int unsigned written;
  } ck_net_eject_t;

  // SIZE AND SETTINGS
  int unsigned X;
  int unsigned Y;
  int unsigned Z;
  int unsigned N;
  int unsigned DIMS[3];
  int unsigned latency;
  int unsigned plus_of[NODES][3];
  int unsigned minus_of[NODES][3];
  logic [NODES-1:0] node_present;
  logic [2:0] dim_used;
  logic [NUM_LINKS-1:0] links_used;
  int unsigned seed;
  int unsigned warmup;
  int unsigned window_cycles;
  int unsigned ordered_pct;  // share of packets on the ordered class
  int unsigned offered_pct;  // of bisection capacity, 100 for no limit
  bit axi_ends;  // one AXI read and one write channel per node at the host ends
  int unsigned eject_buffer;  // payload flits between the host outputs and the write channel
  longint unsigned max_cycles;
  longint unsigned progress_watchdog;
  longint unsigned drain_limit;

  // STATE
  logic clk;
  logic tb_rst_n;
  logic [NODES-1:0] node_rst_n;
  longint unsigned cycle;
  int unsigned errors;
  ck_route_cfg_t rc[NODES];
  logic [NUM_LINKS-1:0] link_enable[NODES];
  ck_link_status_t [NUM_LINKS-1:0] link_status[NODES];
  ck_phy_tx_t [NUM_LINKS-1:0] phy_tx[NODES];
  ck_phy_rx_t [NUM_LINKS-1:0] phy_rx[NODES];
  ck_phy_rx_t rx_plus[NODES][3];
  ck_phy_rx_t rx_back[NODES][3];

  // Host ports of every node
  logic [NUM_HOSTS-1:0] inj_valid[NODES];
  ck_flit_t [NUM_HOSTS-1:0] inj_flit[NODES];
  logic [NUM_HOSTS-1:0] inj_free_valid[NODES];
  ck_vc_t [NUM_HOSTS-1:0] inj_free_vc[NODES];
  logic [NUM_HOSTS-1:0] ej_valid[NODES];
  ck_flit_t [NUM_HOSTS-1:0] ej_flit[NODES];
  logic [NUM_HOSTS-1:0] ej_ready[NODES];
  logic [NUM_HOSTS-1:0] line_ready[NODES];
  logic [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] ej_credit[NODES];

  // Router ports of every node, for the route checks
  logic [NUM_PORTS-1:0] rt_in_valid[NODES];
  ck_flit_t [NUM_PORTS-1:0] rt_in_flit[NODES];
  logic [NUM_PORTS-1:0] rt_out_valid[NODES];
  ck_flit_t [NUM_PORTS-1:0] rt_out_flit[NODES];
  logic [NUM_PORTS-1:0] rt_out_ready[NODES];

  // Traffic
  bit traffic_on;
  int unsigned next_id;
  int unsigned tokens[NODES];  // flits times 100,000 the node may still offer
  int unsigned offer_rate;  // flits per cycle per node times 100,000
  bit next_port[NODES];
  ck_net_pkt_t queue[NODES][NUM_HOSTS][$];
  ck_net_pkt_t sending[NODES][NUM_HOSTS];
  bit busy[NODES][NUM_HOSTS];
  int unsigned flit_index[NODES][NUM_HOSTS];
  longint unsigned started[NODES][NUM_HOSTS];  // cycle of the header
  ck_vc_t send_vc[NODES][NUM_HOSTS];
  bit data_turn[NODES][NUM_HOSTS];  // A1 next when set
  int unsigned held[NODES][NUM_HOSTS][NUM_VCS];  // packets in the router's host input buffer
  int unsigned pair_dests[NODES][NUM_HOSTS][$];  // destinations whose ordered traffic uses the port
  int unsigned seq_sent[NODES][NODES];
  int unsigned seq_seen[NODES][NODES];

  // Scoreboard, bounded by the packets in the network
  ck_net_pkt_t in_flight[int unsigned];
  ck_net_hop_t entered[longint unsigned];  // node and packet to the router input it took
  ck_net_pkt_t receiving[NODES][NUM_HOSTS];
  int unsigned rx_index[NODES][NUM_HOSTS];
  longint unsigned last_delivery;

  // Ejection buffer and write channel
  ck_net_eject_t eject_pkts[NODES][$];  // in header order
  int unsigned eject_occupancy[NODES];
  int unsigned eject_headers[NODES];
  int unsigned eject_rank[NODES][NUM_HOSTS];  // header order of the packet on each host output
  int unsigned eject_occupancy_q[NODES];
  int unsigned eject_rank_q[NODES][NUM_HOSTS];

  // Counters, fixed in size
  bit measuring;
  longint unsigned delivered_flits;
  longint unsigned delivered_packets;
  longint unsigned injected_flits;
  longint unsigned ordered_packets;
  longint unsigned adaptive_hops;
  longint unsigned escape_drops;
  longint unsigned link_flits[NUM_LINKS];
  longint unsigned credit_wait[NUM_HOSTS];  // a packet queued, none can go for want of a credit
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned eject_stalls;  // host output holding a flit not taken
  longint unsigned eject_level;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random initial state can raise a gated clock at time zero, so the design's assertions are
  // switched on once the resets are low.
  initial begin
    $assertoff;
    #2;
    $asserton;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $display("%%Error: cycle %0d: %s", cycle, what);
  endfunction

  // COORDINATES
  function automatic ck_xyz_t coord(input int unsigned n);
    ck_xyz_t c;
    c.x = ck_coord_t'(n % X);
    c.y = ck_coord_t'((n / X) % Y);
    c.z = ck_coord_t'(n / (X * Y));
    return c;
  endfunction

  function automatic int unsigned neighbour(input int unsigned n, input int unsigned d,
                                            input int step);
    int unsigned c[3];
    c = '{n % X, (n / X) % Y, n / (X * Y)};
    c[d] = (c[d] + DIMS[d] + step) % DIMS[d];
    return c[0] + X * (c[1] + Y * c[2]);
  endfunction

  // Host port of the ordered traffic between two nodes: H0 when the sum of both nodes'
  // coordinates is even.
  function automatic bit pair_host(input int unsigned a, input int unsigned b);
    ck_xyz_t ca;
    ck_xyz_t cb;
    ca = coord(a);
    cb = coord(b);
    return 1'((int'(ca.x) + int'(ca.y) + int'(ca.z) + int'(cb.x) + int'(cb.y) + int'(cb.z)) % 2);
  endfunction

  function automatic int unsigned bisection_channels();
    int unsigned best;
    best = 0;
    for (int d = 0; d < 3; d++) begin
      if (DIMS[d] >= 2 && DIMS[d] % 2 == 0 && (best == 0 || 2 * N / DIMS[d] < best))
        best = 2 * N / DIMS[d];
    end
    return best;
  endfunction

  // Flits per cycle per node that saturate the bisection under uniform random traffic
  function automatic real saturation_rate();
    real half;
    half = real'(N) / 2.0;
    return real'(bisection_channels()) * real'(N - 1) / (half * half);
  endfunction

  // NODES AND CABLES
  for (genvar n = 0; n < NODES; n++) begin : g_node
    ck_net_node u_node (
        .clk           (clk),
        .rst_n         (node_rst_n[n]),
        .route_cfg     (rc[n]),
        .link_enable   (link_enable[n]),
        .link_status   (link_status[n]),
        .phy_tx        (phy_tx[n]),
        .phy_rx        (phy_rx[n]),
        .inj_valid     (inj_valid[n]),
        .inj_flit      (inj_flit[n]),
        .inj_free_valid(inj_free_valid[n]),
        .inj_free_vc   (inj_free_vc[n]),
        .ej_valid      (ej_valid[n]),
        .ej_flit       (ej_flit[n]),
        .ej_ready      (ej_ready[n]),
        .ej_credit     (ej_credit[n]),
        .in_valid      (rt_in_valid[n]),
        .in_flit       (rt_in_flit[n]),
        .out_valid     (rt_out_valid[n]),
        .out_flit      (rt_out_flit[n]),
        .out_ready     (rt_out_ready[n])
    );

    for (genvar d = 0; d < 3; d++) begin : g_dim
      ck_phy_tx_t a_tx;
      ck_phy_tx_t b_tx;
      logic used;
      assign used = node_present[n] && dim_used[d];
      assign a_tx = used ? phy_tx[n][2*d] : '0;
      assign b_tx = used ? phy_tx[plus_of[n][d]][2*d+1] : '0;

      ck_phy_bfm u_phy (
          .clk  (clk),
          .rst_n(tb_rst_n),
          .a_tx (a_tx),
          .a_rx (rx_plus[n][d]),
          .b_tx (b_tx),
          .b_rx (rx_back[n][d])
      );

      always @(posedge clk) begin
        if (!tb_rst_n) u_phy.latency = latency;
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
  end

  // PACKETS
  function automatic logic [FLIT_W-1:0] payload_word(input int unsigned id,
                                                     input int unsigned index);
    logic [FLIT_W-1:0] word;
    for (int part = 0; part < FLIT_W / 32; part++)
      word[32*part+:32] = id ^ (32'h9E37_79B9 * (index * 8 + part + 1));
    return word;
  endfunction

  function automatic ck_flit_t header_flit(input ck_net_pkt_t pkt, input ck_vc_t vc);
    ck_hdr_flit_t header;
    ck_la_t la;
    ck_flit_t flit;
    la = ck_ref_lookahead(rc[pkt.src], rc[pkt.src].here, coord(pkt.dst), pkt.host);
    header = '0;
    header.hdr.msg[31:0] = pkt.id;
    header.hdr.seq = MSG_SEQ_W'(pkt.seq);
    header.hdr.route.la_prod = la.prod;
    header.hdr.route.la_port = la.port;
    header.hdr.route.len = LEN_W'(PAYLOAD);
    header.hdr.route.ptype = pkt.ordered ? PT_EAGER_NEXT : PT_DATA;
    header.hdr.route.adaptive = !pkt.ordered;
    header.hdr.route.src = coord(pkt.src);
    header.hdr.route.dst_host = pkt.host;
    header.hdr.route.dst = coord(pkt.dst);
    flit.head = 1'b1;
    flit.tail = 1'b0;
    flit.poison = 1'b0;
    flit.vc = vc;
    flit.data = header;
    return flit;
  endfunction

  // A packet for host input h of node n: ordered to a node whose pair uses h, or adaptive DATA
  // to any other node, which leaves at h there too.
  function automatic void new_packet(input int unsigned n, input int unsigned h);
    ck_net_pkt_t pkt;
    pkt.id = next_id++;
    pkt.src = n;
    pkt.host = h[0];
    pkt.ordered = $urandom_range(99, 0) < ordered_pct && pair_dests[n][h].size() != 0;
    if (pkt.ordered) begin
      pkt.dst = pair_dests[n][h][$urandom_range(pair_dests[n][h].size() - 1, 0)];
      pkt.seq = seq_sent[n][pkt.dst]++;
    end else begin
      int unsigned pick;
      pick = $urandom_range(N - 2, 0);
      pkt.dst = pick >= n ? pick + 1 : pick;
      pkt.seq = 0;
    end
    in_flight[pkt.id] = pkt;
    queue[n][h].push_back(pkt);
  endfunction

  // CREDIT RULE OF AN INPUT BUFFER
  function automatic int unsigned reserve(input int unsigned vc);
    return ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E ? 2 : 1;
  endfunction

  function automatic bit credit_ok(input int unsigned n, input int unsigned h,
                                   input int unsigned vc);
    int unsigned pool;
    if (held[n][h][vc] < reserve(vc)) return 1;
    if (ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E) return 0;
    pool = 0;
    for (int v = 0; v < NUM_VCS; v++)
      if (held[n][h][v] > reserve(v)) pool += held[n][h][v] - reserve(v);
    return pool < SHARED_POOL;
  endfunction

  // Output VC of a queued packet, or -1 without a credit. DATA takes A0 and A1 in turn and the
  // other one when the VC whose turn it is has no credit.
  function automatic int pick_vc(input int unsigned n, input int unsigned h,
                                 input ck_net_pkt_t pkt);
    ck_vc_t first;
    ck_vc_t second;
    if (pkt.ordered) return credit_ok(n, h, ck_ref_vc(0, KIND_D0)) ? int'(ck_ref_vc(0, KIND_D0)) : -1;
    first  = ck_ref_vc(0, data_turn[n][h] ? KIND_A1 : KIND_A0);
    second = ck_ref_vc(0, data_turn[n][h] ? KIND_A0 : KIND_A1);
    if (credit_ok(n, h, first)) return int'(first);
    if (credit_ok(n, h, second)) return int'(second);
    return -1;
  endfunction

  // SOURCES
  // Each host input sends the oldest queued packet that has a credit, so the testbench itself
  // blocks nothing. Ordered packets all use D0 and so keep their order.
  function automatic int sendable(input int unsigned n, input int unsigned h);
    for (int k = 0; k < queue[n][h].size(); k++) if (pick_vc(n, h, queue[n][h][k]) >= 0) return k;
    return -1;
  endfunction

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      int next[NUM_HOSTS];
      bit may_start[NUM_HOSTS];
      bit may_send[NUM_HOSTS];
      if (!node_rst_n[n]) begin
        inj_valid[n] <= '0;
        continue;
      end
      if (n >= N) continue;

      // Offered load
      if (traffic_on) begin
        if (offered_pct >= 100) begin
          for (int h = 0; h < NUM_HOSTS; h++)
            while (queue[n][h].size() < QUEUE_DEPTH) new_packet(n, h);
        end else begin
          tokens[n] += offer_rate;
          if (tokens[n] > TOKEN_CAP * PACKET_TOKENS) tokens[n] = TOKEN_CAP * PACKET_TOKENS;
          if (tokens[n] >= PACKET_TOKENS && queue[n][next_port[n]].size() < QUEUE_DEPTH) begin
            tokens[n] -= PACKET_TOKENS;
            new_packet(n, next_port[n]);
            next_port[n] = !next_port[n];
          end
        end
      end

      // Credits back from the host inputs
      for (int h = 0; h < NUM_HOSTS; h++) begin
        next[h] = -1;
        may_start[h] = 1;
        may_send[h] = 1;
        if (inj_free_valid[n][h]) begin
          if (held[n][h][inj_free_vc[n][h]] == 0)
            fail($sformatf("node %0d host input %0d freed VC %0d that holds nothing", n, h,
                           inj_free_vc[n][h]));
          else held[n][h][inj_free_vc[n][h]]--;
        end
        if (!busy[n][h]) begin
          next[h] = sendable(n, h);
          if (next[h] < 0 && queue[n][h].size() != 0 && measuring) credit_wait[h]++;
        end
      end

      // One AXI read channel
      // The payload of the packet whose header left first goes on, one flit a cycle. A header
      // leaves only when its payload can follow in the next cycle, because a router output
      // joined to a packet whose payload waits is lost to every other input.
      if (axi_ends) begin
        int stream;
        int starter;
        stream = -1;
        for (int h = 0; h < NUM_HOSTS; h++)
          if (busy[n][h] && flit_index[n][h] != 0 &&
              (stream < 0 || started[n][h] < started[n][stream]))
            stream = h;
        starter = -1;
        if (stream < 0 || flit_index[n][stream] == PAYLOAD) begin
          for (int h = 0; h < NUM_HOSTS; h++)
            if (next[h] >= 0 && (starter < 0 ||
                                 queue[n][h][next[h]].id < queue[n][starter][next[starter]].id))
              starter = h;
        end
        for (int h = 0; h < NUM_HOSTS; h++) begin
          may_send[h]  = h == stream;
          may_start[h] = h == starter;
        end
      end

      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (next[h] >= 0 && may_start[h]) begin
          int vc;
          vc = pick_vc(n, h, queue[n][h][next[h]]);
          sending[n][h] = queue[n][h][next[h]];
          queue[n][h].delete(next[h]);
          send_vc[n][h] = ck_vc_t'(vc);
          if (!sending[n][h].ordered) data_turn[n][h] = ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_A0;
          held[n][h][vc]++;
          busy[n][h] = 1;
          flit_index[n][h] = 0;
          started[n][h] = cycle;
        end
        if (busy[n][h] && (flit_index[n][h] == 0 || may_send[h])) begin
          ck_flit_t flit;
          if (flit_index[n][h] == 0) begin
            flit = header_flit(sending[n][h], send_vc[n][h]);
          end else begin
            flit.head = 1'b0;
            flit.tail = flit_index[n][h] == PAYLOAD;
            flit.poison = 1'b0;
            flit.vc = send_vc[n][h];
            flit.data = payload_word(sending[n][h].id, flit_index[n][h]);
            if (measuring) read_beats++;
          end
          inj_valid[n][h] <= 1'b1;
          inj_flit[n][h]  <= flit;
          if (measuring) injected_flits++;
          flit_index[n][h]++;
          if (flit_index[n][h] > PAYLOAD) busy[n][h] = 0;
        end else begin
          inj_valid[n][h] <= 1'b0;
        end
      end
    end
  end

  // SINKS
  // At line rate every host output is taken at once, and the credit of a packet goes back in
  // the cycle after its tail. With axi_ends the payload of both outputs goes through a buffer of
  // eject_buffer flits to one write channel, and a packet's credit goes back in the cycle after
  // its last payload flit is written.
  for (genvar n = 0; n < NODES; n++) begin : g_sink
    always_comb begin
      logic [NUM_HOSTS-1:0] payload;
      for (int h = 0; h < NUM_HOSTS; h++) payload[h] = ej_valid[n][h] && !ej_flit[n][h].head;
      ej_ready[n] = line_ready[n];

      // Two payload flits and room for one: the older packet goes first
      if (axi_ends && line_ready[n] != '0 && payload == '1 &&
          eject_occupancy_q[n] >= eject_buffer)
        ej_ready[n] = eject_rank_q[n][0] < eject_rank_q[n][1] ? 2'b01 : 2'b10;
    end
  end

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      logic [NUM_HOSTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit;
      if (!node_rst_n[n]) begin
        line_ready[n] <= '0;
        ej_credit[n]  <= '0;
        rx_index[n]   = '{0, 0};
        eject_pkts[n].delete();
        eject_occupancy[n] = 0;
        eject_occupancy_q[n] <= 0;
        continue;
      end
      line_ready[n] <= '1;
      credit = '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        ck_flit_t flit;
        if (!(ej_valid[n][h] && ej_ready[n][h])) begin
          if (measuring && ej_valid[n][h] && n < N) eject_stalls++;
          continue;
        end
        flit = ej_flit[n][h];
        if (measuring) delivered_flits++;
        if (rx_index[n][h] == 0) begin
          ck_hdr_flit_t header;
          int unsigned id;
          header = ck_hdr_flit_t'(flit.data);
          id = header.hdr.msg[31:0];
          if (!flit.head) begin
            fail($sformatf("node %0d output H%0d: payload flit outside a packet", n, h));
            continue;
          end
          if (!in_flight.exists(id)) begin
            fail($sformatf("node %0d output H%0d: packet %0d unknown or delivered before", n, h,
                           id));
            receiving[n][h].id = id;
            receiving[n][h].dst = NODES;
          end else begin
            receiving[n][h] = in_flight[id];
            in_flight.delete(id);
            if (receiving[n][h].dst != n || receiving[n][h].host != h[0])
              fail($sformatf("packet %0d for node %0d H%0d left at node %0d H%0d", id,
                             receiving[n][h].dst, receiving[n][h].host, n, h));
            if (flit.vc != ck_ref_vc(0, KIND_D0))
              fail($sformatf("packet %0d ejected on VC %0d", id, flit.vc));
            if (receiving[n][h].ordered) begin
              int unsigned src;
              src = receiving[n][h].src;
              if (receiving[n][h].seq != seq_seen[src][n])
                fail($sformatf("ordered packet %0d from node %0d to %0d: sequence %0d, expected %0d",
                               id, src, n, receiving[n][h].seq, seq_seen[src][n]));
              seq_seen[src][n] = receiving[n][h].seq + 1;
            end
          end
          rx_index[n][h] = 1;

          // Header-only packets are done at once
          if (axi_ends) begin
            if (header.hdr.route.len == 0) begin
              credit[h][flit.vc] += 1;
              rx_index[n][h] = 0;
              delivered_packets++;
              last_delivery = cycle;
            end else begin
              eject_pkts[n].push_back('{host: h, vc: flit.vc, len: header.hdr.route.len,
                                        taken: 0, written: 0});
              eject_rank[n][h] = eject_headers[n]++;
            end
          end
        end else begin
          if (flit.head)
            fail($sformatf("node %0d output H%0d: header inside packet %0d", n, h,
                           receiving[n][h].id));
          if (flit.data != payload_word(receiving[n][h].id, rx_index[n][h]) || flit.poison)
            fail($sformatf("packet %0d: payload flit %0d differs", receiving[n][h].id,
                           rx_index[n][h]));
          if (flit.tail != (rx_index[n][h] == PAYLOAD))
            fail($sformatf("packet %0d: tail %0d on flit %0d", receiving[n][h].id, flit.tail,
                           rx_index[n][h]));
          rx_index[n][h]++;
          if (axi_ends) begin
            int k;
            k = 0;
            while (k < eject_pkts[n].size() &&
                   !(eject_pkts[n][k].host == h && eject_pkts[n][k].taken < eject_pkts[n][k].len))
              k++;
            if (k == eject_pkts[n].size()) begin
              fail($sformatf("node %0d output H%0d: payload of packet %0d beyond its length", n,
                             h, receiving[n][h].id));
            end else begin
              ck_net_eject_t entry;
              entry = eject_pkts[n][k];
              entry.taken++;
              eject_pkts[n][k] = entry;
              eject_occupancy[n]++;
            end
          end
          if (flit.tail || rx_index[n][h] > PAYLOAD) begin
            if (!axi_ends) credit[h][flit.vc] += 1;
            rx_index[n][h] = 0;
            delivered_packets++;
            last_delivery = cycle;
          end
        end
      end

      // Write channel, oldest packet first
      if (axi_ends) begin
        for (int k = 0; k < eject_pkts[n].size(); k++) begin
          ck_net_eject_t entry;
          entry = eject_pkts[n][k];
          if (entry.taken == entry.written) continue;
          entry.written++;
          eject_occupancy[n]--;
          if (measuring) write_beats++;
          if (entry.written == entry.len) begin
            credit[entry.host][entry.vc] += 1;
            eject_pkts[n].delete(k);
          end else begin
            eject_pkts[n][k] = entry;
          end
          break;
        end
        if (eject_occupancy[n] > eject_buffer)
          fail($sformatf("node %0d: %0d flits in an ejection buffer of %0d", n,
                         eject_occupancy[n], eject_buffer));
        if (measuring && n < N) eject_level += eject_occupancy[n];
      end

      // The ready of the next cycle reads these, so they change only at the clock edge.
      eject_occupancy_q[n] <= eject_occupancy[n];
      eject_rank_q[n] <= eject_rank[n];
      ej_credit[n] <= credit;
    end
  end

  // ROUTE CHECKS
  // Every header that leaves a router is checked against the legal outputs and VCs of the
  // reference model, given the input and VC it came in on.
  always @(posedge clk) begin
    for (int n = 0; n < N; n++) begin
      if (!node_rst_n[n]) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ck_hdr_flit_t header;
        if (!(rt_in_valid[n][p] && rt_in_flit[n][p].head)) continue;
        header = ck_hdr_flit_t'(rt_in_flit[n][p].data);
        entered[{32'(n), header.hdr.msg[31:0]}] = '{port: p, vc: rt_in_flit[n][p].vc};
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        ck_hdr_flit_t header;
        longint unsigned key;
        int verdict;
        if (!(rt_out_valid[n][o] && rt_out_ready[n][o])) continue;
        if (measuring && o < NUM_LINKS) link_flits[o]++;
        if (!rt_out_flit[n][o].head) continue;
        header = ck_hdr_flit_t'(rt_out_flit[n][o].data);
        key = {32'(n), header.hdr.msg[31:0]};
        if (!entered.exists(key)) begin
          fail($sformatf("node %0d output %0d: packet %0d never entered this router", n, o,
                         header.hdr.msg[31:0]));
          continue;
        end
        verdict = ck_ref_route_check(rc[n], entered[key].port, entered[key].vc,
                                     header.hdr.route.dst, header.hdr.route.dst_host, o,
                                     rt_out_flit[n][o].vc);
        if (verdict == CK_REF_ILLEGAL)
          fail($sformatf("node %0d: packet %0d from input %0d VC %0d to (%0d,%0d,%0d) H%0d took output %0d VC %0d",
                         n, header.hdr.msg[31:0], entered[key].port, entered[key].vc,
                         header.hdr.route.dst.x, header.hdr.route.dst.y, header.hdr.route.dst.z,
                         header.hdr.route.dst_host, o, rt_out_flit[n][o].vc));
        if (measuring && o < NUM_LINKS && ck_ref_vc_kind(entered[key].vc) inside {KIND_A0, KIND_A1}) begin
          if (ck_ref_vc_kind(rt_out_flit[n][o].vc) == KIND_E) escape_drops++;
          else adaptive_hops++;
        end
        entered.delete(key);
      end
    end
  end

  // Deadlock: packets in the network and none delivered for too long
  always @(posedge clk) begin
    if (cycle[7:0] == '0 && in_flight.size() != 0 && cycle - last_delivery > progress_watchdog) begin
      fail($sformatf("watchdog: no packet delivered for %0d cycles, %0d packets in flight",
                     cycle - last_delivery, in_flight.size()));
      finish_test();
    end
  end

  // SETUP
  task automatic bring_up();
    longint unsigned start;
    tb_rst_n   <= 1'b0;
    node_rst_n <= '0;
    repeat (20) @(posedge clk);
    tb_rst_n   <= 1'b1;
    node_rst_n <= node_present;
    repeat (5) @(posedge clk);
    for (int n = 0; n < N; n++) link_enable[n] = links_used;
    start = cycle;
    forever begin
      bit up;
      @(posedge clk);
      up = 1;
      for (int n = 0; n < N; n++)
        for (int l = 0; l < NUM_LINKS; l++)
          if (links_used[l] && link_status[n][l].state != LINK_UP) up = 0;
      if (up) break;
      if (cycle - start > 40000) begin
        fail("links not up after 40000 cycles");
        finish_test();
      end
    end
    $display("cycle %0d: %0d nodes up", cycle, N);
  endtask

  function automatic void configure();
    for (int n = 0; n < NODES; n++) begin
      node_present[n] = n < N;
      link_enable[n] = '0;
      rc[n] = '0;
      tokens[n] = 0;
      next_port[n] = 0;
      eject_occupancy[n] = 0;
      eject_headers[n] = 0;
      eject_rank[n] = '{0, 0};
      for (int h = 0; h < NUM_HOSTS; h++) begin
        busy[n][h] = 0;
        data_turn[n][h] = 0;
        for (int v = 0; v < NUM_VCS; v++) held[n][h][v] = 0;
      end
      for (int m = 0; m < NODES; m++) begin
        seq_sent[n][m] = 0;
        seq_seen[n][m] = 0;
      end
      for (int d = 0; d < 3; d++) begin
        plus_of[n][d]  = n < N ? neighbour(n, d, 1) : 0;
        minus_of[n][d] = n < N ? neighbour(n, d, -1) : 0;
      end
    end
    links_used = '0;
    for (int d = 0; d < 3; d++) begin
      dim_used[d] = DIMS[d] > 1;
      if (DIMS[d] > 1) links_used[2*d+:2] = 2'b11;
    end
    for (int n = 0; n < N; n++) begin
      rc[n].here = coord(n);
      rc[n].adaptive_en = 1'b1;
      for (int d = 0; d < 3; d++) begin
        rc[n].ring[d] = RING_W'(DIMS[d]);
        rc[n].dateline[d] = COORD_W'(DIMS[d] - 1);
      end
      for (int m = 0; m < N; m++) if (m != n) pair_dests[n][pair_host(n, m)].push_back(m);
    end
    // Offered share of bisection capacity in flits per cycle per node times 100,000. On the
    // 4 x 4 x 2 torus the saturation rate is 16 x 31 / (16 x 16) = 1.9375 flits per cycle.
    offer_rate = int'(real'(offered_pct) * saturation_rate() * 1000.0);
  endfunction

  // END OF TEST
  task automatic finish_test();
    $display("packets delivered %0d, in flight %0d, queued %0d", delivered_packets,
             in_flight.size(), queued());
    $display("test net_load: %0d errors in %0d cycles", errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
    forever @(posedge clk);
  endtask

  function automatic int unsigned queued();
    int unsigned total;
    total = 0;
    for (int n = 0; n < N; n++)
      for (int h = 0; h < NUM_HOSTS; h++) total += queue[n][h].size() + busy[n][h];
    return total;
  endfunction

  function automatic void report(input int unsigned cycles);
    string names[NUM_LINKS] = '{"X+", "X-", "Y+", "Y-", "Z+", "Z-"};
    real per_node;
    real share;
    string line;
    per_node = real'(delivered_flits) / real'(cycles) / real'(N);
    share = per_node / saturation_rate();
    $display("cycles %0d to %0d: %0d flits delivered, %0.3f flits per cycle per node, %0.1f %% of bisection capacity",
             cycle - cycles, cycle, delivered_flits, per_node, 100.0 * share);
    $display("injected %0.3f flits per cycle per node, host input waiting on credits %0.1f %% (H0) and %0.1f %% (H1) of cycles",
             real'(injected_flits) / real'(cycles) / real'(N),
             100.0 * real'(credit_wait[0]) / real'(cycles) / real'(N),
             100.0 * real'(credit_wait[1]) / real'(cycles) / real'(N));
    line = "";
    for (int l = 0; l < NUM_LINKS; l++)
      if (links_used[l])
        line = {line, $sformatf(" %s %0.3f", names[l], real'(link_flits[l]) / real'(cycles) / real'(N))};
    $display("link flits per cycle, mean over nodes:%s", line);
    $display("adaptive hops dropped to escape %0.2f %%",
             adaptive_hops + escape_drops == 0 ? 0.0 :
                 100.0 * real'(escape_drops) / real'(adaptive_hops + escape_drops));
    if (axi_ends) begin
      $display("AXI read beats %0.1f %% and write beats %0.1f %% of cycles, host outputs holding a flit not taken %0.1f %%, ejection buffer %0.1f flits on average",
               100.0 * real'(read_beats) / real'(cycles) / real'(N),
               100.0 * real'(write_beats) / real'(cycles) / real'(N),
               100.0 * real'(eject_stalls) / real'(cycles) / real'(N * NUM_HOSTS),
               real'(eject_level) / real'(cycles) / real'(N));
      $display("accepted load: %0.1f %% of bisection capacity, one AXI read and one write channel per node, ejection buffer of %0d flits",
               100.0 * share, eject_buffer);
    end else begin
      $display("accepted load: %0.1f %% of bisection capacity, network alone", 100.0 * share);
    end
  endfunction

  // MAIN
  initial begin
    tb_rst_n   = 1'b1;
    node_rst_n = '1;
    #1;
    tb_rst_n   = 1'b0;
    node_rst_n = '0;
    cycle      = 0;
    errors     = 0;
    next_id    = 1;
    last_delivery = 0;
    measuring  = 0;
    traffic_on = 0;
    delivered_flits = 0;
    delivered_packets = 0;
    injected_flits = 0;
    adaptive_hops = 0;
    escape_drops = 0;
    link_flits = '{default: 0};
    credit_wait = '{default: 0};
    read_beats = 0;
    write_beats = 0;
    eject_stalls = 0;
    eject_level = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("x=%d", X)) X = 4;
    if (!$value$plusargs("y=%d", Y)) Y = 4;
    if (!$value$plusargs("z=%d", Z)) Z = 2;
    if (!$value$plusargs("latency=%d", latency)) latency = 20;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 17000;
    if (!$value$plusargs("ordered_pct=%d", ordered_pct)) ordered_pct = 26;
    if (!$value$plusargs("offered_pct=%d", offered_pct)) offered_pct = 100;
    axi_ends = $test$plusargs("axi");
    if (!$value$plusargs("eject_buffer=%d", eject_buffer)) eject_buffer = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("progress_watchdog=%d", progress_watchdog)) progress_watchdog = 20_000;
    if (!$value$plusargs("drain=%d", drain_limit)) drain_limit = 100_000;
    DIMS = '{X, Y, Z};
    N = X * Y * Z;
    if (N > NODES || N < 2) $fatal(1, "a %0d x %0d x %0d torus does not fit this build of %0d nodes", X, Y, Z, NODES);
    void'($urandom(seed));
    $display("test net_load seed %0d, %0d x %0d x %0d torus, PHY latency %0d each way, %0d %% ordered, offered %s, host ends %s",
             seed, X, Y, Z, latency, ordered_pct,
             offered_pct >= 100 ? "full" : $sformatf("%0d %% of bisection capacity", offered_pct),
             axi_ends ? $sformatf("one AXI read and one write channel, ejection buffer of %0d flits", eject_buffer) :
                 "at line rate");
    configure();
    bring_up();

    // Load, measured after the warm-up
    traffic_on = 1;
    last_delivery = cycle;
    repeat (warmup) @(posedge clk);
    measuring = 1;
    repeat (window_cycles) @(posedge clk);
    measuring = 0;
    report(window_cycles);

    // Drain: every packet must arrive
    traffic_on = 0;
    begin
      longint unsigned start;
      start = cycle;
      while (in_flight.size() != 0 || queued() != 0) begin
        @(posedge clk);
        if (cycle - start > drain_limit) begin
          fail($sformatf("%0d packets still in flight %0d cycles after the load stopped",
                         in_flight.size(), drain_limit));
          break;
        end
      end
    end
    repeat (100) @(posedge clk);
    if (entered.size() != 0) fail($sformatf("%0d headers entered a router and never left", entered.size()));
    for (int n = 0; n < N; n++)
      for (int h = 0; h < NUM_HOSTS; h++)
        for (int v = 0; v < NUM_VCS; v++)
          if (held[n][h][v] != 0)
            fail($sformatf("node %0d host input %0d VC %0d: %0d packet slots never freed", n, h, v,
                           held[n][h][v]));
    for (int n = 0; n < N; n++)
      if (eject_pkts[n].size() != 0)
        fail($sformatf("node %0d: %0d packets never written", n, eject_pkts[n].size()));
    finish_test();
  end

endmodule
