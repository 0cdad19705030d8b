package ck_router_tb_pkg;
  import ck_pkg::*;

  `include "ck_ref_route.svh"

  localparam int LINK_CREDITS = 21;
  localparam int SHARED_POOL = LINK_CREDITS - (NUM_VCS - NUM_CLASSES) * 1 - NUM_CLASSES * 2;
  localparam int EJECT_CREDITS = 4;

  // PACKET RECORD
  class ck_router_pkt;
    int unsigned id;
    int in_port;
    ck_vc_t in_vc;
    ck_hdr_t hdr;
    int len;
    logic [FLIT_W-1:0] data[MAX_PKT_FLITS];
    logic poison[MAX_PKT_FLITS];
    longint sent_cycle;  // header presented at the input
    longint out_cycle;  // header seen at an output
    int order;  // position among packets of its input VC
    int out_port;  // output taken
    ck_vc_t out_vc;
    int expect_port;  // directed tests only, -1 for any legal port
    int expect_vc;  // directed tests only, -1 for any legal VC
    bit delivered;
  endclass

  // SHARED STATE
  longint cycle;
  int errors;
  bit trace;
  ck_route_cfg_t rc;

  int unsigned next_id;
  ck_router_pkt in_flight[int unsigned];
  ck_router_pkt src_queue[NUM_PORTS][NUM_VCS][$];
  int src_order[NUM_PORTS][NUM_VCS];
  int src_count[NUM_PORTS][NUM_VCS];  // packets sent into the router and not yet freed

  // source controls
  bit src_hold[NUM_PORTS];
  int src_gap_pct[NUM_PORTS];
  bit src_junk_in_reset[NUM_PORTS];

  // sink controls
  int sink_ready_pct[NUM_PORTS];
  int sink_burst_pct[NUM_PORTS];  // chance per cycle to start a stall burst
  int sink_delay_min[NUM_PORTS];
  int sink_delay_max[NUM_PORTS];
  bit sink_hold[NUM_PORTS][NUM_VCS];
  int sink_release[NUM_PORTS][NUM_VCS];

  // output checking state
  int downstream[NUM_PORTS][NUM_VCS];  // packets sent on the VC and not yet credited back
  ck_router_pkt out_pkt[NUM_PORTS];
  int out_index[NUM_PORTS];
  int last_order[NUM_PORTS][NUM_VCS][NUM_PORTS];

  // statistics
  bit measuring;
  longint measured_flits[NUM_PORTS];
  int max_latency;
  int delivered_count;
  int escape_count;

  // ERRORS
  function automatic void tb_error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // CREDIT RULES
  function automatic int vc_reserve(input int vc);
    return ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E ? 2 : 1;
  endfunction

  function automatic int shared_use(input int count[NUM_VCS]);
    int total;
    total = 0;
    for (int vc = 0; vc < NUM_VCS; vc++)
    if (count[vc] > vc_reserve(vc)) total += count[vc] - vc_reserve(vc);
    return total;
  endfunction

  // A packet may go on vc of a link whose downstream input holds count packets per VC.
  function automatic bit link_credit_ok(input int count[NUM_VCS], input int vc);
    if (ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E) return count[vc] < 2;
    return count[vc] < vc_reserve(vc) || shared_use(count) < SHARED_POOL;
  endfunction

  function automatic bit is_host(input int port);
    return port >= NUM_LINKS;
  endfunction

  // Whether a downstream state after a send is one the sender was allowed to reach.
  function automatic bit downstream_legal(input int port, input int count[NUM_VCS]);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (is_host(port)) begin
        if (ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_D0) begin
          if (count[vc] > EJECT_CREDITS) return 1'b0;
        end else if (count[vc] > 0) return 1'b0;
      end else if (ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E && count[vc] > 2) return 1'b0;
    end
    return is_host(port) || shared_use(count) <= SHARED_POOL;
  endfunction

  // CONFIGURATION
  function automatic ck_route_cfg_t make_cfg(input int ring_x, input int ring_y, input int ring_z,
                                             input int x, input int y, input int z);
    ck_route_cfg_t cfg;
    cfg = '0;
    cfg.adaptive_en = 1'b1;
    cfg.ring[0] = RING_W'(ring_x);
    cfg.ring[1] = RING_W'(ring_y);
    cfg.ring[2] = RING_W'(ring_z);
    cfg.dateline[0] = COORD_W'(ring_x - 1);
    cfg.dateline[1] = COORD_W'(ring_y - 1);
    cfg.dateline[2] = COORD_W'(ring_z - 1);
    cfg.here.x = ck_coord_t'(x);
    cfg.here.y = ck_coord_t'(y);
    cfg.here.z = ck_coord_t'(z);
    return cfg;
  endfunction

  function automatic ck_xyz_t make_xyz(input int x, input int y, input int z);
    ck_xyz_t node;
    node.x = ck_coord_t'(x);
    node.y = ck_coord_t'(y);
    node.z = ck_coord_t'(z);
    return node;
  endfunction

  // PACKET BUILDING
  function automatic logic [FLIT_W-1:0] random_flit();
    logic [FLIT_W-1:0] word;
    for (int part = 0; part < FLIT_W / 32; part++) word[32*part+:32] = $urandom;
    return word;
  endfunction

  function automatic ck_xyz_t random_node();
    ck_xyz_t node;
    node.x = ck_coord_t'($urandom_range(int'(rc.ring[0]) - 1));
    node.y = ck_coord_t'($urandom_range(int'(rc.ring[1]) - 1));
    node.z = ck_coord_t'($urandom_range(int'(rc.ring[2]) - 1));
    return node;
  endfunction

  // Header, payload and bookkeeping of a new packet, queued at its input.
  function automatic ck_router_pkt new_pkt(input int in_port, input ck_vc_t in_vc,
                                           input ck_xyz_t dst, input bit dst_host, input int len,
                                           input int poison_pct = 0);
    ck_router_pkt pkt;
    ck_hdr_flit_t flit;
    ck_la_t la;
    int cls;
    pkt = new();
    pkt.id = next_id++;
    pkt.in_port = in_port;
    pkt.in_vc = in_vc;
    pkt.len = len;
    pkt.expect_port = -1;
    pkt.expect_vc = -1;
    pkt.out_port = -1;
    cls = ck_ref_vc_class(in_vc);
    la = ck_ref_lookahead(rc, rc.here, dst, dst_host);

    flit = ck_hdr_flit_t'(random_flit());
    flit.hdr.msg[31:0] = pkt.id;
    flit.hdr.route.rsvd = '0;
    flit.hdr.route.la_prod = la.prod;
    flit.hdr.route.la_port = la.port;
    flit.hdr.route.len = LEN_W'(len);
    case ($urandom_range(
        2
    ))
      0: flit.hdr.route.ptype = cls != 0 ? PT_ACK : PT_EAGER_FIRST;
      1: flit.hdr.route.ptype = cls != 0 ? PT_CTS : PT_RTS;
      default: flit.hdr.route.ptype = cls != 0 ? PT_NACK : PT_DATA;
    endcase
    flit.hdr.route.adaptive = ck_ref_vc_kind(in_vc) inside {KIND_A0, KIND_A1, KIND_E};
    flit.hdr.route.src = random_node();
    flit.hdr.route.dst_host = dst_host;
    flit.hdr.route.dst = dst;
    pkt.hdr = flit.hdr;
    pkt.data[0] = flit;
    pkt.poison[0] = 1'b0;
    for (int index = 1; index <= len; index++) begin
      pkt.data[index] = random_flit();
      pkt.data[index][31:0] = pkt.id;
      pkt.data[index][39:32] = 8'(index);
      pkt.poison[index] = $urandom_range(99) < poison_pct;
    end

    pkt.order = src_order[in_port][in_vc]++;
    in_flight[pkt.id] = pkt;
    src_queue[in_port][in_vc].push_back(pkt);
    return pkt;
  endfunction

  // DESTINATIONS
  // A destination whose route here leaves by out_port. With single set, only one dimension differs
  // and without a tie, so the productive set is that port alone.
  function automatic bit dst_for_port(input int out_port, input bit single, output ck_xyz_t dst,
                                      output bit dst_host);
    dst_host = 1'b0;
    dst = rc.here;
    if (is_host(out_port)) begin
      dst_host = out_port == int'(PORT_H1);
      return 1'b1;
    end
    for (int attempt = 0; attempt < 200; attempt++) begin
      int dim;
      int k;
      ck_xyz_t node;
      dim  = ck_ref_port_dim(out_port);
      node = single ? rc.here : random_node();
      for (int lower = 0; lower < dim; lower++) begin
        case (lower)
          0: node.x = rc.here.x;
          default: node.y = rc.here.y;
        endcase
      end
      k = ck_ref_ring(rc, dim);
      if (k < 2) return 1'b0;
      case (dim)
        0: node.x = ck_coord_t'($urandom_range(k - 1));
        1: node.y = ck_coord_t'($urandom_range(k - 1));
        default: node.z = ck_coord_t'($urandom_range(k - 1));
      endcase
      if (ck_ref_dor_port(rc, rc.here, node, 1'b0) != out_port) continue;
      if (single && ck_ref_productive(rc, rc.here, node) != 6'(1 << out_port)) continue;
      dst = node;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether a correct upstream could have sent the packet in through a link input.
  function automatic bit arrival_possible(input int in_port, input ck_vc_t vc, input ck_xyz_t dst,
                                          input bit dst_host);
    ck_xyz_t upstream;
    int hop;
    if (is_host(in_port)) return 1'b1;
    upstream = ck_ref_neighbour(rc, rc.here, in_port);
    hop = in_port ^ 1;
    if (ck_ref_vc_kind(vc) inside {KIND_A0, KIND_A1})
      return ck_ref_productive(rc, upstream, dst) [hop];
    return ck_ref_dor_port(rc, upstream, dst, dst_host) == hop;
  endfunction

  // SCOREBOARD RESET
  function automatic void clear_state();
    in_flight.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      out_pkt[port]   = null;
      out_index[port] = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        src_queue[port][vc].delete();
        downstream[port][vc]   = 0;
        sink_release[port][vc] = 0;
        for (int out = 0; out < NUM_PORTS; out++) last_order[port][vc][out] = -1;
      end
    end
  endfunction

  function automatic void default_controls();
    for (int port = 0; port < NUM_PORTS; port++) begin
      src_hold[port] = 1'b0;
      src_gap_pct[port] = 0;
      src_junk_in_reset[port] = 1'b0;
      sink_ready_pct[port] = 100;
      sink_burst_pct[port] = 0;
      sink_delay_min[port] = 4;
      sink_delay_max[port] = 12;
      for (int vc = 0; vc < NUM_VCS; vc++) sink_hold[port][vc] = 1'b0;
    end
  endfunction

  // OUTPUT CHECKS
  function automatic ck_router_pkt check_head(input int port, input ck_flit_t flit);
    ck_router_pkt pkt;
    ck_hdr_flit_t seen;
    ck_hdr_t expected;
    int verdict;
    int count[NUM_VCS];
    ck_vc_kind_e kind;
    int unsigned id;

    seen = ck_hdr_flit_t'(flit.data);
    id   = seen.hdr.msg[31:0];
    if (!in_flight.exists(id)) begin
      tb_error($sformatf("output %0d: header of unknown or already delivered packet %0d", port, id
               ));
      return null;
    end
    pkt = in_flight[id];
    if (pkt.out_port >= 0) begin
      tb_error($sformatf(
               "output %0d: packet %0d sent twice, first on output %0d", port, id, pkt.out_port));
      return null;
    end
    pkt.out_port = port;
    pkt.out_vc = flit.vc;
    pkt.out_cycle = cycle - 1;
    if (int'(pkt.out_cycle - pkt.sent_cycle) > max_latency)
      max_latency = int'(pkt.out_cycle - pkt.sent_cycle);

    // sideband
    if (flit.tail != (pkt.len == 0))
      tb_error($sformatf(
               "output %0d: packet %0d head tail=%0d with len %0d", port, id, flit.tail, pkt.len));
    if (flit.poison) tb_error($sformatf("output %0d: packet %0d header poisoned", port, id));

    // route
    verdict = ck_ref_route_check(rc, pkt.in_port, pkt.in_vc, pkt.hdr.route.dst,
                                 pkt.hdr.route.dst_host, port, flit.vc);
    if (verdict == CK_REF_ILLEGAL)
      tb_error($sformatf(
               "packet %0d from input %0d vc %0d dst (%0d,%0d,%0d) h%0d: illegal output %0d vc %0d",
               id,
               pkt.in_port,
               pkt.in_vc,
               pkt.hdr.route.dst.x,
               pkt.hdr.route.dst.y,
               pkt.hdr.route.dst.z,
               pkt.hdr.route.dst_host,
               port,
               flit.vc
               ));
    if (pkt.expect_port >= 0 && pkt.expect_port != port)
      tb_error($sformatf("packet %0d: output %0d, expected %0d", id, port, pkt.expect_port));
    if (pkt.expect_vc >= 0 && pkt.expect_vc != int'(flit.vc))
      tb_error($sformatf("packet %0d: output VC %0d, expected %0d", id, flit.vc, pkt.expect_vc));

    // credits and bubble
    kind = ck_ref_vc_kind(flit.vc);
    if (verdict == CK_REF_ESC_TWO && downstream[port][flit.vc] != 0)
      tb_error($sformatf(
               "packet %0d entered escape VC %0d at output %0d with %0d packets downstream",
               id,
               flit.vc,
               port,
               downstream[port][flit.vc]
               ));
    count = downstream[port];
    count[flit.vc]++;
    if (!downstream_legal(port, count) && downstream_legal(port, downstream[port]))
      tb_error($sformatf(
               "output %0d: packet %0d on VC %0d without a credit (VC count %0d, shared %0d)",
               port,
               id,
               flit.vc,
               count[flit.vc],
               shared_use(
                   count
               )
               ));
    downstream[port] = count;
    if (kind == KIND_E && ck_ref_vc_kind(pkt.in_vc) != KIND_E) escape_count++;

    // order per input VC and output
    if (ck_ref_vc_kind(pkt.in_vc) inside {KIND_D0, KIND_D1, KIND_E}) begin
      if (pkt.order <= last_order[pkt.in_port][pkt.in_vc][port])
        tb_error($sformatf(
                 "packet %0d (input %0d vc %0d order %0d) passed order %0d at output %0d",
                 id,
                 pkt.in_port,
                 pkt.in_vc,
                 pkt.order,
                 last_order[pkt.in_port][pkt.in_vc][port],
                 port
                 ));
      last_order[pkt.in_port][pkt.in_vc][port] = pkt.order;
    end

    // header fields, lookahead rewritten for the neighbour on a link
    expected = pkt.hdr;
    if (ck_ref_is_link(port)) begin
      ck_la_t la;
      la = ck_ref_lookahead(rc, ck_ref_neighbour(rc, rc.here, port), pkt.hdr.route.dst,
                            pkt.hdr.route.dst_host);
      expected.route.la_port = la.port;
      expected.route.la_prod = la.prod;
    end else begin
      expected.route.la_port = seen.hdr.route.la_port;
      expected.route.la_prod = seen.hdr.route.la_prod;
    end
    if (seen.hdr != expected) begin
      if (seen.hdr.route.la_port != expected.route.la_port || seen.hdr.route.la_prod != expected.route.la_prod)
        tb_error($sformatf(
                 "packet %0d at output %0d: lookahead port %0d prod %b, expected port %0d prod %b",
                 id,
                 port,
                 seen.hdr.route.la_port,
                 seen.hdr.route.la_prod,
                 expected.route.la_port,
                 expected.route.la_prod
                 ));
      else
        tb_error($sformatf(
                 "packet %0d at output %0d: header changed\n  seen     %h\n  expected %h",
                 id,
                 port,
                 seen.hdr,
                 expected
                 ));
    end
    return pkt;
  endfunction

  function automatic void check_flit(input int port, input ck_flit_t flit);
    ck_router_pkt pkt;
    if (measuring) measured_flits[port]++;
    if (out_pkt[port] == null) begin
      if (!flit.head) begin
        tb_error($sformatf("output %0d: payload flit outside a packet", port));
        return;
      end
      pkt = check_head(port, flit);
      if (pkt == null) return;
      out_pkt[port]   = pkt;
      out_index[port] = 1;
    end else begin
      pkt = out_pkt[port];
      if (flit.head) tb_error($sformatf("output %0d: header inside packet %0d", port, pkt.id));
      if (flit.vc != pkt.out_vc)
        tb_error($sformatf(
                 "output %0d: packet %0d changed VC %0d to %0d", port, pkt.id, pkt.out_vc, flit.vc
                 ));
      if (flit.data != pkt.data[out_index[port]])
        tb_error($sformatf(
                 "output %0d: packet %0d flit %0d data differs", port, pkt.id, out_index[port]));
      if (flit.poison != pkt.poison[out_index[port]])
        tb_error(
            $sformatf(
            "output %0d: packet %0d flit %0d poison %0d", port, pkt.id, out_index[port], flit.poison
            ));
      if (flit.tail != (out_index[port] == pkt.len))
        tb_error($sformatf(
                 "output %0d: packet %0d flit %0d tail %0d of len %0d",
                 port,
                 pkt.id,
                 out_index[port],
                 flit.tail,
                 pkt.len
                 ));
      out_index[port]++;
    end
    if (out_index[port] > pkt.len) begin
      pkt.delivered = 1'b1;
      delivered_count++;
      in_flight.delete(pkt.id);
      out_pkt[port] = null;
    end
  endfunction

  // Credit of one packet returned by a sink.
  function automatic void credit_returned(input int port, input int vc);
    if (downstream[port][vc] == 0)
      tb_error($sformatf("sink %0d returned a credit on VC %0d it never took", port, vc));
    else downstream[port][vc]--;
  endfunction

  function automatic int queued_packets();
    int total;
    total = 0;
    for (int port = 0; port < NUM_PORTS; port++)
    for (int vc = 0; vc < NUM_VCS; vc++) total += src_queue[port][vc].size();
    return total;
  endfunction

endpackage
