// Shared configuration, flit, header, link word and interface types of cusk-ICN.
package ck_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_ports;        // router ports, torus links first
    int unsigned num_links;        // torus links
    int unsigned num_vcs;          // VCs per port, both classes
    int unsigned max_payload;      // payload flits per packet
    int unsigned ibuf_flits;       // input buffer storage
    int unsigned ibuf_credits;     // packet slots per input
    int unsigned vc_reserve;       // reserved credits per VC
    int unsigned esc_reserve;      // reserved credits per escape VC
    int unsigned eject_credits;    // packets per class at each host output
    int unsigned out_fifo_depth;   // output register FIFO
    int unsigned replay_depth;     // link replay buffer words
    int unsigned tracker_entries;  // receive message tracker
    int unsigned send_conns;       // send connections
    int unsigned recv_conns;       // receive connections
    int unsigned max_window;       // outstanding messages per send connection
    int unsigned cmd_queues;       // host command queues
    int unsigned cmd_queue_depth;  // descriptors per queue
    int unsigned xfer_entries;     // sender transfer table
    int unsigned axi_max_reads;    // read bursts in flight
    int unsigned axi_max_writes;   // write bursts in flight
  } ck_cfg_t;

  localparam ck_cfg_t CK_CFG_DEFAULT = '{
      num_ports: 8,
      num_links: 6,
      num_vcs: 10,
      max_payload: 8,
      ibuf_flits: 192,
      ibuf_credits: 21,
      vc_reserve: 1,
      esc_reserve: 2,
      eject_credits: 4,
      out_fifo_depth: 4,
      replay_depth: 64,
      tracker_entries: 256,
      send_conns: 64,
      recv_conns: 64,
      max_window: 16,
      cmd_queues: 4,
      cmd_queue_depth: 8,
      xfer_entries: 64,
      axi_max_reads: 8,
      axi_max_writes: 8
  };

  // FIXED SIZES
  // These widths are fixed by the formats below and do not scale with ck_cfg_t.
  localparam int unsigned FLIT_W = 256;
  localparam int unsigned FLIT_BYTES = FLIT_W / 8;
  localparam int unsigned SIDE_W = 32;
  localparam int unsigned PHY_W = FLIT_W + SIDE_W;
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned NUM_LINKS = 6;
  localparam int unsigned NUM_HOSTS = 2;
  localparam int unsigned NUM_VCS = 10;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned VCS_PER_CLASS = 5;
  localparam int unsigned MAX_PAYLOAD = 8;
  localparam int unsigned MAX_PKT_FLITS = MAX_PAYLOAD + 1;
  localparam int unsigned COORD_W = 5;
  localparam int unsigned RING_W = 6;  // ring size 1 to 32
  localparam int unsigned PORT_W = 3;
  localparam int unsigned VC_W = 4;
  localparam int unsigned LEN_W = 4;  // payload flits 0 to 8
  localparam int unsigned PTYPE_W = 4;
  localparam int unsigned CONN_W = 6;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned MSG_SEQ_W = 16;
  localparam int unsigned TRACKER_W = 8;
  localparam int unsigned XFER_W = 8;
  localparam int unsigned OFFSET_W = 20;  // byte offset within a message
  localparam int unsigned MSG_LEN_W = 21;  // 1 byte to 1 MiB
  localparam int unsigned MAX_MSG_BYTES = 1 << 20;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned IMM_W = 32;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned LINK_SEQ_W = 8;
  localparam int unsigned CREDIT_CNT_W = 4;  // cumulative credit counter per VC
  localparam int unsigned OCC_W = 5;  // packets held per VC, 0 to 21
  localparam int unsigned ROUTE_REGION_W = 56;
  localparam int unsigned MSG_REGION_W = 136;
  localparam int unsigned LINK_REGION_W = 64;
  localparam int unsigned LINK_REGION_LSB = 192;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // RELEASE
  // Read back in the ID register. The block stays at 0.9 until its release is named.
  localparam logic [7:0] CK_RELEASE_MAJOR = 8'd0;
  localparam logic [7:0] CK_RELEASE_MINOR = 8'd9;

  // PORTS AND VCS
  typedef enum logic [PORT_W-1:0] {
    PORT_XP = 3'd0,
    PORT_XM = 3'd1,
    PORT_YP = 3'd2,
    PORT_YM = 3'd3,
    PORT_ZP = 3'd4,
    PORT_ZM = 3'd5,
    PORT_H0 = 3'd6,
    PORT_H1 = 3'd7
  } ck_port_e;

  typedef enum logic [2:0] {
    KIND_D0 = 3'd0,
    KIND_D1 = 3'd1,
    KIND_A0 = 3'd2,
    KIND_A1 = 3'd3,
    KIND_E  = 3'd4
  } ck_vc_kind_e;

  typedef enum logic {
    CLASS_REQ = 1'b0,
    CLASS_RSP = 1'b1
  } ck_class_e;

  typedef logic [VC_W-1:0] ck_vc_t;

  function automatic ck_vc_t ck_vc(input ck_class_e cls, input ck_vc_kind_e kind);
    return cls == CLASS_RSP ? ck_vc_t'(VCS_PER_CLASS + 32'(kind)) : ck_vc_t'(kind);
  endfunction

  function automatic ck_class_e ck_vc_class(input ck_vc_t vc);
    return vc >= ck_vc_t'(VCS_PER_CLASS) ? CLASS_RSP : CLASS_REQ;
  endfunction

  function automatic ck_vc_kind_e ck_vc_kind(input ck_vc_t vc);
    return vc >= ck_vc_t'(VCS_PER_CLASS) ? ck_vc_kind_e'(vc - ck_vc_t'(VCS_PER_CLASS))
                                         : ck_vc_kind_e'(vc[2:0]);
  endfunction

  function automatic logic ck_port_is_link(input ck_port_e port);
    return port < PORT_H0;
  endfunction

  // The port at the far end of a link, for example XP leads into the neighbour's XM.
  function automatic ck_port_e ck_port_opposite(input ck_port_e port);
    return ck_port_is_link(port) ? ck_port_e'({port[2:1], ~port[0]}) : port;
  endfunction

  // COORDINATES AND ROUTING CONFIGURATION
  typedef logic [COORD_W-1:0] ck_coord_t;

  typedef struct packed {
    ck_coord_t z;
    ck_coord_t y;
    ck_coord_t x;
  } ck_xyz_t;

  typedef struct packed {
    logic                    adaptive_en;  // adaptive class allowed above the eager threshold
    logic [2:0][RING_W-1:0]  ring;         // ring size per dimension, 1 to 32
    logic [2:0][COORD_W-1:0] dateline;     // link from D to D+1 mod k
    ck_xyz_t                 here;         // this node
  } ck_route_cfg_t;

  // PACKET TYPES
  // Bit 3 of the packet type is the message class.
  typedef enum logic [PTYPE_W-1:0] {
    PT_EAGER_FIRST = 4'h0,  // first packet of an eager message
    PT_EAGER_NEXT  = 4'h1,  // later packet of an eager message
    PT_RTS         = 4'h2,  // rendezvous request
    PT_DATA        = 4'h3,  // adaptive payload
    PT_CTS         = 4'h8,  // rendezvous answer
    PT_ACK         = 4'h9,  // message complete at the receiver
    PT_NACK        = 4'hA   // message refused at the receiver
  } ck_ptype_e;

  function automatic ck_class_e ck_ptype_class(input ck_ptype_e ptype);
    return ck_class_e'(ptype[3]);
  endfunction

  typedef enum logic [2:0] {
    ST_OK        = 3'd0,
    ST_BAD_CMD   = 3'd1,  // misaligned, oversized or disabled connection
    ST_READ_ERR  = 3'd2,  // AXI read error at the sender, payload poisoned
    ST_WRITE_ERR = 3'd3,  // AXI write error at the receiver
    ST_NACK      = 3'd4,  // no tracker entry at the receiver
    ST_TIMEOUT   = 3'd5,  // no answer within the message timeout
    ST_SEQ_GAP   = 3'd6   // an earlier message of the connection was lost
  } ck_status_e;

  // HEADER FLIT
  // Routing region, bits 55:0 of the header flit.
  typedef struct packed {
    logic [6:0]       rsvd;
    logic [5:0]       la_prod;   // productive link ports at the router entered
    ck_port_e         la_port;   // dimension-order output at the router entered
    logic [LEN_W-1:0] len;       // payload flits
    ck_ptype_e        ptype;
    logic             adaptive;  // routed on the adaptive class
    ck_xyz_t          src;
    logic             dst_host;  // 0 for H0, 1 for H1
    ck_xyz_t          dst;
  } ck_route_hdr_t;

  // Message union, bits 191:82 of the header flit.
  typedef struct packed {
    logic                 rsvd;
    logic [XFER_W-1:0]    xfer;   // sender transfer index, RTS only
    logic [IMM_W-1:0]     imm;
    logic [MSG_LEN_W-1:0] total;  // message bytes
    logic [ADDR_W-1:0]    addr;   // remote base address
  } ck_msg_first_t;

  typedef struct packed {
    logic [81:0]          rsvd;
    logic [TRACKER_W-1:0] tracker;  // DATA only
    logic [OFFSET_W-1:0]  offset;   // byte offset of the first payload byte
  } ck_msg_data_t;

  typedef struct packed {
    logic [93:0]          rsvd;
    logic [XFER_W-1:0]    xfer;
    logic [TRACKER_W-1:0] tracker;
  } ck_msg_cts_t;

  typedef struct packed {
    logic [106:0] rsvd;
    ck_status_e   status;
  } ck_msg_ack_t;

  typedef union packed {
    ck_msg_first_t first;  // EAGER_FIRST, RTS
    ck_msg_data_t  data;   // EAGER_NEXT, DATA
    ck_msg_cts_t   cts;    // CTS
    ck_msg_ack_t   ack;    // ACK, NACK
  } ck_msg_u;

  typedef struct packed {
    ck_msg_u              msg;
    logic [MSG_SEQ_W-1:0] seq;    // message sequence number of the connection
    logic [GEN_W-1:0]     gen;    // connection generation
    logic [CONN_W-1:0]    conn;   // connection at the packet's destination
    ck_route_hdr_t        route;
  } ck_hdr_t;

  // Link region, bits 255:192 of header flits and link-control words.
  typedef struct packed {
    logic [11:0]                          rsvd;
    logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit;  // cumulative packets freed per VC
    logic [LINK_SEQ_W-1:0]                ack;     // next expected sequence number
    ck_vc_t                               vc;      // VC of this packet on the link
  } ck_link_region_t;

  typedef struct packed {
    ck_link_region_t link;
    ck_hdr_t         hdr;
  } ck_hdr_flit_t;

  // FLIT INSIDE THE BLOCK
  typedef struct packed {
    logic              head;
    logic              tail;
    logic              poison;
    ck_vc_t            vc;
    logic [FLIT_W-1:0] data;
  } ck_flit_t;

  // LINK WORDS
  typedef enum logic [1:0] {
    WK_SEQ    = 2'd0,  // header or payload
    WK_POISON = 2'd1,  // header or payload, poisoned
    WK_CTRL   = 2'd2   // link control, not sequenced
  } ck_word_kind_e;

  typedef enum logic [3:0] {
    CTL_CARRIER   = 4'h0,  // ACK and credits only
    CTL_NAK       = 4'h1,  // arg is the next expected sequence number
    CTL_REPLAY    = 4'h2,  // arg is the first sequence number resent
    CTL_TRAIN     = 4'h3,
    CTL_LP_REQ    = 4'h4,
    CTL_LP_ACK    = 4'h5,
    CTL_LP_NAK    = 4'h6,
    CTL_LP_CANCEL = 4'h7   // arg is the number of the LP_REQ withdrawn
  } ck_ctl_e;

  typedef struct packed {
    ck_link_region_t               link;
    logic [128:0]                  rsvd;
    logic [NUM_VCS-1:0][OCC_W-1:0] occupancy;  // TRAIN, packets held per VC
    logic                          fresh;      // TRAIN, sender left reset
    logic [LINK_SEQ_W-1:0]         arg;
    ck_ctl_e                       ctl;
  } ck_ctl_word_t;

  typedef struct packed {
    logic [SIDE_W-1:0] side;
    logic [FLIT_W-1:0] data;
  } ck_phy_word_t;

  // CRC-32 of IEEE 802.3 (reflected, init and final XOR all ones) over 34 bytes: the 32 data
  // bytes, lowest first, then the kind, then the sequence number (zero for link-control words).
  // The kind goes before the sequence number because the other order lets one 3-bit error turn a
  // poisoned word into a control word.
  function automatic logic [31:0] ck_crc32_update(input logic [31:0] crc,
                                                  input logic [7:0] byte_in);
    logic [31:0] c;
    c = crc ^ {24'd0, byte_in};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return c;
  endfunction

  function automatic logic [31:0] ck_sideword(
      input logic [FLIT_W-1:0] data, input logic [LINK_SEQ_W-1:0] seq, input ck_word_kind_e kind);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < FLIT_BYTES; byte_index++) begin
      crc = ck_crc32_update(crc, data[8*byte_index+:8]);
    end
    crc = ck_crc32_update(crc, {6'd0, kind});
    crc = ck_crc32_update(crc, seq);
    return ~crc;
  endfunction

  // PHY INTERFACE
  typedef struct packed {
    logic         valid;
    ck_phy_word_t word;
    logic         lp_req;  // ask the PHY for low power
  } ck_phy_tx_t;

  typedef struct packed {
    logic         valid;
    ck_phy_word_t word;
    logic         lock;      // receiver locked, low means loss of sync
    logic         lp_ack;    // PHY is in low power
    logic         wake_det;  // partner signalled wake
  } ck_phy_rx_t;

  // LOOKAHEAD ROUTE FUNCTION
  typedef struct packed {
    logic [5:0] prod;  // productive link ports
    ck_port_e   port;  // dimension-order port, or the host port at the destination
  } ck_la_t;

  // Offset (dst - here) mod k, with both coordinates below k.
  function automatic logic [COORD_W-1:0] ck_ring_offset(input ck_coord_t here, input ck_coord_t dst,
                                                        input logic [RING_W-1:0] ring);
    logic [RING_W-1:0] diff;
    diff = {1'b0, dst} - {1'b0, here};
    if (dst < here) diff = diff + ring;
    return diff[COORD_W-1:0];
  endfunction

  // Route at the router with coordinates here: dimension order X, Y, Z, ties by parity of here.
  function automatic ck_la_t ck_route_la(input ck_route_cfg_t rc, input ck_xyz_t here,
                                         input ck_xyz_t dst, input logic dst_host);
    ck_la_t la;
    logic [2:0][COORD_W-1:0] here_c;
    logic [2:0][COORD_W-1:0] dst_c;
    logic found;
    here_c  = {here.z, here.y, here.x};
    dst_c   = {dst.z, dst.y, dst.x};
    la.prod = '0;
    la.port = dst_host ? PORT_H1 : PORT_H0;
    found   = 1'b0;
    for (int dim = 0; dim < 3; dim++) begin
      logic [COORD_W-1:0] offset;
      logic [RING_W:0] twice;
      logic plus;
      logic minus;
      offset = ck_ring_offset(here_c[dim], dst_c[dim], rc.ring[dim]);
      twice = {1'b0, offset, 1'b0};
      plus = offset != '0 && twice <= {1'b0, rc.ring[dim]};
      minus = offset != '0 && twice >= {1'b0, rc.ring[dim]};
      la.prod[2*dim] = plus;
      la.prod[2*dim+1] = minus;
      if (!found && (plus || minus)) begin
        found = 1'b1;
        if (plus && minus) la.port = ck_port_e'(2 * dim + 32'(here_c[dim][0]));
        else la.port = ck_port_e'(2 * dim + (minus ? 1 : 0));
      end
    end
    return la;
  endfunction

  // Coordinates of the neighbour reached through a link port.
  function automatic ck_xyz_t ck_neighbour(input ck_route_cfg_t rc, input ck_xyz_t here,
                                           input ck_port_e port);
    logic [2:0][COORD_W-1:0] c;
    logic [COORD_W-1:0] last;
    int dim;
    c   = {here.z, here.y, here.x};
    dim = 32'(port) >> 1;
    if (ck_port_is_link(port)) begin
      last = COORD_W'(rc.ring[dim] - 1'b1);
      if (!port[0]) c[dim] = c[dim] == last ? '0 : c[dim] + 1'b1;
      else c[dim] = c[dim] == '0 ? last : c[dim] - 1'b1;
    end
    return '{z: c[2], y: c[1], x: c[0]};
  endfunction

  // A + hop leaving D, or a - hop leaving D + 1 mod k, crosses the dateline.
  function automatic logic ck_crosses_dateline(input ck_route_cfg_t rc, input ck_xyz_t here,
                                               input ck_port_e port);
    logic [2:0][COORD_W-1:0] c;
    logic [COORD_W-1:0] d;
    logic [COORD_W-1:0] d_next;
    int dim;
    c = {here.z, here.y, here.x};
    dim = 32'(port) >> 1;
    if (!ck_port_is_link(port)) return 1'b0;
    d = rc.dateline[dim];
    d_next = d == COORD_W'(rc.ring[dim] - 1'b1) ? '0 : d + 1'b1;
    return port[0] ? c[dim] == d_next : c[dim] == d;
  endfunction

  // Host port of an ordered pair: parity of the sum of both nodes' coordinates.
  function automatic logic ck_pair_host(input ck_xyz_t a, input ck_xyz_t b);
    return ^{a.x[0], a.y[0], a.z[0], b.x[0], b.y[0], b.z[0]};
  endfunction

  // ROUTE RESULT
  // Candidates for one packet at one router, computed when its header is written.
  typedef struct packed {
    logic        eject;        // leaves at dor_port, a host port
    ck_port_e    dor_port;     // dimension-order output
    ck_vc_kind_e dor_kind;     // D0 or D1 for ordered, E on escape, D0 to eject
    logic        esc_enter;    // escape at dor_port needs two free credits, else one
    logic [5:0]  adapt_ports;  // productive ports for A0 and A1, zero unless adaptive
    ck_class_e   cls;
  } ck_route_t;

  // ROUTER INTERNAL
  // Each input VC offers its head packet and its second packet. The allocator may grant the
  // second only while the head is blocked on a busy output and the second is bound elsewhere.
  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] len;    // payload flits
    ck_route_t        route;
  } ck_bid_t;

  // At most one grant per input and one per output each cycle. A grant joins the input to the
  // output until the packet's tail has been read, and has consumed one credit of out_vc.
  typedef struct packed {
    logic     valid;
    ck_vc_t   in_vc;
    logic     second;
    ck_port_e out_port;
    ck_vc_t   out_vc;
  } ck_grant_t;

  // Downstream credit state of one output, registered.
  typedef struct packed {
    logic [NUM_VCS-1:0]          avail;     // a packet may be sent on the VC
    logic [NUM_CLASSES-1:0][1:0] esc_free;  // free escape credits per class, 0 to 2
  } ck_credit_state_t;

  // Output VC chosen for one bid by the VC allocator, valid only with a credit.
  typedef struct packed {
    logic     valid;
    logic     old;       // head has waited past the age limit
    ck_port_e out_port;
    ck_vc_t   out_vc;
    logic [LEN_W-1:0] len;  // payload flits
  } ck_vc_req_t;

  // NETWORK INTERFACE
  typedef enum logic [3:0] {OP_PUT = 4'h0} ck_opcode_e;

  typedef struct packed {
    logic [80:0]          rsvd;
    logic [IMM_W-1:0]     imm;
    logic [TAG_W-1:0]     tag;
    logic [MSG_LEN_W-1:0] length;       // bytes, 1 to 1 MiB
    logic [ADDR_W-1:0]    remote_addr;  // 32-byte aligned
    logic [ADDR_W-1:0]    local_addr;   // 32-byte aligned
    logic [CONN_W-1:0]    conn;         // send connection
    ck_opcode_e           opcode;
  } ck_cmd_desc_t;

  typedef struct packed {
    logic         valid;
    logic [1:0]   qid;    // command queue
    ck_cmd_desc_t desc;
  } ck_cmd_req_t;

  typedef struct packed {logic ready;} ck_cmd_rsp_t;

  typedef struct packed {
    logic [8:0]           rsvd;
    logic [IMM_W-1:0]     imm;     // receive completions
    logic [MSG_LEN_W-1:0] length;  // bytes of the message
    logic [TAG_W-1:0]     tag;     // send completions
    logic [MSG_SEQ_W-1:0] seq;
    logic [CONN_W-1:0]    conn;    // send or receive connection
    ck_status_e           status;
    logic                 recv;    // 1 for a receive completion
  } ck_cpl_t;

  typedef struct packed {
    logic    valid;
    ck_cpl_t cpl;
  } ck_cpl_req_t;

  typedef struct packed {logic ready;} ck_cpl_rsp_t;

  // Connection tables, written by software through the registers.
  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    logic [4:0]        window;       // 1 to 16 messages
    logic [CONN_W-1:0] remote_conn;
    ck_xyz_t           dst;
    logic              enable;
  } ck_sconn_t;

  typedef struct packed {
    logic [CONN_W-1:0] remote_conn;  // send connection at the source, named in responses
    logic [GEN_W-1:0]  gen;
    ck_xyz_t           src;
    logic              enable;
  } ck_rconn_t;

  // Response packet asked of the injection side by the ejection side.
  typedef struct packed {
    ck_ptype_e            ptype;    // CTS, ACK or NACK
    ck_xyz_t              dst;
    logic [CONN_W-1:0]    conn;     // send connection at dst
    logic [GEN_W-1:0]     gen;
    logic [MSG_SEQ_W-1:0] seq;
    ck_status_e           status;
    logic [TRACKER_W-1:0] tracker;
    logic [XFER_W-1:0]    xfer;
  } ck_resp_t;

  // CONFIGURATION FROM REGISTERS
  typedef struct packed {
    logic [MSG_LEN_W-1:0] eager_max;    // largest message sent eager
    logic [23:0]          msg_timeout;  // cycles, zero disables
  } ck_ni_cfg_t;

  // STATUS AND EVENTS
  typedef enum logic [1:0] {
    LINK_DOWN  = 2'd0,
    LINK_TRAIN = 2'd1,
    LINK_UP    = 2'd2,
    LINK_LOW   = 2'd3
  } ck_link_state_e;

  typedef struct packed {
    logic           partner_fresh;  // partner lost its state while this end kept its own
    ck_link_state_e state;
  } ck_link_status_t;

  // One-cycle pulses, counted by the registers.
  typedef struct packed {
    logic crc_error;      // word failed every expected sideword
    logic seq_error;      // sequenced word out of order
    logic replay;         // replay started
    logic retrain;        // bring-up after loss of sync
    logic lost_word;      // sequenced word dropped and not recovered
    logic partner_reset;  // partner left reset
    logic lost_packet;    // packet cut short or dropped by a partner reset
    logic flit_tx;        // sequenced word sent
  } ck_link_evt_t;

  // POWER
  typedef enum logic [1:0] {
    PWR_ON    = 2'd0,  // clocks running
    PWR_ENTRY = 2'd1,  // entry handshake with the partner
    PWR_LOW   = 2'd2,  // low power, port clocks may stop
    PWR_WAKE  = 2'd3   // PHY wake and retraining
  } ck_pwr_state_e;

  typedef struct packed {
    logic [15:0] idle;  // idle cycles before a port enters low power, zero disables
  } ck_pwr_cfg_t;

  // One-cycle pulses per router port, counted by the registers.
  typedef struct packed {
    logic entry;       // port entered low power
    logic wake;        // port started to wake
    logic wake_error;  // PHY entry or link return took too long
  } ck_pwr_evt_t;

  // Power control of one link, from ck_pwr.
  typedef struct packed {
    logic request;    // port idle for the programmed count
    logic wake;       // demand on the port, wake or refuse entry
    logic ram_sleep;  // replay buffer SRAM asleep
  } ck_link_pwr_ctl_t;

  // Power status of one link, to ck_pwr.
  typedef struct packed {
    ck_pwr_state_e state;
    logic          idle;        // replay acknowledged, no NAK due, no packet open
    logic          refused;     // entry refused or unanswered, one-cycle pulse
    logic          wake_error;  // one-cycle pulse
  } ck_link_pwr_t;

  typedef struct packed {
    logic escape_entry;  // packet granted an escape VC it was not on
    logic flit_out;      // flit left an output
    logic stall;         // head packet waiting with no grant
  } ck_router_evt_t;

  typedef struct packed {
    logic       cmd_error;     // command refused at acceptance
    logic [1:0] pkt_injected;  // headers sent to the host inputs, 0 to 2
    logic       read_error;    // AXI read beat with an error response
    logic       timeout;       // send message timed out
    logic       cts_drop;      // CTS matching no waiting transfer
  } ck_inject_evt_t;

  typedef struct packed {
    logic [1:0] pkt_ejected;   // packets taken from the host outputs this cycle, 0 to 2
    logic [1:0] drop_pkt;      // packets matching no state this cycle, 0 to 3
    logic       nack_sent;     // tracker full at allocation
    logic       write_error;   // AXI write response with an error
    logic       seq_gap;       // message sequence gap at a receive connection
    logic       timeout;       // receive message timed out
    logic       rts_received;  // RTS taken, allocated or refused
    logic       data_drop;     // DATA packet dropped, also counted as drop_pkt
  } ck_eject_evt_t;

  // AXI4 AND APB
  typedef struct packed {
    logic [7:0]        id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
  } ck_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } ck_axi_w_t;

  typedef struct packed {
    logic [7:0] id;
    logic [1:0] resp;
  } ck_axi_b_t;

  typedef struct packed {
    logic [7:0]            id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } ck_axi_r_t;

  typedef struct packed {
    ck_axi_ax_t aw;
    logic       aw_valid;
    ck_axi_w_t  w;
    logic       w_valid;
    logic       b_ready;
    ck_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } ck_axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    ck_axi_b_t b;
    logic      b_valid;
    logic      ar_ready;
    ck_axi_r_t r;
    logic      r_valid;
  } ck_axi_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } ck_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } ck_apb_rsp_t;

endpackage
