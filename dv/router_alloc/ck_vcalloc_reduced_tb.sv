// The ck_vcalloc_reduced layout top as input port 0 of a router, against the routing rules.
module ck_vcalloc_reduced_tb;
  import ck_pkg::*;

  `include "ck_ref_route.svh"

  localparam int unsigned IN_PORT = 0;  // the kept input, X+ link
  localparam int unsigned OLD_AGE = 511;  // cycles, the specification's age limit
  localparam int unsigned BUFFER_PACKETS = 21;
  localparam int unsigned LINK_CAP = 3;  // credits a link VC may show in the bench
  localparam int unsigned ESCAPE_CAP = 2;
  localparam int unsigned HOST_CAP = 4;
  localparam int unsigned DRAIN_LIMIT = 20_000;

  // PACKETS
  typedef struct {
    ck_vc_t    in_vc;
    int        len;
    ck_xyz_t   dst;
    bit        dst_host;
    ck_route_t route;
  } packet_t;

  packet_t packets[int];
  int vc_list[NUM_VCS][$];  // packets of each input VC in order, as the input buffer holds them
  int next_id;
  int cycle;
  int errors;
  int seed;
  string test_name;

  // TRAFFIC SETTINGS
  int arrive_percent;
  int grant_percent;
  int return_percent;
  int drop_percent;
  int eject_percent;
  int run_cycles;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  ck_bid_t [NUM_VCS-1:0][1:0] bid;
  ck_credit_state_t [NUM_PORTS-1:0] credit_state;
  logic [NUM_PORTS-1:0] out_busy;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] out_roomier;
  logic [NUM_PORTS-1:0] credit_spent;
  ck_grant_t grant;
  ck_bid_t arrive_bid;
  ck_vc_t arrive_vc;
  logic [NUM_VCS-1:0][3:0] arrive_place;
  ck_vc_req_t [NUM_VCS-1:0][1:0] req;
  logic [NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic stall;

  ck_vcalloc_reduced u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .out_roomier (out_roomier),
      .credit_spent(credit_spent),
      .grant       (grant),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .req         (req),
      .head_ports  (head_ports),
      .stall       (stall)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // BENCH STATE
  ck_route_cfg_t rc;
  int free_credits[NUM_PORTS][NUM_VCS];
  int outstanding[NUM_LINKS];
  logic [NUM_PORTS-1:0] drop_now;  // restart or load this cycle
  int head_since[NUM_VCS];
  int head_id[NUM_VCS];

  // State of the cycle that the requests now shown were chosen in
  ck_credit_state_t [NUM_PORTS-1:0] prev_credit;
  logic [NUM_PORTS-1:0] prev_busy;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] prev_roomier;
  logic [NUM_PORTS-1:0] prev_spent;
  ck_grant_t prev_grant;
  int prev_shown[NUM_VCS][2];
  int prev_arrival;

  // This cycle
  ck_grant_t cur_grant;
  int cur_grant_id;
  int last_grant_id;  // granted in the cycle before, leaves the list now
  int cur_arrival;
  int reset_probe;  // header written in the first cycle after the reset in traffic

  // Cases reached, each must be met at least once
  int seen_ordered;
  int seen_dateline;
  int seen_escape_continue;
  int seen_escape_enter;
  int seen_adaptive;
  int seen_adaptive_other_kind;
  int seen_adaptive_to_escape;
  int seen_eject;
  int seen_second;
  int seen_withdrawn;
  int seen_old;
  int seen_old_edge;
  int seen_after_reset;
  int checked;
  int grants;

  task automatic fail(string message);
    errors++;
    if (errors < 30) $display("%0d: ERROR %s", cycle, message);
  endtask

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(1, 100) <= percent;
  endfunction

  // ROUTE OF A NEW PACKET
  // The route fields at this router, from the routing rules of the specification.
  function automatic ck_route_t make_route(ck_vc_t in_vc, ck_xyz_t dst, bit dst_host);
    ck_route_t   route;
    int          dor;
    ck_vc_kind_e kind;
    route          = '0;
    kind           = ck_ref_vc_kind(in_vc);
    dor            = ck_ref_dor_port(rc, rc.here, dst, dst_host);
    route.cls      = ck_class_e'(ck_ref_vc_class(in_vc));
    route.dor_port = ck_port_e'(dor);
    if (!ck_ref_is_link(dor)) begin
      route.eject    = 1'b1;
      route.dor_kind = KIND_D0;
    end else if (kind == KIND_D0 || kind == KIND_D1) begin
      route.dor_kind = ck_ref_ordered_kind(rc, IN_PORT, kind, dor);
    end else if (kind == KIND_E) begin
      route.dor_kind  = KIND_E;
      route.esc_enter = !ck_ref_continues(IN_PORT, dor);
    end else begin
      route.dor_kind    = KIND_E;
      route.esc_enter   = 1'b1;
      route.adapt_ports = ck_ref_productive(rc, rc.here, dst);
    end
    return route;
  endfunction

  function automatic int new_packet();
    packet_t packet;
    ck_class_e cls;
    ck_vc_kind_e kind;
    cls = ck_class_e'($urandom % 2);
    kind = ck_vc_kind_e'(random_range(0, 4));
    packet.in_vc = ck_vc(cls, kind);
    packet.len = random_range(0, MAX_PAYLOAD);
    packet.dst_host = $urandom % 2;
    packet.dst = rc.here;
    if (!chance(eject_percent)) begin
      do begin
        packet.dst.x = ck_coord_t'(random_range(0, int'(rc.ring[0]) - 1));
        packet.dst.y = ck_coord_t'(random_range(0, int'(rc.ring[1]) - 1));
        packet.dst.z = ck_coord_t'(random_range(0, int'(rc.ring[2]) - 1));
      end while (packet.dst == rc.here);
    end
    packet.route = make_route(packet.in_vc, packet.dst, packet.dst_host);
    packets[next_id] = packet;
    return next_id++;
  endfunction

  function automatic int queued();
    int total = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) total += vc_list[vc].size();
    return total;
  endfunction

  // CREDITS
  function automatic int credit_cap(int port, int vc);
    if (port >= int'(PORT_H0)) return ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_D0 ? HOST_CAP : 0;
    return ck_ref_vc_kind(ck_vc_t'(vc)) == KIND_E ? ESCAPE_CAP : LINK_CAP;
  endfunction

  function automatic ck_credit_state_t credit_of(int port);
    ck_credit_state_t state;
    state = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) state.avail[vc] = free_credits[port][vc] > 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      state.esc_free[cls] = 2'(free_credits[port][ck_ref_vc(cls, KIND_E)]);
    end
    return state;
  endfunction

  // EXPECTED REQUEST
  // The outcome that the routing and arbitration rules allow for one bid, from the state of
  // the cycle in which its choice was made.
  typedef struct {
    bit       adaptive;      // choice among the preferred ports
    bit [5:0] preferred;     // adaptive ports allowed
    int       fixed_port;    // otherwise the one output
    ck_vc_t   fixed_vc;
    bit       fixed_credit;  // the fixed output VC may be requested
  } expect_t;

  function automatic expect_t expected(packet_t packet);
    expect_t         result;
    ck_route_t       route;
    int              cls;
    int              need;
    bit        [5:0] candidate;
    bit        [5:0] unbeaten;
    bit        [5:0] idle;
    route  = packet.route;
    cls    = int'(route.cls);
    result = '{default: 0};
    result.fixed_port = int'(route.dor_port);

    if (!route.eject && ck_ref_vc_kind(packet.in_vc) inside {KIND_A0, KIND_A1}) begin
      for (int port = 0; port < NUM_LINKS; port++) begin
        candidate[port] = route.adapt_ports[port] &&
            (prev_credit[port].avail[ck_ref_vc(cls, KIND_A0)] ||
             prev_credit[port].avail[ck_ref_vc(cls, KIND_A1)]);
      end
      for (int port = 0; port < NUM_LINKS; port++) begin
        unbeaten[port] = candidate[port];
        for (int other = 0; other < NUM_LINKS; other++) begin
          if (candidate[other] && prev_roomier[other][port]) unbeaten[port] = 1'b0;
        end
        idle[port] = unbeaten[port] && !prev_busy[port];
      end
      if (candidate != '0) begin
        result.adaptive  = 1'b1;
        result.preferred = idle != '0 ? idle : unbeaten;
        return result;
      end
    end

    if (route.eject) begin
      result.fixed_vc     = ck_ref_vc(cls, KIND_D0);
      result.fixed_credit = prev_credit[result.fixed_port].avail[result.fixed_vc];
    end else if (ck_ref_vc_kind(packet.in_vc) inside {KIND_D0, KIND_D1}) begin
      result.fixed_vc     = ck_ref_vc(cls, route.dor_kind);
      result.fixed_credit = prev_credit[result.fixed_port].avail[result.fixed_vc];
    end else begin
      result.fixed_vc = ck_ref_vc(cls, KIND_E);
      need = route.esc_enter || ck_ref_vc_kind(packet.in_vc) != KIND_E ? 2 : 1;
      result.fixed_credit = int'(prev_credit[result.fixed_port].esc_free[cls]) >= need;
    end
    return result;
  endfunction

  // A bid requests in this cycle only if its packet was shown or written in the cycle before
  // and its VC was not granted then.
  function automatic bit may_request(int vc, int id);
    bit known;
    if (prev_grant.valid && int'(prev_grant.in_vc) == vc) return 1'b0;
    known = id == prev_arrival;
    for (int slot = 0; slot < 2; slot++) known |= prev_shown[vc][slot] == id;
    return known;
  endfunction

  task automatic check_request(int vc, int slot);
    ck_vc_req_t got;
    int         id;
    packet_t    packet;
    expect_t    want;
    int         legal;
    got = req[vc][slot];
    id  = slot < vc_list[vc].size() ? vc_list[vc][slot] : -1;

    if (id < 0 || !may_request(vc, id)) begin
      if (got.valid) fail($sformatf("VC %0d slot %0d requests without a bid that may", vc, slot));
      return;
    end
    packet = packets[id];
    want   = expected(packet);

    if (!got.valid) begin
      bit allowed_off;
      if (want.adaptive) begin
        allowed_off = (want.preferred & prev_spent[NUM_LINKS-1:0]) != '0;
      end else begin
        allowed_off = !want.fixed_credit || prev_spent[want.fixed_port];
      end
      if (!allowed_off) begin
        fail($sformatf("VC %0d slot %0d packet %0d makes no request", vc, slot, id));
      end else if (want.adaptive || want.fixed_credit) begin
        seen_withdrawn++;
      end
      return;
    end

    checked++;
    if (id == reset_probe) seen_after_reset++;
    if (slot == 1) seen_second++;
    if (int'(got.len) != packet.len) fail($sformatf("packet %0d request length %0d", id, got.len));
    legal = ck_ref_route_check(rc, IN_PORT, packet.in_vc, packet.dst, packet.dst_host,
                               int'(got.out_port), got.out_vc);
    case (legal)
      CK_REF_ILLEGAL: begin
        fail($sformatf(
             "packet %0d VC %0d to illegal port %0d VC %0d",
             id,
             packet.in_vc,
             got.out_port,
             got.out_vc
             ));
      end
      CK_REF_FREE: begin
        if (!prev_credit[got.out_port].avail[got.out_vc]) begin
          fail($sformatf(
               "packet %0d requests VC %0d of port %0d without a credit",
               id,
               got.out_vc,
               got.out_port
               ));
        end
      end
      default: begin
        if (int'(prev_credit[got.out_port].esc_free[packet.route.cls]) < legal) begin
          fail($sformatf(
               "packet %0d enters escape at port %0d with %0d free",
               id,
               got.out_port,
               prev_credit[got.out_port].esc_free[packet.route.cls]
               ));
        end
      end
    endcase
    if (prev_spent[got.out_port]) begin
      fail($sformatf("packet %0d requests port %0d after a take there", id, got.out_port));
    end

    if (want.adaptive) begin
      ck_vc_kind_e own;
      own = ck_ref_vc_kind(packet.in_vc);
      if (!ck_ref_is_link(int'(got.out_port)) || !want.preferred[got.out_port]) begin
        fail($sformatf(
             "packet %0d takes port %0d outside the preferred set %b",
             id,
             got.out_port,
             want.preferred
             ));
      end else if (prev_credit[got.out_port].avail[ck_ref_vc(packet.route.cls, own)]) begin
        if (ck_ref_vc_kind(got.out_vc) != own) begin
          fail($sformatf("packet %0d leaves its own adaptive kind", id));
        end
      end else begin
        seen_adaptive_other_kind++;
      end
      seen_adaptive++;
    end else begin
      if (int'(got.out_port) != want.fixed_port || got.out_vc != want.fixed_vc) begin
        fail($sformatf(
             "packet %0d to port %0d VC %0d, expected port %0d VC %0d",
             id,
             got.out_port,
             got.out_vc,
             want.fixed_port,
             want.fixed_vc
             ));
      end
      if (packet.route.eject) seen_eject++;
      else if (ck_ref_vc_kind(packet.in_vc) inside {KIND_A0, KIND_A1}) seen_adaptive_to_escape++;
      else if (ck_ref_vc_kind(packet.in_vc) == KIND_E && packet.route.esc_enter)
        seen_escape_enter++;
      else if (ck_ref_vc_kind(packet.in_vc) == KIND_E) seen_escape_continue++;
      else if (ck_ref_vc_kind(want.fixed_vc) == KIND_D1) seen_dateline++;
      else seen_ordered++;
    end

    // Age of the head
    if (slot == 0) begin
      bit old;
      old = cycle - head_since[vc] >= int'(OLD_AGE);
      if (got.old != old) begin
        fail($sformatf(
             "packet %0d old %0d after %0d cycles as head", id, got.old, cycle - head_since[vc]));
      end
      if (old) seen_old++;
      if (cycle - head_since[vc] inside {[OLD_AGE - 2 : OLD_AGE + 2]}) seen_old_edge++;
    end else if (got.old) begin
      fail($sformatf("second packet %0d marked old", id));
    end
  endtask

  // Candidate outputs of the head, gone in the cycle after the head is granted
  task automatic check_head_ports(int vc);
    logic [NUM_PORTS-1:0] want;
    want = '0;
    if (vc_list[vc].size() > 0 && !(prev_grant.valid && !prev_grant.second
                                    && int'(prev_grant.in_vc) == vc)) begin
      packet_t packet;
      packet = packets[vc_list[vc][0]];
      want = NUM_PORTS'(packet.route.adapt_ports);
      want[packet.route.dor_port] = 1'b1;
    end
    if (head_ports[vc] != want) begin
      fail($sformatf("VC %0d head ports %b, expected %b", vc, head_ports[vc], want));
    end
  endtask

  // Input ports 1 to 7 are tied off and must show nothing
  task automatic check_tie_off();
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (u_dut.all_req[port] != '0) fail($sformatf("tied-off input %0d requests", port));
      if (u_dut.all_head_ports[port] != '0) fail($sformatf("tied-off input %0d has heads", port));
      if (u_dut.all_stall[port]) fail($sformatf("tied-off input %0d stalls", port));
    end
  endtask

  // SWITCH ALLOCATOR STAND-IN
  // The grant of a cycle answers that cycle's requests, so it is made at the falling edge.
  always @(negedge clk) begin
    ck_grant_t next_grant;
    logic [NUM_PORTS-1:0] take;
    next_grant   = '0;
    take         = '0;
    cur_grant_id = -1;
    if (rst_n && chance(grant_percent)) begin
      int options[$];
      options.delete();
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (req[vc][slot].valid && slot < vc_list[vc].size()) options.push_back(2 * vc + slot);
        end
      end
      if (options.size() > 0) begin
        int pick;
        int vc;
        int slot;
        pick                         = options[$urandom%options.size()];
        vc                           = pick / 2;
        slot                         = pick % 2;
        next_grant.valid             = 1'b1;
        next_grant.in_vc             = ck_vc_t'(vc);
        next_grant.second            = slot == 1;
        next_grant.out_port          = req[vc][slot].out_port;
        next_grant.out_vc            = req[vc][slot].out_vc;
        take[req[vc][slot].out_port] = 1'b1;
        cur_grant_id                 = vc_list[vc][slot];
        grants++;
      end
    end
    cur_grant    = next_grant;
    grant        = next_grant;
    credit_spent = take | drop_now;
  end

  // CYCLE
  always @(posedge clk) begin
    if (rst_n) begin
      // Outputs of the cycle that ends
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int slot = 0; slot < 2; slot++) check_request(vc, slot);
        check_head_ports(vc);
      end
      check_tie_off();

      // State the next requests are chosen from
      prev_credit  = credit_state;
      prev_busy    = out_busy;
      prev_roomier = out_roomier;
      prev_spent   = credit_spent;
      prev_grant   = cur_grant;
      prev_arrival = cur_arrival;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int slot = 0; slot < 2; slot++) begin
          prev_shown[vc][slot] = slot < vc_list[vc].size() ? vc_list[vc][slot] : -1;
        end
      end

      // Input buffer: a grant leaves its list a cycle late, and a written header joins its list
      if (last_grant_id >= 0) begin
        ck_vc_t vc;
        vc = packets[last_grant_id].in_vc;
        foreach (vc_list[vc][index]) begin
          if (vc_list[vc][index] == last_grant_id) begin
            vc_list[vc].delete(index);
            break;
          end
        end
      end
      last_grant_id = cur_grant_id;
      if (cur_arrival >= 0) vc_list[packets[cur_arrival].in_vc].push_back(cur_arrival);

      // Credits: takes and drops of the cycle that ends, then returns
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cur_grant.valid && int'(cur_grant.out_port) == port) begin
          if (free_credits[port][cur_grant.out_vc] == 0) begin
            fail($sformatf("grant to port %0d VC %0d without a credit", port, cur_grant.out_vc));
          end else begin
            free_credits[port][cur_grant.out_vc]--;
          end
        end
        if (drop_now[port]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            free_credits[port][vc] = random_range(0, free_credits[port][vc]);
          end
        end
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (free_credits[port][vc] < credit_cap(port, vc) && chance(return_percent)) begin
            free_credits[port][vc]++;
          end
        end
      end

      cycle++;

      // Inputs of the next cycle, each built whole and then driven, because Verilator 5.052
      // keeps only the last turn of a loop that drives parts of one packed variable with <=.
      begin
        ck_credit_state_t [NUM_PORTS-1:0]                next_credit;
        logic             [NUM_PORTS-1:0]                next_busy;
        logic             [NUM_LINKS-1:0][NUM_LINKS-1:0] next_roomier;
        ck_bid_t          [  NUM_VCS-1:0][          1:0] next_bids;
        for (int port = 0; port < NUM_PORTS; port++) begin
          next_credit[port] = credit_of(port);
          next_busy[port]   = chance(50);
          drop_now[port]    = port < int'(NUM_LINKS) && chance(drop_percent);
        end
        for (int port = 0; port < NUM_LINKS; port++) begin
          if (chance(10)) outstanding[port] = random_range(0, 8);
        end
        for (int port = 0; port < NUM_LINKS; port++) begin
          for (int other = 0; other < NUM_LINKS; other++) begin
            next_roomier[port][other] = outstanding[port] + 2 <= outstanding[other];
          end
        end

        for (int vc = 0; vc < NUM_VCS; vc++) begin
          int id;
          id = vc_list[vc].size() > 0 ? vc_list[vc][0] : -1;
          if (id != head_id[vc]) begin
            head_id[vc]    = id;
            head_since[vc] = cycle;
          end
          for (int slot = 0; slot < 2; slot++) begin
            ck_bid_t value;
            value = '0;
            if (slot < vc_list[vc].size()) begin
              packet_t packet;
              packet      = packets[vc_list[vc][slot]];
              value.valid = 1'b1;
              value.len   = LEN_W'(packet.len);
              value.route = packet.route;
            end
            next_bids[vc][slot] = value;
          end
        end
        credit_state <= next_credit;
        out_busy     <= next_busy;
        out_roomier  <= next_roomier;
        bid          <= next_bids;
      end

      // At most one header is written per cycle, announced with where it lands
      cur_arrival = -1;
      if (cycle < run_cycles && queued() < int'(BUFFER_PACKETS) && chance(arrive_percent)) begin
        cur_arrival = new_packet();
      end
      begin
        ck_bid_t                    next_bid;
        ck_vc_t                     next_vc;
        logic    [NUM_VCS-1:0][3:0] place;
        next_bid = '0;
        next_vc  = '0;
        place    = '0;
        if (cur_arrival >= 0) begin
          packet_t packet;
          int held;
          packet              = packets[cur_arrival];
          held                = vc_list[packet.in_vc].size();
          next_bid.valid      = 1'b1;
          next_bid.len        = LEN_W'(packet.len);
          next_bid.route      = packet.route;
          next_vc             = packet.in_vc;
          place[packet.in_vc] = {held == 2, held == 1, held == 1, held == 0};
        end
        arrive_bid   <= next_bid;
        arrive_vc    <= next_vc;
        arrive_place <= place;
      end
    end else begin
      if (req != '0) fail("requests in reset");
      if (head_ports != '0) fail("head ports in reset");
      check_tie_off();
    end
  end

  // The input buffer and the output units are reset with the allocator, so the bench drops
  // every queued packet and starts again with full credits.
  function automatic void clear_model();
    ck_credit_state_t [NUM_PORTS-1:0] full;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      vc_list[vc].delete();
      head_id[vc]    = -1;
      head_since[vc] = 0;
      for (int slot = 0; slot < 2; slot++) prev_shown[vc][slot] = -1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) free_credits[port][vc] = credit_cap(port, vc);
      full[port] = credit_of(port);
    end
    prev_arrival  = -1;
    prev_grant    = '0;
    prev_spent    = '0;
    cur_arrival   = -1;
    cur_grant     = '0;
    cur_grant_id  = -1;
    last_grant_id = -1;
    drop_now      = '0;
    bid           = '0;
    arrive_bid    = '0;
    arrive_vc     = '0;
    arrive_place  = '0;
    grant         = '0;
    credit_spent  = '0;
    credit_state  = full;
    prev_credit   = full;
  endfunction

  // TESTS
  function automatic void random_config();
    rc = '0;
    rc.adaptive_en = 1'b1;
    for (int dim = 0; dim < 3; dim++) begin
      int k;
      k = dim == 2 && chance(25) ? 1 : random_range(2, 8);
      // On a ring of two, X- is never the dimension-order port, so nothing arriving on X+
      // could continue on its escape ring.
      if (dim == 0) k = random_range(3, 8);
      rc.ring[dim] = RING_W'(k);
      rc.dateline[dim] = COORD_W'(random_range(0, k - 1));
    end
    rc.here.x = ck_coord_t'(random_range(0, int'(rc.ring[0]) - 1));
    rc.here.y = ck_coord_t'(random_range(0, int'(rc.ring[1]) - 1));
    rc.here.z = ck_coord_t'(random_range(0, int'(rc.ring[2]) - 1));
  endfunction

  task automatic report();
    $display("requests checked %0d, grants %0d, withdrawn %0d", checked, grants, seen_withdrawn);
    $display("ordered %0d, dateline %0d, escape continue %0d, escape enter %0d, eject %0d",
             seen_ordered, seen_dateline, seen_escape_continue, seen_escape_enter, seen_eject);
    $display("adaptive %0d (other kind %0d), adaptive to escape %0d, second %0d", seen_adaptive,
             seen_adaptive_other_kind, seen_adaptive_to_escape, seen_second);
    $display("old heads %0d, at the age limit +-2 %0d", seen_old, seen_old_edge);
    if (seen_ordered == 0 || seen_dateline == 0 || seen_escape_continue == 0
        || seen_escape_enter == 0 || seen_eject == 0 || seen_adaptive == 0
        || seen_adaptive_other_kind == 0 || seen_adaptive_to_escape == 0 || seen_second == 0
        || seen_withdrawn == 0) begin
      fail("a request case was never reached");
    end
    if (test_name == "age" && (seen_old == 0 || seen_old_edge == 0)) begin
      fail("no head reached the age limit");
    end
    if (test_name == "reset" && seen_after_reset == 0) begin
      fail("the header written after the reset made no request");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    errors         = 0;
    next_id        = 0;
    cycle          = 0;
    arrive_percent = 40;
    grant_percent  = 60;
    return_percent = 4;
    drop_percent   = 2;
    eject_percent  = 15;
    run_cycles     = 6000;
    case (test_name)
      "random", "reset": ;
      "age": begin
        grant_percent  = 4;
        return_percent = 1;
        run_cycles     = 8000;
      end
      default:           fail({"unknown test ", test_name});
    endcase
    random_config();
    $display("ring %0d x %0d x %0d, node (%0d, %0d, %0d), datelines %0d %0d %0d", rc.ring[0],
             rc.ring[1], rc.ring[2], rc.here.x, rc.here.y, rc.here.z, rc.dateline[0],
             rc.dateline[1], rc.dateline[2]);

    for (int port = 0; port < NUM_LINKS; port++) outstanding[port] = 0;
    reset_probe = -1;
    out_busy    = '0;
    out_roomier = '0;
    clear_model();

    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic, away from the clock edge, then a header in the first cycle after it
    if (test_name == "reset") begin
      while (cycle < run_cycles / 2) @(posedge clk);
      #2;
      rst_n = 1'b0;
      clear_model();
      repeat (3) @(posedge clk);
      #2;
      rst_n = 1'b1;
      begin
        ck_bid_t                    next_bid;
        logic    [NUM_VCS-1:0][3:0] place;
        packet_t                    packet;
        cur_arrival         = new_packet();
        reset_probe         = cur_arrival;
        packet              = packets[cur_arrival];
        next_bid            = '0;
        next_bid.valid      = 1'b1;
        next_bid.len        = LEN_W'(packet.len);
        next_bid.route      = packet.route;
        place               = '0;
        place[packet.in_vc] = 4'b0001;
        arrive_bid          = next_bid;
        arrive_vc           = packet.in_vc;
        arrive_place        = place;
      end
    end

    while (cycle < run_cycles) @(posedge clk);
    while (queued() > 0 && cycle < run_cycles + int'(DRAIN_LIMIT)) @(posedge clk);
    if (queued() > 0) fail($sformatf("%0d packets never granted", queued()));
    report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
