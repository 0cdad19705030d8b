// APB registers: configuration, connection tables, status, counters and interrupt.
module ck_csr
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type apb_req_t = ck_apb_req_t,
    parameter type apb_rsp_t = ck_apb_rsp_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // APB
    input  apb_req_t                             apb_req,
    output apb_rsp_t                             apb_rsp,
    // CONFIGURATION
    output ck_route_cfg_t                        route_cfg,
    output ck_ni_cfg_t                           ni_cfg,
    output logic            [     NUM_LINKS-1:0] link_enable,
    input  ck_link_status_t [     NUM_LINKS-1:0] link_status,
    output ck_sconn_t       [CFG.send_conns-1:0] sconn,
    output logic                                 sconn_reset,
    output logic            [        CONN_W-1:0] sconn_reset_idx,
    output ck_rconn_t       [CFG.recv_conns-1:0] rconn,
    output logic                                 rconn_reset,
    output logic            [        CONN_W-1:0] rconn_reset_idx,
    output logic                                 cfg_written,      // first cycle of a new value
    // EVENTS
    input  ck_link_evt_t    [     NUM_LINKS-1:0] link_evt,
    input  ck_router_evt_t  [     NUM_PORTS-1:0] router_evt,
    input  ck_inject_evt_t                       inject_evt,
    input  ck_eject_evt_t                        eject_evt,
    // POWER
    output ck_pwr_cfg_t                          pwr_cfg,
    input  ck_pwr_state_e   [     NUM_PORTS-1:0] pwr_state,
    input  ck_pwr_evt_t     [     NUM_PORTS-1:0] pwr_evt,
    output logic                                 irq
);

  // ADDRESS MAP
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam addr_t ADDR_ID = 16'h000;
  localparam addr_t ADDR_NODE = 16'h004;
  localparam addr_t ADDR_RING = 16'h008;
  localparam addr_t ADDR_DATELINE = 16'h00C;
  localparam addr_t ADDR_MODE = 16'h010;
  localparam addr_t ADDR_EAGER_MAX = 16'h014;
  localparam addr_t ADDR_MSG_TIMEOUT = 16'h018;
  localparam addr_t ADDR_LINK_ENABLE = 16'h01C;
  localparam addr_t ADDR_LINK_STATUS = 16'h020;
  localparam addr_t ADDR_IRQ_STATUS = 16'h024;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h028;
  localparam addr_t ADDR_SCONN_RESET = 16'h030;
  localparam addr_t ADDR_RCONN_RESET = 16'h034;
  localparam addr_t ADDR_PWR_IDLE = 16'h040;
  localparam addr_t ADDR_PWR_STATUS = 16'h044;
  localparam addr_t ADDR_SCONN = 16'h100;
  localparam addr_t ADDR_RCONN = 16'h300;
  localparam addr_t ADDR_LINK_CNT = 16'h800;
  localparam addr_t ADDR_PORT_CNT = 16'hA00;
  localparam addr_t ADDR_NI_CNT = 16'hB00;
  localparam addr_t ADDR_PWR_CNT = 16'hC00;

  localparam word_t ID_VALUE = 32'h434B_0100;
  localparam logic [MSG_LEN_W-1:0] EAGER_MAX_RESET = MSG_LEN_W'(4096);

  localparam int unsigned LINK_CNTS = 8;
  localparam int unsigned PORT_CNTS = 3;
  localparam int unsigned NI_CNTS = 13;
  localparam int unsigned PWR_CNTS = 3;
  localparam int unsigned IRQ_SOURCES = 13;
  localparam int unsigned MAX_WINDOW = 16;
  localparam int unsigned MAX_RING = 32;

  typedef enum logic [3:0] {
    IRQ_PARTNER_RESET = 4'd0,
    IRQ_LOST_PACKET   = 4'd1,
    IRQ_RETRAIN       = 4'd2,
    IRQ_LOST_WORD     = 4'd3,
    IRQ_CMD_ERROR     = 4'd4,
    IRQ_READ_ERROR    = 4'd5,
    IRQ_TX_TIMEOUT    = 4'd6,
    IRQ_DROP_PKT      = 4'd7,
    IRQ_NACK_SENT     = 4'd8,
    IRQ_WRITE_ERROR   = 4'd9,
    IRQ_SEQ_GAP       = 4'd10,
    IRQ_RX_TIMEOUT    = 4'd11,
    IRQ_WAKE_ERROR    = 4'd12
  } irq_bit_e;

  // Byte lanes of a write merged into the old register image.
  function automatic word_t merge(input word_t old, input word_t data, input logic [3:0] strb);
    word_t result;
    result = old;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) result[8*byte_index+:8] = data[8*byte_index+:8];
    end
    return result;
  endfunction

  function automatic word_t pack_xyz(input ck_xyz_t xyz);
    return {11'd0, xyz.z, 3'd0, xyz.y, 3'd0, xyz.x};
  endfunction

  // APB ACCESS
  // PREADY rises one cycle after the reset release, and read data and the error flag are
  // registered from the cycle before the access phase, so the slave has no wait states.
  logic ready_q;
  logic access;
  logic write_en;
  logic [3:0] write_strb;
  addr_t addr;
  word_t wdata;
  word_t read_word;
  logic read_hit;
  word_t rdata_q;
  logic error_q;

  logic unused_prot;

  assign unused_prot = ^apb_req.pprot;
  assign addr        = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata       = apb_req.pwdata;
  assign access      = apb_req.psel && apb_req.penable && ready_q;
  assign write_en    = access && apb_req.pwrite && !error_q;
  assign write_strb  = write_en ? apb_req.pstrb : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (apb_req.psel && !access) begin
        rdata_q <= read_hit && !apb_req.pwrite ? read_word : '0;
        error_q <= !read_hit;
      end
    end
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = ready_q;
    apb_rsp.prdata  = access ? rdata_q : '0;
    apb_rsp.pslverr = access && error_q;
  end

  // DECODE
  logic sel_node;
  logic sel_ring;
  logic sel_dateline;
  logic sel_mode;
  logic sel_eager_max;
  logic sel_msg_timeout;
  logic sel_link_enable;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_sconn_reset;
  logic sel_rconn_reset;
  logic sel_pwr_idle;
  logic sconn_hit;
  logic rconn_hit;
  logic link_cnt_hit;
  logic port_cnt_hit;
  logic ni_cnt_hit;
  logic pwr_cnt_hit;
  addr_t sconn_offset;
  addr_t rconn_offset;
  addr_t link_offset;
  addr_t port_offset;
  addr_t ni_offset;
  addr_t pwr_offset;
  logic [CONN_W-1:0] sconn_index;
  logic [CONN_W-1:0] rconn_index;
  logic [2:0] link_index;
  logic [2:0] link_cnt_index;
  logic [2:0] port_index;
  logic [1:0] port_cnt_index;
  logic [3:0] ni_cnt_index;
  logic [2:0] pwr_index;
  logic [1:0] pwr_cnt_index;

  assign sel_node = addr == ADDR_NODE;
  assign sel_ring = addr == ADDR_RING;
  assign sel_dateline = addr == ADDR_DATELINE;
  assign sel_mode = addr == ADDR_MODE;
  assign sel_eager_max = addr == ADDR_EAGER_MAX;
  assign sel_msg_timeout = addr == ADDR_MSG_TIMEOUT;
  assign sel_link_enable = addr == ADDR_LINK_ENABLE;
  assign sel_irq_status = addr == ADDR_IRQ_STATUS;
  assign sel_irq_enable = addr == ADDR_IRQ_ENABLE;
  assign sel_sconn_reset = addr == ADDR_SCONN_RESET;
  assign sel_rconn_reset = addr == ADDR_RCONN_RESET;
  assign sel_pwr_idle = addr == ADDR_PWR_IDLE;

  assign sconn_offset = addr - ADDR_SCONN;
  assign rconn_offset = addr - ADDR_RCONN;
  assign link_offset = addr - ADDR_LINK_CNT;
  assign port_offset = addr - ADDR_PORT_CNT;
  assign ni_offset = addr - ADDR_NI_CNT;
  assign pwr_offset = addr - ADDR_PWR_CNT;

  assign sconn_hit = addr >= ADDR_SCONN && sconn_offset < addr_t'(8 * CFG.send_conns);
  assign rconn_hit = addr >= ADDR_RCONN && rconn_offset < addr_t'(8 * CFG.recv_conns);
  assign link_cnt_hit = addr >= ADDR_LINK_CNT && link_offset < addr_t'(32 * NUM_LINKS);
  assign port_cnt_hit = addr >= ADDR_PORT_CNT && port_offset < addr_t'(16 * NUM_PORTS)
      && port_offset[3:2] < 2'(PORT_CNTS);
  assign ni_cnt_hit = addr >= ADDR_NI_CNT && ni_offset < addr_t'(4 * NI_CNTS);
  assign pwr_cnt_hit = addr >= ADDR_PWR_CNT && pwr_offset < addr_t'(16 * NUM_PORTS)
      && pwr_offset[3:2] < 2'(PWR_CNTS);

  assign sconn_index = sconn_offset[CONN_W+2:3];
  assign rconn_index = rconn_offset[CONN_W+2:3];
  assign link_index = link_offset[7:5];
  assign link_cnt_index = link_offset[4:2];
  assign port_index = port_offset[6:4];
  assign port_cnt_index = port_offset[3:2];
  assign ni_cnt_index = ni_offset[5:2];
  assign pwr_index = pwr_offset[6:4];
  assign pwr_cnt_index = pwr_offset[3:2];

  // CLOCK GATES
  // Connection tables and counters stay on for the whole idle time, so their clocks run only in
  // a cycle that writes them or brings an event.
  logic sconn_clk;
  logic rconn_clk;
  logic link_cnt_clk;
  logic port_cnt_clk;
  logic ni_cnt_clk;
  logic pwr_cnt_clk;
  logic sconn_clk_en;
  logic rconn_clk_en;
  logic link_cnt_clk_en;
  logic port_cnt_clk_en;
  logic ni_cnt_clk_en;
  logic pwr_cnt_clk_en;
  logic any_write;

  assign any_write = write_strb != '0;
  assign sconn_clk_en = sconn_hit && any_write;
  assign rconn_clk_en = rconn_hit && any_write;

  ck_clock_gate u_sconn_gate (
      .clk        (clk),
      .enable     (sconn_clk_en),
      .test_enable(1'b0),
      .gated_clk  (sconn_clk)
  );

  ck_clock_gate u_rconn_gate (
      .clk        (clk),
      .enable     (rconn_clk_en),
      .test_enable(1'b0),
      .gated_clk  (rconn_clk)
  );

  ck_clock_gate u_link_cnt_gate (
      .clk        (clk),
      .enable     (link_cnt_clk_en),
      .test_enable(1'b0),
      .gated_clk  (link_cnt_clk)
  );

  ck_clock_gate u_port_cnt_gate (
      .clk        (clk),
      .enable     (port_cnt_clk_en),
      .test_enable(1'b0),
      .gated_clk  (port_cnt_clk)
  );

  ck_clock_gate u_ni_cnt_gate (
      .clk        (clk),
      .enable     (ni_cnt_clk_en),
      .test_enable(1'b0),
      .gated_clk  (ni_cnt_clk)
  );

  ck_clock_gate u_pwr_cnt_gate (
      .clk        (clk),
      .enable     (pwr_cnt_clk_en),
      .test_enable(1'b0),
      .gated_clk  (pwr_cnt_clk)
  );

  // CONFIGURATION REGISTERS
  ck_xyz_t here_q;
  logic [2:0][RING_W-1:0] ring_q;
  logic [2:0][COORD_W-1:0] dateline_q;
  logic adaptive_q;
  logic [MSG_LEN_W-1:0] eager_max_q;
  logic [23:0] msg_timeout_q;
  logic [NUM_LINKS-1:0] link_enable_q;
  logic [15:0] pwr_idle_q;
  logic [IRQ_SOURCES-1:0] irq_status_q;
  logic [IRQ_SOURCES-1:0] irq_enable_q;

  word_t node_word;
  word_t ring_word;
  word_t dateline_word;
  word_t node_merged;
  logic unused_node_bits;
  word_t ring_merged;
  word_t dateline_merged;

  assign node_word = pack_xyz(here_q);
  assign ring_word = {10'd0, ring_q[2], 2'd0, ring_q[1], 2'd0, ring_q[0]};
  assign dateline_word = {11'd0, dateline_q[2], 3'd0, dateline_q[1], 3'd0, dateline_q[0]};
  assign node_merged = merge(node_word, wdata, write_strb);
  assign unused_node_bits = ^{node_merged[31:21], node_merged[15:13], node_merged[7:5]};
  assign ring_merged = merge(ring_word, wdata, write_strb);
  assign dateline_merged = merge(dateline_word, wdata, write_strb);

  // A ring size outside 1 to 32 is ignored, so the route function never sees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      here_q        <= '0;
      ring_q        <= {3{RING_W'(1)}};
      dateline_q    <= '0;
      adaptive_q    <= 1'b0;
      eager_max_q   <= EAGER_MAX_RESET;
      msg_timeout_q <= '0;
      link_enable_q <= '0;
      pwr_idle_q    <= '0;
      irq_enable_q  <= '0;
    end else begin
      if (sel_node) begin
        here_q.x <= node_merged[4:0];
        here_q.y <= node_merged[12:8];
        here_q.z <= node_merged[20:16];
      end
      if (sel_ring) begin
        for (int dim = 0; dim < 3; dim++) begin
          logic [RING_W-1:0] size;
          size = ring_merged[8*dim+:RING_W];
          if (size != '0 && size <= RING_W'(MAX_RING)) ring_q[dim] <= size;
        end
      end
      if (sel_dateline) begin
        for (int dim = 0; dim < 3; dim++) dateline_q[dim] <= dateline_merged[8*dim+:COORD_W];
      end
      if (sel_mode) adaptive_q <= merge({31'd0, adaptive_q}, wdata, write_strb) != '0;
      if (sel_eager_max) begin
        eager_max_q <= MSG_LEN_W'(merge(word_t'(eager_max_q), wdata, write_strb));
      end
      if (sel_msg_timeout) begin
        msg_timeout_q <= 24'(merge(word_t'(msg_timeout_q), wdata, write_strb));
      end
      if (sel_link_enable) begin
        link_enable_q <= NUM_LINKS'(merge(word_t'(link_enable_q), wdata, write_strb));
      end
      if (sel_pwr_idle) pwr_idle_q <= 16'(merge(word_t'(pwr_idle_q), wdata, write_strb));
      if (sel_irq_enable) begin
        irq_enable_q <= IRQ_SOURCES'(merge(word_t'(irq_enable_q), wdata, write_strb));
      end
    end
  end

  assign route_cfg.here        = here_q;
  assign route_cfg.ring        = ring_q;
  assign route_cfg.dateline    = dateline_q;
  assign route_cfg.adaptive_en = adaptive_q;
  assign ni_cfg.eager_max      = eager_max_q;
  assign ni_cfg.msg_timeout    = msg_timeout_q;
  assign link_enable           = link_enable_q;
  assign pwr_cfg.idle          = pwr_idle_q;

  // CONNECTION RESETS AND WRITE PULSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sconn_reset     <= 1'b0;
      sconn_reset_idx <= '0;
      rconn_reset     <= 1'b0;
      rconn_reset_idx <= '0;
      cfg_written     <= 1'b0;
    end else begin
      cfg_written <= any_write;
      sconn_reset <= sel_sconn_reset && write_strb[0];
      rconn_reset <= sel_rconn_reset && write_strb[0];
      if (sel_sconn_reset && write_strb[0]) sconn_reset_idx <= wdata[CONN_W-1:0];
      if (sel_rconn_reset && write_strb[0]) rconn_reset_idx <= wdata[CONN_W-1:0];
    end
  end

  // CONNECTION TABLES
  // A window outside 1 to 16 is ignored like an illegal ring size.
  for (genvar conn = 0; conn < CFG.send_conns; conn++) begin : g_sconn
    word_t dst_word;
    word_t cfg_word;
    word_t dst_merged;
    word_t cfg_merged;
    logic  dst_write;
    logic  cfg_write;
    logic  unused_bits;

    assign unused_bits = ^{dst_merged[30:21], dst_merged[15:13], dst_merged[7:5], cfg_merged[31:20], cfg_merged[15:13], cfg_merged[7:6]};
    assign dst_word = {
      sconn[conn].enable, 10'd0, sconn[conn].dst.z, 3'd0, sconn[conn].dst.y, 3'd0, sconn[conn].dst.x
    };
    assign cfg_word = {
      12'd0, sconn[conn].gen, 3'd0, sconn[conn].window, 2'd0, sconn[conn].remote_conn
    };
    assign dst_merged = merge(dst_word, wdata, write_strb);
    assign cfg_merged = merge(cfg_word, wdata, write_strb);
    assign dst_write = sconn_hit && sconn_index == CONN_W'(conn) && !addr[2];
    assign cfg_write = sconn_hit && sconn_index == CONN_W'(conn) && addr[2];

    always_ff @(posedge sconn_clk or negedge rst_n) begin
      if (!rst_n) begin
        sconn[conn] <= '0;
      end else begin
        if (dst_write) begin
          sconn[conn].enable <= dst_merged[31];
          sconn[conn].dst.x  <= dst_merged[4:0];
          sconn[conn].dst.y  <= dst_merged[12:8];
          sconn[conn].dst.z  <= dst_merged[20:16];
        end
        if (cfg_write) begin
          sconn[conn].remote_conn <= cfg_merged[CONN_W-1:0];
          sconn[conn].gen         <= cfg_merged[16+:GEN_W];
          if (cfg_merged[12:8] != '0 && cfg_merged[12:8] <= 5'(MAX_WINDOW)) begin
            sconn[conn].window <= cfg_merged[12:8];
          end
        end
      end
    end
  end

  for (genvar conn = 0; conn < CFG.recv_conns; conn++) begin : g_rconn
    word_t src_word;
    word_t cfg_word;
    word_t src_merged;
    word_t cfg_merged;
    logic  src_write;
    logic  cfg_write;
    logic  unused_bits;

    assign unused_bits = ^{src_merged[30:21], src_merged[15:13], src_merged[7:5], cfg_merged[31:14], cfg_merged[7:4]};
    assign src_word = {
      rconn[conn].enable, 10'd0, rconn[conn].src.z, 3'd0, rconn[conn].src.y, 3'd0, rconn[conn].src.x
    };
    assign cfg_word = {18'd0, rconn[conn].remote_conn, 4'd0, rconn[conn].gen};
    assign src_merged = merge(src_word, wdata, write_strb);
    assign cfg_merged = merge(cfg_word, wdata, write_strb);
    assign src_write = rconn_hit && rconn_index == CONN_W'(conn) && !addr[2];
    assign cfg_write = rconn_hit && rconn_index == CONN_W'(conn) && addr[2];

    always_ff @(posedge rconn_clk or negedge rst_n) begin
      if (!rst_n) begin
        rconn[conn] <= '0;
      end else begin
        if (src_write) begin
          rconn[conn].enable <= src_merged[31];
          rconn[conn].src.x  <= src_merged[4:0];
          rconn[conn].src.y  <= src_merged[12:8];
          rconn[conn].src.z  <= src_merged[20:16];
        end
        if (cfg_write) begin
          rconn[conn].gen         <= cfg_merged[GEN_W-1:0];
          rconn[conn].remote_conn <= cfg_merged[8+:CONN_W];
        end
      end
    end
  end

  // EVENT REGISTERS
  // Every event is registered on entry, because the router's events follow its switch grants
  // late in the cycle. Counters and IRQ_STATUS therefore take an event one cycle after it.
  ck_link_evt_t   [NUM_LINKS-1:0] link_evt_q;
  ck_router_evt_t [NUM_PORTS-1:0] router_evt_q;
  ck_inject_evt_t                 inject_evt_q;
  ck_eject_evt_t                  eject_evt_q;
  ck_pwr_evt_t    [NUM_PORTS-1:0] pwr_evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_evt_q   <= '0;
      router_evt_q <= '0;
      inject_evt_q <= '0;
      eject_evt_q  <= '0;
      pwr_evt_q    <= '0;
    end else begin
      link_evt_q   <= link_evt;
      router_evt_q <= router_evt;
      inject_evt_q <= inject_evt;
      eject_evt_q  <= eject_evt;
      pwr_evt_q    <= pwr_evt;
    end
  end

  // EVENTS
  logic [NUM_LINKS-1:0][LINK_CNTS-1:0] link_pulse;
  logic [NUM_PORTS-1:0][PORT_CNTS-1:0] port_pulse;
  logic [NI_CNTS-1:0][1:0] ni_count_inc;
  logic [NUM_PORTS-1:0][PWR_CNTS-1:0] pwr_pulse;
  logic [IRQ_SOURCES-1:0] irq_pulse;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_pulse[link] = {
        link_evt_q[link].flit_tx,
        link_evt_q[link].lost_packet,
        link_evt_q[link].partner_reset,
        link_evt_q[link].lost_word,
        link_evt_q[link].retrain,
        link_evt_q[link].replay,
        link_evt_q[link].seq_error,
        link_evt_q[link].crc_error
      };
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_pulse[port] = {
        router_evt_q[port].stall, router_evt_q[port].escape_entry, router_evt_q[port].flit_out
      };
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      pwr_pulse[port] = {pwr_evt_q[port].wake_error, pwr_evt_q[port].wake, pwr_evt_q[port].entry};
    end
    ni_count_inc = '0;
    ni_count_inc[0] = {1'b0, inject_evt_q.cmd_error};
    ni_count_inc[1] = {1'b0, inject_evt_q.pkt_injected};
    ni_count_inc[2] = {1'b0, inject_evt_q.read_error};
    ni_count_inc[3] = {1'b0, inject_evt_q.timeout};
    ni_count_inc[4] = eject_evt_q.pkt_ejected;
    ni_count_inc[5] = {1'b0, eject_evt_q.drop_pkt};
    ni_count_inc[6] = {1'b0, eject_evt_q.nack_sent};
    ni_count_inc[7] = {1'b0, eject_evt_q.write_error};
    ni_count_inc[8] = {1'b0, eject_evt_q.seq_gap};
    ni_count_inc[9] = {1'b0, eject_evt_q.timeout};
    ni_count_inc[10] = {1'b0, eject_evt_q.rts_received};
    ni_count_inc[11] = {1'b0, eject_evt_q.data_drop};
    ni_count_inc[12] = {1'b0, inject_evt_q.cts_drop};

    irq_pulse = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      irq_pulse[IRQ_PARTNER_RESET] |= link_evt_q[link].partner_reset;
      irq_pulse[IRQ_LOST_PACKET] |= link_evt_q[link].lost_packet;
      irq_pulse[IRQ_RETRAIN] |= link_evt_q[link].retrain;
      irq_pulse[IRQ_LOST_WORD] |= link_evt_q[link].lost_word;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      irq_pulse[IRQ_WAKE_ERROR] |= pwr_evt_q[port].wake_error;
    end
    irq_pulse[IRQ_CMD_ERROR]   = inject_evt_q.cmd_error;
    irq_pulse[IRQ_READ_ERROR]  = inject_evt_q.read_error;
    irq_pulse[IRQ_TX_TIMEOUT]  = inject_evt_q.timeout;
    irq_pulse[IRQ_DROP_PKT]    = eject_evt_q.drop_pkt || inject_evt_q.cts_drop;
    irq_pulse[IRQ_NACK_SENT]   = eject_evt_q.nack_sent;
    irq_pulse[IRQ_WRITE_ERROR] = eject_evt_q.write_error;
    irq_pulse[IRQ_SEQ_GAP]     = eject_evt_q.seq_gap;
    irq_pulse[IRQ_RX_TIMEOUT]  = eject_evt_q.timeout;
  end

  assign link_cnt_clk_en = link_pulse != '0 || (link_cnt_hit && any_write);
  assign port_cnt_clk_en = port_pulse != '0 || (port_cnt_hit && any_write);
  assign ni_cnt_clk_en   = ni_count_inc != '0 || (ni_cnt_hit && any_write);
  assign pwr_cnt_clk_en  = pwr_pulse != '0 || (pwr_cnt_hit && any_write);

  // INTERRUPT
  // A source event in the cycle of a clearing write keeps its bit set.
  logic [IRQ_SOURCES-1:0] irq_clear;

  assign irq_clear = sel_irq_status ? IRQ_SOURCES'(merge('0, wdata, write_strb)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else irq_status_q <= (irq_status_q & ~irq_clear) | irq_pulse;
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // COUNTERS
  word_t [NUM_LINKS-1:0][LINK_CNTS-1:0] link_count;
  word_t [NUM_PORTS-1:0][PORT_CNTS-1:0] port_count;
  word_t [NI_CNTS-1:0] ni_count;
  word_t [NUM_PORTS-1:0][PWR_CNTS-1:0] pwr_count;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_cnt
    for (genvar kind = 0; kind < LINK_CNTS; kind++) begin : g_kind
      logic [3:0] clear_bytes;

      assign clear_bytes = link_cnt_hit && link_index == 3'(link) && link_cnt_index == 3'(kind)
          ? write_strb : '0;

      ck_csr_counter u_counter (
          .clk        (link_cnt_clk),
          .rst_n      (rst_n),
          .clear_bytes(clear_bytes),
          .increment  ({1'b0, link_pulse[link][kind]}),
          .value      (link_count[link][kind])
      );
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_cnt
    for (genvar kind = 0; kind < PORT_CNTS; kind++) begin : g_kind
      logic [3:0] clear_bytes;

      assign clear_bytes = port_cnt_hit && port_index == 3'(port) && port_cnt_index == 2'(kind)
          ? write_strb : '0;

      ck_csr_counter u_counter (
          .clk        (port_cnt_clk),
          .rst_n      (rst_n),
          .clear_bytes(clear_bytes),
          .increment  ({1'b0, port_pulse[port][kind]}),
          .value      (port_count[port][kind])
      );
    end
  end

  for (genvar kind = 0; kind < NI_CNTS; kind++) begin : g_ni_cnt
    logic [3:0] clear_bytes;

    assign clear_bytes = ni_cnt_hit && ni_cnt_index == 4'(kind) ? write_strb : '0;

    ck_csr_counter u_counter (
        .clk        (ni_cnt_clk),
        .rst_n      (rst_n),
        .clear_bytes(clear_bytes),
        .increment  (ni_count_inc[kind]),
        .value      (ni_count[kind])
    );
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pwr_cnt
    for (genvar kind = 0; kind < PWR_CNTS; kind++) begin : g_kind
      logic [3:0] clear_bytes;

      assign clear_bytes = pwr_cnt_hit && pwr_index == 3'(port) && pwr_cnt_index == 2'(kind)
          ? write_strb : '0;

      ck_csr_counter u_counter (
          .clk        (pwr_cnt_clk),
          .rst_n      (rst_n),
          .clear_bytes(clear_bytes),
          .increment  ({1'b0, pwr_pulse[port][kind]}),
          .value      (pwr_count[port][kind])
      );
    end
  end

  // READ MUX
  word_t link_status_word;
  word_t pwr_status_word;

  always_comb begin
    link_status_word = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_status_word[3*link+:3] = {link_status[link].partner_fresh, link_status[link].state};
    end
    pwr_status_word = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      pwr_status_word[4*port+:$bits(ck_pwr_state_e)] = pwr_state[port];
    end
  end

  always_comb begin
    read_hit  = 1'b1;
    read_word = '0;
    unique case (1'b1)
      addr == ADDR_ID:          read_word = ID_VALUE;
      sel_node:                 read_word = node_word;
      sel_ring:                 read_word = ring_word;
      sel_dateline:             read_word = dateline_word;
      sel_mode:                 read_word = word_t'(adaptive_q);
      sel_eager_max:            read_word = word_t'(eager_max_q);
      sel_msg_timeout:          read_word = word_t'(msg_timeout_q);
      sel_link_enable:          read_word = word_t'(link_enable_q);
      addr == ADDR_LINK_STATUS: read_word = link_status_word;
      sel_irq_status:           read_word = word_t'(irq_status_q);
      sel_irq_enable:           read_word = word_t'(irq_enable_q);
      sel_sconn_reset:          read_word = '0;
      sel_rconn_reset:          read_word = '0;
      sel_pwr_idle:             read_word = word_t'(pwr_idle_q);
      addr == ADDR_PWR_STATUS:  read_word = pwr_status_word;
      sconn_hit: begin
        if (addr[2]) begin
          read_word = {
            12'd0,
            sconn[sconn_index].gen,
            3'd0,
            sconn[sconn_index].window,
            2'd0,
            sconn[sconn_index].remote_conn
          };
        end else begin
          read_word = {sconn[sconn_index].enable, 31'(pack_xyz(sconn[sconn_index].dst))};
        end
      end
      rconn_hit: begin
        if (addr[2]) begin
          read_word = {18'd0, rconn[rconn_index].remote_conn, 4'd0, rconn[rconn_index].gen};
        end else begin
          read_word = {rconn[rconn_index].enable, 31'(pack_xyz(rconn[rconn_index].src))};
        end
      end
      link_cnt_hit:             read_word = link_count[link_index][link_cnt_index];
      port_cnt_hit:             read_word = port_count[port_index][port_cnt_index];
      ni_cnt_hit:               read_word = ni_count[ni_cnt_index];
      pwr_cnt_hit:              read_word = pwr_count[pwr_index][pwr_cnt_index];
      default:                  read_hit = 1'b0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> access);
  a_ring_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_q[0] inside {[1 : MAX_RING]} && ring_q[1] inside {[1 : MAX_RING]}
        && ring_q[2] inside {[1 : MAX_RING]});
  a_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sconn_reset |=> !sconn_reset || $past(
      sel_sconn_reset && write_strb[0]
  ));
  a_psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(apb_req.psel));
  a_paddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel |-> !$isunknown(
      {apb_req.paddr, apb_req.pwrite, apb_req.penable}
  ));
`endif

endmodule
