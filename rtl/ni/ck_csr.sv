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

  localparam logic [15:0] BLOCK_ID = 16'h434B;
  localparam word_t ID_VALUE = {BLOCK_ID, CK_RELEASE_MAJOR, CK_RELEASE_MINOR};
  localparam logic [MSG_LEN_W-1:0] EAGER_MAX_RESET = MSG_LEN_W'(4096);

  localparam int unsigned IRQ_SOURCES = 13;
  localparam int unsigned MAX_RING = 32;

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
  // A transfer starts when PSEL is seen in APB_IDLE, in its setup phase or, when the setup phase
  // fell in reset, in its access phase. A write completes in the next cycle. A read registers
  // each source's word in the first cycle and merges them into PRDATA in the second, so it
  // completes one cycle later, with one wait state.
  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_SELECT = 2'd1,  // source words registered
    APB_READ   = 2'd2,  // PREADY with read data
    APB_WRITE  = 2'd3   // PREADY, the write lands at this edge
  } apb_state_e;

  apb_state_e state_q;
  apb_state_e state_d;
  logic start;
  logic ready;
  logic access;
  logic write_en;
  logic [3:0] write_strb;
  addr_t addr;
  word_t wdata;
  word_t local_word;
  logic local_hit;
  logic read_hit;
  word_t local_word_q;
  word_t conn_word;
  word_t count_word;
  word_t rdata_q;
  logic error_q;

  logic unused_prot;

  assign unused_prot = ^apb_req.pprot;
  assign addr        = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata       = apb_req.pwdata;
  assign start       = state_q == APB_IDLE && apb_req.psel;
  assign ready       = state_q == APB_READ || state_q == APB_WRITE;
  assign access      = apb_req.psel && apb_req.penable && ready;
  assign write_en    = access && state_q == APB_WRITE && !error_q;
  assign write_strb  = write_en ? apb_req.pstrb : '0;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      APB_IDLE: begin
        if (apb_req.psel) state_d = apb_req.pwrite ? APB_WRITE : APB_SELECT;
      end
      APB_SELECT: state_d = APB_READ;
      APB_READ, APB_WRITE: state_d = APB_IDLE;
      default: state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= APB_IDLE;
    else state_q <= state_d;
  end

  // The first stage and the error flag are clocked in the cycle that starts a transfer, the read
  // data in the cycle after it.
  logic select_clk;
  logic read_clk;
  logic read_clk_en;

  assign read_clk_en = state_q == APB_SELECT;

  ck_clock_gate u_select_gate (
      .clk        (clk),
      .enable     (start),
      .test_enable(1'b0),
      .gated_clk  (select_clk)
  );

  ck_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (read_clk_en),
      .test_enable(1'b0),
      .gated_clk  (read_clk)
  );

  always_ff @(posedge select_clk or negedge rst_n) begin
    if (!rst_n) begin
      local_word_q <= '0;
      error_q      <= 1'b0;
    end else begin
      local_word_q <= local_hit ? local_word : '0;
      error_q      <= !read_hit;
    end
  end

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) rdata_q <= '0;
    else rdata_q <= local_word_q | conn_word | count_word;
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = ready;
    apb_rsp.prdata  = state_q == APB_READ ? rdata_q : '0;
    apb_rsp.pslverr = ready && error_q;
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
  addr_t sconn_offset;
  addr_t rconn_offset;
  logic [CONN_W-1:0] sconn_index;
  logic [CONN_W-1:0] rconn_index;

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

  assign sconn_hit = addr >= ADDR_SCONN && sconn_offset < addr_t'(8 * CFG.send_conns);
  assign rconn_hit = addr >= ADDR_RCONN && rconn_offset < addr_t'(8 * CFG.recv_conns);

  assign sconn_index = sconn_offset[CONN_W+2:3];
  assign rconn_index = rconn_offset[CONN_W+2:3];

  // CLOCK GATES
  // Configuration registers and the reset pulses run only in a write and the cycle after it,
  // and IRQ_STATUS only when an event or a clearing write arrives. The APB slave stays on.
  logic any_write;
  logic cfg_clk;
  logic cfg_clk_en;
  logic irq_clk;
  logic irq_clk_en;

  assign any_write  = write_strb != '0;
  assign cfg_clk_en = any_write || cfg_written;

  ck_clock_gate u_cfg_gate (
      .clk        (clk),
      .enable     (cfg_clk_en),
      .test_enable(1'b0),
      .gated_clk  (cfg_clk)
  );

  ck_clock_gate u_irq_gate (
      .clk        (clk),
      .enable     (irq_clk_en),
      .test_enable(1'b0),
      .gated_clk  (irq_clk)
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
  always_ff @(posedge cfg_clk or negedge rst_n) begin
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
      if (sel_mode) adaptive_q <= 1'(merge(word_t'(adaptive_q), wdata, write_strb));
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
  always_ff @(posedge cfg_clk or negedge rst_n) begin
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
  ck_csr_conn #(
      .CFG(CFG)
  ) u_conn (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_load  (start),
      .read_word  (conn_word),
      .wdata      (wdata),
      .write_strb (write_strb),
      .second_word(addr[2]),
      .sconn_hit  (sconn_hit),
      .sconn_index(sconn_index),
      .rconn_hit  (rconn_hit),
      .rconn_index(rconn_index),
      .sconn      (sconn),
      .rconn      (rconn)
  );

  // EVENTS AND COUNTERS
  logic [IRQ_SOURCES-1:0] irq_pulse;
  logic                   count_hit;

  ck_csr_count #(
      .IRQ_SOURCES(IRQ_SOURCES)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .addr      (addr),
      .write_strb(write_strb),
      .read_load (start),
      .read_hit  (count_hit),
      .read_word (count_word),
      .link_evt  (link_evt),
      .router_evt(router_evt),
      .inject_evt(inject_evt),
      .eject_evt (eject_evt),
      .pwr_evt   (pwr_evt),
      .irq_pulse (irq_pulse)
  );

  // INTERRUPT
  // A source event in the cycle of a clearing write keeps its bit set.
  logic [IRQ_SOURCES-1:0] irq_clear;

  assign irq_clear  = sel_irq_status ? IRQ_SOURCES'(merge('0, wdata, write_strb)) : '0;

  assign irq_clk_en = irq_pulse != '0 || irq_clear != '0;

  always_ff @(posedge irq_clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else irq_status_q <= (irq_status_q & ~irq_clear) | irq_pulse;
  end

  assign irq = |(irq_status_q & irq_enable_q);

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
    local_hit  = 1'b1;
    local_word = '0;
    unique case (1'b1)
      addr == ADDR_ID:          local_word = ID_VALUE;
      sel_node:                 local_word = node_word;
      sel_ring:                 local_word = ring_word;
      sel_dateline:             local_word = dateline_word;
      sel_mode:                 local_word = word_t'(adaptive_q);
      sel_eager_max:            local_word = word_t'(eager_max_q);
      sel_msg_timeout:          local_word = word_t'(msg_timeout_q);
      sel_link_enable:          local_word = word_t'(link_enable_q);
      addr == ADDR_LINK_STATUS: local_word = link_status_word;
      sel_irq_status:           local_word = word_t'(irq_status_q);
      sel_irq_enable:           local_word = word_t'(irq_enable_q);
      sel_sconn_reset:          local_word = '0;
      sel_rconn_reset:          local_word = '0;
      sel_pwr_idle:             local_word = word_t'(pwr_idle_q);
      addr == ADDR_PWR_STATUS:  local_word = pwr_status_word;
      default:                  local_hit = 1'b0;
    endcase
  end

  assign read_hit = local_hit || sconn_hit || rconn_hit || count_hit;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> apb_req.psel && apb_req.penable);
  a_read_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == APB_READ |-> $past(
      state_q == APB_SELECT
  ));
  a_transfer_held :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != APB_IDLE |-> $stable(
      {apb_req.paddr, apb_req.pwrite}
  ));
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
  a_cfg_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !any_write |=> $stable(
      {
        here_q,
        ring_q,
        dateline_q,
        adaptive_q,
        eager_max_q,
        msg_timeout_q,
        link_enable_q,
        pwr_idle_q,
        irq_enable_q
      }
  ));
  a_psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(apb_req.psel));
  a_paddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel |-> !$isunknown(
      {apb_req.paddr, apb_req.pwrite, apb_req.penable}
  ));
`endif

endmodule
