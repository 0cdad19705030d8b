// Credit unit of an output feeding an input unit, with tagged packets and any legal grants.
module ck_ibuf_formal
  import ck_pkg::*;
#(
    parameter bit FLITS = 1'b1  // check the flits leaving, else the slots and counts
) (
    input logic                 clk,
    // UPSTREAM GRANT AND FLIT READS
    input logic                 src_take,
    input ck_vc_t               src_vc,
    input logic     [LEN_W-1:0] src_len,
    input ck_route_hdr_t        src_route,
    input logic                 src_read,
    // DOWNSTREAM GRANTS
    input logic                 grant_go,
    input ck_vc_t               grant_vc,
    input logic                 grant_second,
    input ck_port_e             grant_port,
    input ck_vc_t               grant_out_vc,
    input logic     [NUM_PORTS-1:0] accept,
    // WATCHED VC
    input ck_vc_t               watch_vc
);

  // Thirteen packet slots leave a shared pool of one beside the reservations, the smallest
  // buffer in which the pool, the reservations and the escape rule all take part.
  function automatic ck_cfg_t formal_cfg();
    ck_cfg_t cfg;
    cfg              = CK_CFG_DEFAULT;
    cfg.ibuf_credits = 13;
    return cfg;
  endfunction

  localparam ck_cfg_t CFG = formal_cfg();
  localparam int unsigned SLOTS = CFG.ibuf_credits;
  localparam int unsigned PKT_W = 3;  // packet number per VC, modulo 8
  localparam int unsigned TAG_LSB = 224;
  localparam int unsigned WALK = 3;  // longest VC list

  typedef logic [PKT_W-1:0] pkt_t;

  // Tag of every flit: input VC, packet number on that VC and flit index.
  typedef struct packed {
    ck_vc_t     vc;
    pkt_t       pkt;
    logic [3:0] index;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ROUTING CONFIGURATION
  ck_route_cfg_t route_cfg;

  always_comb begin
    route_cfg             = '0;
    route_cfg.adaptive_en = 1'b1;
    route_cfg.ring        = {RING_W'(2), RING_W'(2), RING_W'(2)};
  end

  // CREDIT UNIT OF THE OUTPUT
  ck_credit_state_t                                credit_state;
  ck_grant_t                                       take;
  logic             [NUM_VCS-1:0][CREDIT_CNT_W-1:0] link_credit;
  logic                                            link_valid;
  ck_flit_t                                        link_flit;

  ck_credit #(
      .CFG(CFG)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_valid   (take.valid),
      .take_vc      (take.out_vc),
      .credit       (link_credit),
      .restart      (1'b0),
      .restart_count('0),
      .load         (1'b0),
      .load_count   ('0),
      .state        (credit_state)
  );

  // UPSTREAM PACKETS
  // One packet at a time is granted to the output, only on a VC with a credit, and its flits
  // cross the link at most one a cycle, from the cycle after the grant.
  logic               src_active;
  ck_vc_t             src_packet_vc;
  logic [LEN_W-1:0]   src_packet_len;
  ck_route_hdr_t      src_packet_route;
  logic [3:0]         src_index;
  pkt_t [NUM_VCS-1:0] src_pkt;
  logic               src_fire;
  ck_flit_t           src_flit;

  always_comb begin
    assume (src_vc < ck_vc_t'(NUM_VCS));
    assume (src_len <= LEN_W'(MAX_PAYLOAD));
    take         = '0;
    take.valid   = src_take && !src_active;
    take.out_vc  = src_vc;
    take.in_vc   = src_vc;
    take.out_port = PORT_XP;
    if (take.valid) assume (credit_state.avail[src_vc]);
  end

  assign src_fire   = src_active && src_read;
  assign link_valid = src_fire;
  assign link_flit  = src_flit;

  always_comb begin
    tag_t            tag;
    ck_route_hdr_t   route;
    tag              = '{vc: src_packet_vc, pkt: src_pkt[src_packet_vc], index: src_index};
    route            = src_packet_route;
    route.len        = src_packet_len;
    src_flit         = '0;
    src_flit.head    = src_index == '0;
    src_flit.tail    = src_index == 4'(src_packet_len);
    src_flit.vc      = src_packet_vc;
    src_flit.data[TAG_LSB+:TAG_W] = tag;
    if (src_index == '0) src_flit.data[ROUTE_REGION_W-1:0] = route;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_active       <= 1'b0;
      src_packet_vc    <= '0;
      src_packet_len   <= '0;
      src_packet_route <= '0;
      src_index        <= '0;
      src_pkt          <= '0;
    end else begin
      if (take.valid) begin
        src_active       <= 1'b1;
        src_packet_vc    <= src_vc;
        src_packet_len   <= src_len;
        src_packet_route <= src_route;
        src_index        <= '0;
      end else if (src_fire) begin
        src_index <= src_index + 1'b1;
        if (src_flit.tail) begin
          src_active             <= 1'b0;
          src_pkt[src_packet_vc] <= src_pkt[src_packet_vc] + 1'b1;
        end
      end
    end
  end

  // INPUT UNIT
  logic                                          ibuf_empty;
  logic                                          free_valid;
  ck_vc_t                                        free_vc;
  logic             [NUM_VCS-1:0][OCC_W-1:0]     occupancy;
  ck_bid_t          [NUM_VCS-1:0][1:0]           bid;
  ck_bid_t                                       arrive_bid;
  ck_vc_t                                        arrive_vc;
  logic             [NUM_VCS-1:0][3:0]           arrive_place;
  logic                                          busy;
  logic                                          last;
  ck_grant_t                                     grant;
  logic                                          out_valid;
  ck_port_e                                      out_port;
  ck_flit_t                                      out_flit;

  ck_ibuf #(
      .CFG    (CFG),
      .IN_PORT(PORT_XM)
  ) u_ibuf (
      .clk         (clk),
      .free_clk    (clk),
      .clk_on      (1'b1),
      .rst_n       (rst_n),
      .route_cfg   (route_cfg),
      .clk_en      (1'b1),
      .empty       (ibuf_empty),
      .in_valid    (link_valid),
      .in_flit     (link_flit),
      .free_valid  (free_valid),
      .free_vc     (free_vc),
      .occupancy   (occupancy),
      .bid         (bid),
      .arrive_bid  (arrive_bid),
      .arrive_vc   (arrive_vc),
      .arrive_place(arrive_place),
      .busy        (busy),
      .last        (last),
      .grant       (grant),
      .accept      (accept),
      .out_valid   (out_valid),
      .out_port    (out_port),
      .out_flit    (out_flit)
  );

  // Every release is returned to the output unit in the same cycle, as one credit.
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      link_credit[vc] = CREDIT_CNT_W'(free_valid && free_vc == ck_vc_t'(vc));
    end
  end

  // DOWNSTREAM GRANTS
  // A grant names a bid that is there, at an input that is free or reads its tail, keeps the
  // class, and takes a second packet only to a port its head could not use. The VC granted in
  // the cycle before is left out, because its bids are updated one cycle late.
  ck_route_t head_route;

  assign head_route = bid[grant_vc][0].route;

  always_comb begin
    grant          = '0;
    grant.valid    = grant_go && (!busy || last);
    grant.in_vc    = grant_vc;
    grant.second   = grant_second;
    grant.out_port = grant_port;
    grant.out_vc   = grant_out_vc;
    if (grant.valid) begin
      assume (!(u_ibuf.taken_valid && u_ibuf.taken_vc == grant_vc));
      assume (grant_vc < ck_vc_t'(NUM_VCS));
      assume (grant_out_vc < ck_vc_t'(NUM_VCS));
      assume (bid[grant_vc][grant_second].valid);
      assume (ck_vc_class(grant_out_vc) == ck_vc_class(grant_vc));
      if (grant_second) begin
        assume (grant_port != head_route.dor_port);
        assume (!(ck_port_is_link(grant_port) && head_route.adapt_ports[grant_port[PORT_W-1:0]]));
      end
    end
  end

  // PACKETS IN FLIGHT TO THE INPUT
  logic [NUM_VCS-1:0][OCC_W-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        in_flight[vc] <= in_flight[vc] + OCC_W'(take.valid && take.out_vc == ck_vc_t'(vc))
            - OCC_W'(link_valid && link_flit.head && link_flit.vc == ck_vc_t'(vc));
      end
    end
  end

  // DEPARTURES
  // The watched VC, any one of them, keeps the number of its oldest packet still held and the
  // packets after it that have already left. A packet may leave only as the first or the second
  // one still held.
  pkt_t                  oldest;
  logic [(1<<PKT_W)-1:0] gone;  // by packet number
  logic                  watched;
  ck_vc_t                watch_hold;

  always_ff @(posedge clk) watch_hold <= watch_vc;

  always_comb begin
    assume (watch_vc < ck_vc_t'(NUM_VCS));
    if (rst_n) assume (watch_vc == watch_hold);
  end

  logic     out_open;
  tag_t     out_tag;
  tag_t     out_expect;

  // Grants whose header has not left yet, oldest first. A grant in the cycle of a tail read
  // can stand behind a packet whose header is still in the read stage.
  logic   [1:0] granted_valid;
  ck_vc_t [1:0] granted_vc;
  logic   [1:0] granted_second;
  logic         head_out;

  assign head_out = out_valid && out_flit.head;

  logic   [1:0] valid_next;
  ck_vc_t [1:0] vc_next;
  logic   [1:0] second_next;

  always_comb begin
    valid_next  = granted_valid;
    vc_next     = granted_vc;
    second_next = granted_second;
    if (head_out) begin
      valid_next  = {1'b0, valid_next[1]};
      vc_next     = {ck_vc_t'(0), vc_next[1]};
      second_next = {1'b0, second_next[1]};
    end
    if (grant.valid) begin
      if (!valid_next[0]) begin
        valid_next[0]  = 1'b1;
        vc_next[0]     = grant.in_vc;
        second_next[0] = grant.second;
      end else begin
        valid_next[1]  = 1'b1;
        vc_next[1]     = grant.in_vc;
        second_next[1] = grant.second;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_valid  <= '0;
      granted_vc     <= '0;
      granted_second <= '0;
    end else begin
      granted_valid  <= valid_next;
      granted_vc     <= vc_next;
      granted_second <= second_next;
    end
  end

  always_comb begin
    if (FLITS && rst_n && grant.valid) assert (!(granted_valid[1] && !head_out));
  end

  pkt_t                  next_oldest;
  logic [(1<<PKT_W)-1:0] next_gone;

  assign out_tag = out_flit.data[TAG_LSB+:TAG_W];
  assign watched = out_tag.vc == watch_vc;

  // The packet leaving is marked gone, and the oldest moves past every packet already gone.
  always_comb begin
    next_gone = gone;
    next_gone[out_tag.pkt] = 1'b1;
    next_oldest = oldest;
    for (int step = 0; step < (1 << PKT_W); step++) begin
      if (next_gone[next_oldest]) begin
        next_gone[next_oldest] = 1'b0;
        next_oldest = next_oldest + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest     <= '0;
      gone       <= '0;
      out_open   <= 1'b0;
      out_expect <= '0;
    end else begin
      if (out_valid) begin
        out_open   <= !out_flit.tail;
        out_expect <= '{vc: out_tag.vc, pkt: out_tag.pkt, index: out_tag.index + 1'b1};
        if (out_flit.head && watched) begin
          gone   <= next_gone;
          oldest <= next_oldest;
        end
      end
    end
  end

  // Packets of a VC held ahead of the one leaving, not counting those already gone.
  logic [PKT_W:0] ahead;
  pkt_t           distance;
  pkt_t           arrived_span;

  always_comb begin
    distance     = out_tag.pkt - oldest;
    arrived_span = src_pkt[watch_vc] - oldest;
    ahead        = '0;
    for (int step = 0; step < (1 << PKT_W); step++) begin
      if (pkt_t'(step) < distance && !gone[pkt_t'(oldest + pkt_t'(step))]) begin
        ahead = ahead + 1'b1;
      end
    end
  end

  // OUTPUT CHECKS
  // Flits of a packet leave together, in order and once, as the packet that was granted.
  always_comb begin
    if (FLITS && rst_n && out_valid) begin
      if (out_open) begin
        assert (!out_flit.head);
        assert (out_tag == out_expect);
      end else begin
        assert (out_flit.head);
        assert (out_tag.index == '0);
        assert (granted_valid[0]);
        assert (out_tag.vc == granted_vc[0]);
        if (watched) begin
          assert (!gone[out_tag.pkt]);
          assert (distance < arrived_span || (src_active && src_packet_vc == watch_vc
                                              && distance == arrived_span));
          assert (ahead == (granted_second[0] ? 1 : 0));
        end
      end
    end
  end

  // SLOT OWNERSHIP
  // Walk the free map, the slot being read and every VC list: each slot appears exactly once.
  // No VC holds more than its reservation and the pool, so a walk of three steps reaches every
  // list's end, and a longer list fails the length check below.
  logic [SLOTS-1:0] seen;
  logic             seen_twice;
  int unsigned      listed;

  always_comb begin
    logic [$clog2(SLOTS)-1:0] walk;
    seen       = u_ibuf.free_mask;
    seen_twice = 1'b0;
    listed     = 0;
    // A packet granted in the cycle before is read already and leaves its list only now.
    if (u_ibuf.jn_active && !u_ibuf.taken_valid) begin
      seen_twice           = seen[u_ibuf.jn_slot];
      seen[u_ibuf.jn_slot] = 1'b1;
      listed               = listed + 1;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      walk   = u_ibuf.vc_head[vc];
      listed = listed + 32'(u_ibuf.vc_count[vc]);
      for (int step = 0; step < WALK; step++) begin
        if (step < 32'(u_ibuf.vc_count[vc])) begin
          seen_twice = seen_twice || seen[walk];
          seen[walk] = 1'b1;
          walk       = u_ibuf.slot_next[walk];
        end
      end
    end
  end

  // COUNTS AND RESERVATIONS
  // The output unit's count of every VC is what the input holds plus what is on its way, the
  // free slots cover every reservation not yet used, and no VC holds more than its share.
  int unsigned unused_reserve;

  always_comb begin
    unused_reserve = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      int unsigned reserve;
      reserve = ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? CFG.esc_reserve : CFG.vc_reserve;
      if (32'(occupancy[vc]) < reserve) unused_reserve = unused_reserve + reserve - 32'(occupancy[vc]);
    end
  end

  always_comb begin
    if (!FLITS && rst_n) begin
      assert (!seen_twice);
      assert (seen == '1);
      assert (32'($countones(u_ibuf.free_mask)) >= unused_reserve);
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        assert (u_credit.count[vc] == occupancy[vc] + in_flight[vc]);
        assert (32'(u_ibuf.vc_count[vc]) <= WALK);
        if (ck_vc_kind(ck_vc_t'(vc)) == KIND_E) begin
          assert (32'(occupancy[vc]) <= CFG.esc_reserve);
        end
      end
      if (link_valid && link_flit.head) assert (u_ibuf.free_mask != '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (head_out && granted_second[0]);
      cover (occupancy[KIND_D0] == OCC_W'(2));
    end
  end

endmodule
