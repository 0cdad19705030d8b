// Allocators and output units driven by a behavioural input model and link sinks.
module ck_alloc_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_DEFAULT;
  localparam int unsigned POOL = 9;
  localparam int unsigned ESCAPE_CREDITS = 2;
  localparam int unsigned EJECT_CREDITS = 4;
  localparam int unsigned STARVATION_BOUND = 2221;  // cycles, the specification's bound
  localparam int unsigned WATCHDOG = 100_000;

  // PACKETS
  typedef struct {
    int        in_port;
    ck_vc_t    in_vc;
    int        len;
    ck_route_t route;
    int        arrive;     // first cycle the packet may bid
    int        granted;    // grant cycle, -1 before
    int        heads_out;
    int        flits_out;
    int        seq;        // arrival order within its input VC
  } packet_t;

  typedef struct {
    ck_vc_t vc;
    int     escape_used;  // escape credits in use before the take
  } take_t;

  packet_t packets[int];
  int vc_queue[NUM_PORTS][NUM_VCS][$];
  int vc_seq[NUM_PORTS][NUM_VCS];
  int last_seq[NUM_PORTS][NUM_VCS][NUM_PORTS];
  take_t take_queue[NUM_PORTS][$];
  int credit_due[NUM_PORTS][NUM_VCS][int];
  int in_use[NUM_PORTS][NUM_VCS];  // reference credit count per output VC
  ck_vc_t out_vc_of[int];
  logic packet_open[NUM_PORTS];
  int open_id[NUM_PORTS];
  int span_start[NUM_PORTS];
  int span_end[NUM_PORTS];
  int first_head_cycle;
  bit lost[int];  // credit never returns, partner was reset
  int restart_every;
  int load_every;
  int next_id;
  int cycle;
  int errors;
  int seed;
  string test_name;

  // SINK AND TRAFFIC SETTINGS
  int ready_percent;
  int credit_delay_min;
  int credit_delay_max;
  int flits_window[NUM_PORTS];
  int window_start;
  int window_end;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  ck_bid_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid;
  ck_bid_t [NUM_PORTS-1:0] arrive_bid;
  ck_vc_t [NUM_PORTS-1:0] arrive_vc;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][3:0] arrive_place;
  ck_credit_state_t [NUM_PORTS-1:0] credit_state;
  logic [NUM_PORTS-1:0] out_busy;
  ck_grant_t [NUM_PORTS-1:0] grant;
  ck_grant_t [NUM_PORTS-1:0] take;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] vc_req;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic [NUM_PORTS-1:0] stall;
  logic [NUM_PORTS-1:0] in_busy;
  logic [NUM_PORTS-1:0] in_last;
  logic [NUM_PORTS-1:0] accept;
  logic [NUM_PORTS-1:0] xbar_valid;
  ck_flit_t [NUM_PORTS-1:0] xbar_flit;
  logic [NUM_PORTS-1:0] out_valid;
  ck_flit_t [NUM_PORTS-1:0] out_flit;
  logic [NUM_PORTS-1:0] out_ready;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit;
  logic [NUM_PORTS-1:0] out_restart;
  logic [NUM_PORTS-1:0] out_load;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][OCC_W-1:0] out_load_count;
  logic [NUM_PORTS-1:0] escape_entry;
  logic [NUM_PORTS-1:0] flit_out;
  logic [NUM_PORTS-1:0] credit_spent;

  // INPUT MODEL STATE
  logic [NUM_PORTS-1:0] joined;
  int remaining[NUM_PORTS];
  ck_port_e join_out[NUM_PORTS];
  int join_id[NUM_PORTS];
  int join_flit[NUM_PORTS];

  assign in_busy = joined;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_spent
    assign credit_spent[port] = take[port].valid || out_load[port] || out_restart[port];
  end

  // A grant leaves the bids one cycle late, as in the input buffer.
  logic [NUM_PORTS-1:0] taking = '0;
  ck_vc_t taking_vc[NUM_PORTS];
  int taking_slot[NUM_PORTS];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_last[port] = joined[port] && remaining[port] == 1 && accept[join_out[port]];
    end
  end

  // UNITS UNDER TEST
  ck_vcalloc #(
      .CFG(CFG)
  ) u_vcalloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .bid         (bid),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .credit_state(credit_state),
      .out_busy    (out_busy),
      .credit_spent(credit_spent),
      .grant       (grant),
      .req         (vc_req),
      .head_ports  (head_ports),
      .stall       (stall)
  );

  ck_swalloc #(
      .CFG(CFG)
  ) u_swalloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (vc_req),
      .head_ports(head_ports),
      .in_busy   (in_busy),
      .in_last   (in_last),
      .out_enable('1),
      .grant     (grant),
      .take      (take),
      .out_busy  (out_busy)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    ck_obuf #(
        .CFG (CFG),
        .PORT(ck_port_e'(port))
    ) u_obuf (
        .clk             (clk),
        .rst_n           (rst_n),
        .take            (take[port]),
        .accept          (accept[port]),
        .in_valid        (xbar_valid[port]),
        .in_flit         (xbar_flit[port]),
        .out_valid       (out_valid[port]),
        .out_flit        (out_flit[port]),
        .out_ready       (out_ready[port]),
        .out_credit      (out_credit[port]),
        .out_restart     (out_restart[port]),
        .out_load        (out_load[port]),
        .out_load_count  (out_load_count[port]),
        .credit_state    (credit_state[port]),
        .holding         (),
        .evt_escape_entry(escape_entry[port]),
        .evt_flit_out    (flit_out[port])
    );
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // REFERENCE RULES
  function automatic bit is_link(int port);
    return port < int'(PORT_H0);
  endfunction

  function automatic int reserve_of(int port, int vc);
    if (!is_link(port)) return ck_vc_kind(ck_vc_t'(vc)) == KIND_D0 ? EJECT_CREDITS : 0;
    return ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? ESCAPE_CREDITS : 1;
  endfunction

  function automatic int pool_in_use(int port);
    int used = 0;
    if (!is_link(port)) return 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (ck_vc_kind(ck_vc_t'(vc)) != KIND_E && in_use[port][vc] > 1) used += in_use[port][vc] - 1;
    end
    return used;
  endfunction

  function automatic bit credit_ok(int port, int vc);
    if (in_use[port][vc] < reserve_of(port, vc)) return 1;
    if (!is_link(port) || ck_vc_kind(ck_vc_t'(vc)) == KIND_E) return 0;
    return pool_in_use(port) < POOL;
  endfunction

  // Legal output port and VC of a packet, from the routing rules.
  function automatic bit route_ok(packet_t packet, int port, ck_vc_t vc);
    ck_route_t route = packet.route;
    if (ck_vc_class(vc) != route.cls) return 0;
    if (route.eject) return port == int'(route.dor_port) && ck_vc_kind(vc) == KIND_D0;
    if (route.adapt_ports != '0) begin
      if (ck_vc_kind(vc) == KIND_E) return port == int'(route.dor_port);
      return is_link(
          port
      ) && route.adapt_ports[port] && (ck_vc_kind(
          vc
      ) == KIND_A0 || ck_vc_kind(
          vc
      ) == KIND_A1);
    end
    return port == int'(route.dor_port) && ck_vc_kind(vc) == route.dor_kind;
  endfunction

  function automatic bit enters_escape(packet_t packet);
    return packet.route.esc_enter || packet.route.adapt_ports != '0 ||
        ck_vc_kind(packet.in_vc) != KIND_E;
  endfunction

  // STIMULUS HELPERS
  function automatic int add_packet(int in_port, ck_vc_t in_vc, int len, ck_route_t route,
                                    int arrive);
    packet_t packet;
    packet.in_port   = in_port;
    packet.in_vc     = in_vc;
    packet.len       = len;
    packet.route     = route;
    packet.arrive    = arrive;
    packet.granted   = -1;
    packet.heads_out = 0;
    packet.flits_out = 0;
    packet.seq       = vc_seq[in_port][in_vc]++;
    packets[next_id] = packet;
    vc_queue[in_port][in_vc].push_back(next_id);
    return next_id++;
  endfunction

  function automatic ck_route_t ordered_route(ck_port_e port, ck_vc_kind_e kind, ck_class_e cls);
    ck_route_t route = '0;
    route.eject    = port >= PORT_H0;
    route.dor_port = port;
    route.dor_kind = port >= PORT_H0 ? KIND_D0 : kind;
    route.cls      = cls;
    return route;
  endfunction

  function automatic ck_route_t adaptive_route(logic [5:0] ports, ck_port_e dor_port,
                                               ck_class_e cls);
    ck_route_t route = '0;
    route.dor_port    = dor_port;
    route.dor_kind    = KIND_E;
    route.esc_enter   = 1'b1;
    route.adapt_ports = ports;
    route.cls         = cls;
    return route;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // A random packet for the mixed test, with its input VC chosen to fit its route.
  function automatic void random_packet(int in_port, int arrive, bit max_len);
    ck_class_e   cls;
    int          kind;
    int          out;
    ck_route_t   route;
    ck_vc_kind_e vc_kind;
    cls = ck_class_e'($urandom % 2);
    do out = random_range(0, NUM_PORTS - 1); while (out == in_port);
    kind = random_range(0, 3);
    if (out >= int'(PORT_H0)) begin
      route   = ordered_route(ck_port_e'(out), KIND_D0, cls);
      vc_kind = ck_vc_kind_e'(random_range(0, 4));
    end else if (kind == 0) begin
      route   = ordered_route(ck_port_e'(out), ck_vc_kind_e'(random_range(0, 1)), cls);
      vc_kind = ck_vc_kind_e'(random_range(0, 1));
    end else if (kind == 1) begin
      route           = ordered_route(ck_port_e'(out), KIND_E, cls);
      route.esc_enter = $urandom % 2;
      vc_kind         = KIND_E;
    end else begin
      logic [5:0] ports;
      ports = 6'(1 << out);
      if ($urandom % 2) ports[random_range(0, 5)] = 1'b1;
      route   = adaptive_route(ports, ck_port_e'(out), cls);
      vc_kind = ck_vc_kind_e'(random_range(2, 3));
    end
    void'(add_packet(
        in_port, ck_vc(cls, vc_kind), max_len ? MAX_PAYLOAD : random_range(0, 8), route, arrive
    ));
  endfunction

  // Packet of the throughput mix: one fixed output, class and kind uniform.
  function automatic void mix_packet(int in_port);
    ck_class_e   cls;
    int          out;
    ck_vc_kind_e vc_kind;
    ck_route_t   route;
    cls = ck_class_e'($urandom % 2);
    do out = random_range(0, NUM_PORTS - 1); while (out == in_port);
    vc_kind = is_link(in_port) ? ck_vc_kind_e'(random_range(0, 3)) :
        ck_vc_kind_e'(random_range(0, 2) == 0 ? 0 : random_range(2, 3));
    if (!is_link(out)) route = ordered_route(ck_port_e'(out), KIND_D0, cls);
    else if (vc_kind == KIND_A0 || vc_kind == KIND_A1) begin
      route = adaptive_route(6'(1 << out), ck_port_e'(out), cls);
    end else route = ordered_route(ck_port_e'(out), ck_vc_kind_e'(random_range(0, 1)), cls);
    void'(add_packet(in_port, ck_vc(cls, vc_kind), MAX_PAYLOAD, route, cycle));
  endfunction

  function automatic int queued(int in_port);
    int total = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) total += vc_queue[in_port][vc].size();
    return total;
  endfunction

  // BIDS FROM THE QUEUES
  function automatic void drive_bids();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int slot = 0; slot < 2; slot++) begin
          ck_bid_t value = '0;
          if (vc_queue[port][vc].size() > slot) begin
            packet_t packet = packets[vc_queue[port][vc][slot]];
            value.valid = packet.arrive <= cycle;
            value.len   = LEN_W'(packet.len);
            value.route = packet.route;
          end
          bid[port][vc][slot] <= value;
        end
      end
    end

    // One header per input may be announced in the cycle before its bid shows, as the input
    // buffer does, so its VC choice is ready with the bid. Others get theirs a cycle later.
    for (int port = 0; port < NUM_PORTS; port++) begin
      ck_bid_t                    next_bid;
      ck_vc_t                     next_vc;
      logic    [NUM_VCS-1:0][3:0] place;
      next_bid = '0;
      next_vc  = '0;
      place    = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        int shown;
        shown = 0;
        while (shown < vc_queue[port][vc].size()
               && packets[vc_queue[port][vc][shown]].arrive <= cycle)
        shown++;
        if (!next_bid.valid && shown <= 2 && shown < vc_queue[port][vc].size()
            && packets[vc_queue[port][vc][shown]].arrive == cycle + 1) begin
          packet_t packet = packets[vc_queue[port][vc][shown]];
          next_bid.valid = 1'b1;
          next_bid.len   = LEN_W'(packet.len);
          next_bid.route = packet.route;
          next_vc        = ck_vc_t'(vc);
          place[vc]      = {shown == 2, shown == 1, shown == 1, shown == 0};
        end
      end
      arrive_bid[port]   <= next_bid;
      arrive_vc[port]    <= next_vc;
      arrive_place[port] <= place;
    end
  endfunction

  function automatic ck_flit_t make_flit(int id, int index);
    ck_flit_t flit = '0;
    flit.head        = index == 0;
    flit.tail        = index == packets[id].len;
    flit.data[31:0]  = 32'(id);
    flit.data[63:32] = 32'(index);
    return flit;
  endfunction

  function automatic void schedule_credit(int port, int vc, int due);
    if (credit_due[port][vc].exists(due)) credit_due[port][vc][due]++;
    else credit_due[port][vc][due] = 1;
  endfunction

  // A partner reset now and then on a link output, and a reload of a few packets on an
  // empty VC, as after this side's own reset.
  function automatic void drive_restart_load();
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [NUM_VCS-1:0][OCC_W-1:0] counts;
      bit restart_now;
      bit load_now;
      counts      = '0;
      restart_now = restart_every != 0 && is_link(port) && $urandom % restart_every == 0;
      load_now    = load_every != 0 && is_link(port) && !restart_now && $urandom % load_every == 0;
      if (load_now) begin
        int vc;
        vc = random_range(0, NUM_VCS - 1);
        if (ck_vc_kind(ck_vc_t'(vc)) == KIND_E) begin
          if (in_use[port][vc] == 0) counts[vc] = OCC_W'(random_range(1, 2));
        end else if (pool_in_use(port) == 0 && in_use[port][vc] == 0) begin
          counts[vc] = OCC_W'(random_range(1, 3));
        end
      end
      out_restart[port]    <= restart_now;
      out_load[port]       <= load_now;
      out_load_count[port] <= counts;
    end
  endfunction

  task automatic fail(string message);
    errors++;
    $display("%0d: ERROR %s", cycle, message);
  endtask

  // CYCLE
  always @(posedge clk) begin
    if (rst_n) begin
      logic     [NUM_PORTS-1:0] next_xbar_valid;
      ck_flit_t [NUM_PORTS-1:0] next_xbar_flit;

      // Grants of the cycle before leave the queues
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (taking[port]) vc_queue[port][taking_vc[port]].delete(taking_slot[port]);
        taking[port] = 1'b0;
      end

      // Input reads and grants
      next_xbar_valid = '0;
      next_xbar_flit  = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit read;
        bit ends;
        read = joined[port] && accept[join_out[port]];
        ends = read && remaining[port] == 1;
        if (read) begin
          next_xbar_valid[join_out[port]] = 1'b1;
          next_xbar_flit[join_out[port]]  = make_flit(join_id[port], join_flit[port]);
          join_flit[port]++;
          remaining[port] <= remaining[port] - 1;
          if (ends) joined[port] <= 1'b0;
        end
        if (grant[port].valid) begin
          int id;
          if (joined[port] && !ends) fail($sformatf("grant to busy input %0d", port));
          if (vc_queue[port][grant[port].in_vc].size() <= int'(grant[port].second)) begin
            fail($sformatf("grant without a packet at input %0d", port));
          end else begin
            id = vc_queue[port][grant[port].in_vc][grant[port].second];
            taking[port]      = 1'b1;
            taking_vc[port]   = grant[port].in_vc;
            taking_slot[port] = int'(grant[port].second);
            packets[id].granted = cycle;
            joined[port]    <= 1'b1;
            remaining[port] <= packets[id].len + 1;
            join_out[port]  <= grant[port].out_port;
            join_id[port]   = id;
            join_flit[port] = 0;
            out_vc_of[id]   = grant[port].out_vc;
          end
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (next_xbar_valid[port])
          next_xbar_flit[port].vc = out_vc_of[next_xbar_flit[port].data[31:0]];
      end
      xbar_valid <= next_xbar_valid;
      xbar_flit  <= next_xbar_flit;

      // Takes against the reference credit count
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port].valid) begin
          take_t record;
          if (!credit_ok(port, take[port].out_vc)) begin
            fail($sformatf("take without credit at output %0d VC %0d", port, take[port].out_vc));
          end
          record.vc          = take[port].out_vc;
          record.escape_used = in_use[port][take[port].out_vc];
          take_queue[port].push_back(record);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port].valid) in_use[port][take[port].out_vc]++;
        for (int vc = 0; vc < NUM_VCS; vc++) in_use[port][vc] -= int'(out_credit[port][vc]);
      end

      // Sinks
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_valid[port] && out_ready[port]) begin
          int id;
          int index;
          id    = int'(out_flit[port].data[31:0]);
          index = int'(out_flit[port].data[63:32]);
          if (!packets.exists(id)) begin
            fail($sformatf("unknown packet at output %0d", port));
          end else begin
            if (cycle >= window_start && cycle < window_end) flits_window[port]++;
            if (out_flit[port].head != (index == 0) || out_flit[port].tail != (index == packets[id].len)) begin
              fail($sformatf("head or tail wrong on packet %0d flit %0d", id, index));
            end
            if (index != packets[id].flits_out) begin
              fail($sformatf("packet %0d flit %0d out of order", id, index));
            end
            if (packet_open[port] != (index != 0) || (index != 0 && open_id[port] != id)) begin
              fail($sformatf("packet %0d interleaved at output %0d", id, port));
            end
            packets[id].flits_out++;
            if (out_flit[port].head) begin
              take_t record;
              packets[id].heads_out++;
              if (packets[id].heads_out > 1) fail($sformatf("packet %0d delivered twice", id));
              if (take_queue[port].size() == 0) begin
                fail($sformatf("packet %0d out at %0d without a take", id, port));
              end else begin
                record = take_queue[port].pop_front();
                if (record.vc != out_flit[port].vc)
                  fail($sformatf("packet %0d VC differs from its take", id));
                if (ck_vc_kind(
                        record.vc
                    ) == KIND_E && enters_escape(
                        packets[id]
                    ) && record.escape_used != 0) begin
                  fail($sformatf("packet %0d entered escape without two credits", id));
                end
              end
              if (!route_ok(packets[id], port, out_flit[port].vc)) begin
                fail($sformatf(
                     "packet %0d illegal at output %0d VC %0d", id, port, out_flit[port].vc));
              end
              if (ck_vc_kind(packets[id].in_vc) inside {KIND_D0, KIND_D1, KIND_E}) begin
                if (packets[id].seq < last_seq[packets[id].in_port][packets[id].in_vc][port]) begin
                  fail($sformatf("packet %0d passed an earlier packet of its VC", id));
                end
                last_seq[packets[id].in_port][packets[id].in_vc][port] = packets[id].seq;
              end
              packet_open[port] = 1'b1;
              open_id[port]     = id;
            end
            if (out_flit[port].tail) begin
              packet_open[port] = 1'b0;
              if (!lost.exists(id)) begin
                schedule_credit(port, out_flit[port].vc, cycle + random_range(
                                credit_delay_min, credit_delay_max));
              end
            end
          end
        end
      end

      // Partner reset and reload
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_restart[port]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            in_use[port][vc] = 0;
            credit_due[port][vc].delete();
          end
          foreach (take_queue[port][index]) in_use[port][take_queue[port][index].vc]++;
          if (packet_open[port]) lost[open_id[port]] = 1'b1;
        end
        if (out_load[port]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            for (int count = 0; count < int'(out_load_count[port][vc]); count++) begin
              schedule_credit(port, vc, cycle + random_range(credit_delay_min, credit_delay_max));
            end
            in_use[port][vc] += int'(out_load_count[port][vc]);
          end
        end
      end
      drive_restart_load();

      // Credit returns and readiness for the next cycle
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          int count;
          count = 0;
          if (credit_due[port][vc].exists(cycle + 1)) begin
            count = credit_due[port][vc][cycle+1];
            credit_due[port][vc].delete(cycle + 1);
          end
          out_credit[port][vc] <= CREDIT_CNT_W'(count);
        end
        out_ready[port] <= random_range(1, 100) <= ready_percent;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (in_use[port][vc] < 0)
            fail($sformatf("credit returned twice at %0d VC %0d", port, vc));
        end
      end

      cycle++;
      drive_bids();
      if (cycle > WATCHDOG) begin
        $display("%0d: ERROR watchdog", cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  // TESTS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_delivered();
    foreach (packets[id]) if (packets[id].flits_out != packets[id].len + 1) return 0;
    return 1;
  endfunction

  task automatic drain(int limit);
    int start = cycle;
    while (!all_delivered() && cycle - start < limit) @(posedge clk);
    if (!all_delivered()) fail("packets not delivered");
  endtask

  // Once every credit is back, each output offers its full reservation again.
  task automatic check_credits_home();
    repeat (60) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [NUM_VCS-1:0] expect_avail;
      logic [        1:0] expect_escape;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        expect_avail[vc] = reserve_of(port, vc) > 0;
        if (in_use[port][vc] != 0)
          fail($sformatf("credits missing at output %0d VC %0d", port, vc));
      end
      expect_escape = is_link(port) ? 2'(ESCAPE_CREDITS) : 2'd0;
      if (credit_state[port].avail != expect_avail
          || credit_state[port].esc_free[0] != expect_escape
          || credit_state[port].esc_free[1] != expect_escape) begin
        fail($sformatf("output %0d credit state %h after all returns", port, credit_state[port]));
      end
    end
  endtask

  // Input 1 streams to P and holds one packet W for Q, input 2 streams to Q, with the
  // packet phases four cycles apart. Plain back-to-back joins would never serve W.
  task automatic test_starvation();
    localparam ck_port_e P = PORT_XP;
    localparam ck_port_e Q = PORT_YP;
    int w_id;
    int wait_cycles_w;
    for (int index = 0; index < 120; index++) begin
      void'(add_packet(
          2, ck_vc(CLASS_REQ, KIND_D0), MAX_PAYLOAD, ordered_route(Q, KIND_D0, CLASS_REQ), 0
      ));
      void'(add_packet(
          1, ck_vc(CLASS_REQ, KIND_D0), MAX_PAYLOAD, ordered_route(P, KIND_D0, CLASS_REQ), 4
      ));
    end
    w_id = add_packet(1, ck_vc(CLASS_RSP, KIND_D0), MAX_PAYLOAD,
                      ordered_route(Q, KIND_D0, CLASS_RSP), 6);
    drain(5000);
    wait_cycles_w = packets[w_id].granted - packets[w_id].arrive;
    $display("W waited %0d cycles for its grant (bound %0d)", wait_cycles_w, STARVATION_BOUND);
    if (packets[w_id].granted < 0 || wait_cycles_w > STARVATION_BOUND) fail("W starved");
  endtask

  // Two inputs to one output, and one input to two outputs: no idle cycle between packets.
  task automatic test_back_to_back();
    localparam int FIRST_BID = 2;  // after a cycle in which the headers are announced
    ck_route_t to_zp_d0;
    ck_route_t to_zp_d1;
    ck_route_t to_xp;
    ck_route_t to_h1;
    to_zp_d0 = ordered_route(PORT_ZP, KIND_D0, CLASS_REQ);
    to_zp_d1 = ordered_route(PORT_ZP, KIND_D1, CLASS_REQ);
    to_xp    = adaptive_route(6'b000001, PORT_XP, CLASS_REQ);
    to_h1    = ordered_route(PORT_H1, KIND_D0, CLASS_RSP);
    for (int index = 0; index < 4; index++) begin
      void'(add_packet(0, ck_vc(CLASS_REQ, KIND_D0), MAX_PAYLOAD, to_zp_d0, FIRST_BID));
      void'(add_packet(3, ck_vc(CLASS_REQ, KIND_D1), MAX_PAYLOAD, to_zp_d1, FIRST_BID));
    end
    for (int index = 0; index < 4; index++) begin
      void'(add_packet(2, ck_vc(CLASS_REQ, KIND_A0), index % 3, to_xp, FIRST_BID));
      void'(add_packet(2, ck_vc(CLASS_RSP, KIND_D0), 2, to_h1, FIRST_BID));
    end
    window_start = 0;
    window_end   = 1000;
    drain(1000);
    // Output ZP carries 8 packets of 9 flits without a gap.
    if (span_end[PORT_ZP] - span_start[PORT_ZP] + 1 != 72) begin
      fail($sformatf(
           "output ZP idle between packets, span %0d for 72 flits",
           span_end[PORT_ZP] - span_start[PORT_ZP] + 1
           ));
    end
    // Bid, read and crossbar cycles come before the output register.
    if (first_head_cycle - FIRST_BID > 3) begin
      fail($sformatf("first header out %0d cycles after its bid", first_head_cycle - FIRST_BID));
    end
  endtask

  task automatic test_random(int count);
    ready_percent    = 70;
    credit_delay_min = 1;
    credit_delay_max = 40;
    for (int index = 0; index < count; index++) begin
      random_packet(random_range(0, NUM_PORTS - 1), index / 2, 1'b0);
    end
    drain(60000);
  endtask

  task automatic test_restart_load(int count);
    restart_every = 400;
    load_every    = 300;
    test_random(count);
    restart_every = 0;
    load_every    = 0;
    drain(2000);
  endtask

  task automatic test_throughput();
    credit_delay_min = 20;
    credit_delay_max = 40;
    window_start     = 2000;
    window_end       = 12000;
    while (cycle < window_end) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        while (queued(port) < CFG.ibuf_credits) mix_packet(port);
      end
      @(posedge clk);
    end
  endtask

  // Output span of the directed test
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_valid[port] && out_ready[port]) begin
          if (span_start[port] < 0) span_start[port] = cycle;
          span_end[port] = cycle;
          if (first_head_cycle < 0) first_head_cycle = cycle;
        end
      end
    end
  end

  initial begin
    int min_flits;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    errors           = 0;
    next_id          = 0;
    cycle            = 0;
    ready_percent    = 100;
    credit_delay_min = 8;
    credit_delay_max = 8;
    window_start     = 0;
    window_end       = 0;
    first_head_cycle = -1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      span_start[port]   = -1;
      span_end[port]     = -1;
      flits_window[port] = 0;
      packet_open[port]  = 1'b0;
      joined[port]       = 1'b0;
      remaining[port]    = 0;
      join_out[port]     = PORT_XP;
      out_ready[port]    = 1'b1;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        in_use[port][vc] = 0;
        vc_seq[port][vc] = 0;
        for (int out = 0; out < NUM_PORTS; out++) last_seq[port][vc][out] = -1;
      end
    end
    restart_every  = 0;
    load_every     = 0;
    out_restart    = '0;
    out_load       = '0;
    out_load_count = '0;
    bid            = '0;
    arrive_bid     = '0;
    arrive_vc      = '0;
    arrive_place   = '0;
    out_credit     = '0;
    xbar_valid     = '0;
    xbar_flit      = '0;

    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n          = 1'b1;
    #1;
    rst_n          = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "starvation":   test_starvation();
      "back_to_back": test_back_to_back();
      "random":       test_random(3000);
      "throughput":   test_throughput();
      "restart_load": test_restart_load(3000);
      default:        fail({"unknown test ", test_name});
    endcase
    if (test_name != "throughput") check_credits_home();

    if (window_end > window_start) begin
      min_flits = window_end - window_start;
      for (int port = 0; port < NUM_PORTS; port++) begin
        $display("output %0d: %0d %% of cycles carried a flit", port,
                 100 * flits_window[port] / (window_end - window_start));
        if (flits_window[port] < min_flits) min_flits = flits_window[port];
      end
      $display("minimum output load %0d %%", 100 * min_flits / (window_end - window_start));
      if (test_name == "throughput" && 100 * min_flits < 85 * (window_end - window_start)) begin
        fail("an output below 85 %");
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
