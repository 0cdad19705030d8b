// Event and performance counters of the register block, and the interrupt source pulses.
module ck_csr_count
  import ck_pkg::*;
#(
    parameter int unsigned IRQ_SOURCES = 13
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // REGISTER ACCESS
    input  logic           [ APB_ADDR_W-1:0] addr,
    input  logic           [            3:0] write_strb,
    input  logic                             read_load,   // first cycle of a transfer
    output logic                             read_hit,
    output logic           [ APB_DATA_W-1:0] read_word,   // counter read a cycle earlier, or zero
    // EVENTS
    input  ck_link_evt_t   [  NUM_LINKS-1:0] link_evt,
    input  ck_router_evt_t [  NUM_PORTS-1:0] router_evt,
    input  ck_inject_evt_t                   inject_evt,
    input  ck_eject_evt_t                    eject_evt,
    input  ck_pwr_evt_t    [  NUM_PORTS-1:0] pwr_evt,
    output logic           [IRQ_SOURCES-1:0] irq_pulse
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam addr_t ADDR_LINK_CNT = 16'h800;
  localparam addr_t ADDR_PORT_CNT = 16'hA00;
  localparam addr_t ADDR_NI_CNT = 16'hB00;
  localparam addr_t ADDR_PWR_CNT = 16'hC00;

  localparam int unsigned LINK_CNTS = 8;
  localparam int unsigned PORT_CNTS = 3;
  localparam int unsigned NI_CNTS = 13;
  localparam int unsigned PWR_CNTS = 3;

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

  // DECODE
  logic        any_write;
  logic        link_cnt_hit;
  logic        port_cnt_hit;
  logic        ni_cnt_hit;
  logic        pwr_cnt_hit;
  addr_t       link_offset;
  addr_t       port_offset;
  addr_t       ni_offset;
  addr_t       pwr_offset;
  logic  [2:0] link_index;
  logic  [2:0] link_cnt_index;
  logic  [2:0] port_index;
  logic  [1:0] port_cnt_index;
  logic  [3:0] ni_cnt_index;
  logic  [2:0] pwr_index;
  logic  [1:0] pwr_cnt_index;

  assign any_write = write_strb != '0;

  assign link_offset = addr - ADDR_LINK_CNT;
  assign port_offset = addr - ADDR_PORT_CNT;
  assign ni_offset = addr - ADDR_NI_CNT;
  assign pwr_offset = addr - ADDR_PWR_CNT;

  assign link_cnt_hit = addr >= ADDR_LINK_CNT && link_offset < addr_t'(32 * NUM_LINKS);
  assign port_cnt_hit = addr >= ADDR_PORT_CNT && port_offset < addr_t'(16 * NUM_PORTS)
      && port_offset[3:2] < 2'(PORT_CNTS);
  assign ni_cnt_hit = addr >= ADDR_NI_CNT && ni_offset < addr_t'(4 * NI_CNTS);
  assign pwr_cnt_hit = addr >= ADDR_PWR_CNT && pwr_offset < addr_t'(16 * NUM_PORTS)
      && pwr_offset[3:2] < 2'(PWR_CNTS);

  assign link_index = link_offset[7:5];
  assign link_cnt_index = link_offset[4:2];
  assign port_index = port_offset[6:4];
  assign port_cnt_index = port_offset[3:2];
  assign ni_cnt_index = ni_offset[5:2];
  assign pwr_index = pwr_offset[6:4];
  assign pwr_cnt_index = pwr_offset[3:2];

  // EVENT REGISTERS
  // Every event is registered on entry, because the router's events follow its switch grants
  // late in the cycle. Counters and IRQ_STATUS therefore take an event one cycle after it.
  ck_link_evt_t   [NUM_LINKS-1:0] link_evt_q;
  ck_router_evt_t [NUM_PORTS-1:0] router_evt_q;
  ck_inject_evt_t                 inject_evt_q;
  ck_eject_evt_t                  eject_evt_q;
  ck_pwr_evt_t    [NUM_PORTS-1:0] pwr_evt_q;

  // Each source group is clocked only while an event enters or leaves its register. The router's
  // events stay on the free-running clock, because they arrive with about 50 ps of slack at the
  // slow corner, too little for a gate enable. Their input is zero while idle.
  logic                           link_evt_clk;
  logic                           ni_evt_clk;
  logic                           pwr_evt_clk;
  logic                           link_evt_en;
  logic                           ni_evt_en;
  logic                           pwr_evt_en;

  assign link_evt_en = link_evt != '0 || link_evt_q != '0;
  assign ni_evt_en = inject_evt != '0 || eject_evt != '0 || inject_evt_q != '0 || eject_evt_q != '0;
  assign pwr_evt_en = pwr_evt != '0 || pwr_evt_q != '0;

  ck_clock_gate u_link_evt_gate (
      .clk        (clk),
      .enable     (link_evt_en),
      .test_enable(1'b0),
      .gated_clk  (link_evt_clk)
  );

  ck_clock_gate u_ni_evt_gate (
      .clk        (clk),
      .enable     (ni_evt_en),
      .test_enable(1'b0),
      .gated_clk  (ni_evt_clk)
  );

  ck_clock_gate u_pwr_evt_gate (
      .clk        (clk),
      .enable     (pwr_evt_en),
      .test_enable(1'b0),
      .gated_clk  (pwr_evt_clk)
  );

  always_ff @(posedge link_evt_clk or negedge rst_n) begin
    if (!rst_n) link_evt_q <= '0;
    else link_evt_q <= link_evt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) router_evt_q <= '0;
    else router_evt_q <= router_evt;
  end

  always_ff @(posedge ni_evt_clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_evt_q <= '0;
      eject_evt_q  <= '0;
    end else begin
      inject_evt_q <= inject_evt;
      eject_evt_q  <= eject_evt;
    end
  end

  always_ff @(posedge pwr_evt_clk or negedge rst_n) begin
    if (!rst_n) pwr_evt_q <= '0;
    else pwr_evt_q <= pwr_evt;
  end

  // EVENTS
  logic [NUM_LINKS-1:0][LINK_CNTS-1:0] link_pulse;
  logic [NUM_PORTS-1:0][PORT_CNTS-1:0] port_pulse;
  logic [  NI_CNTS-1:0][          1:0] ni_count_inc;
  logic [NUM_PORTS-1:0][ PWR_CNTS-1:0] pwr_pulse;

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
    ni_count_inc[1] = inject_evt_q.pkt_injected;
    ni_count_inc[2] = {1'b0, inject_evt_q.read_error};
    ni_count_inc[3] = {1'b0, inject_evt_q.timeout};
    ni_count_inc[4] = eject_evt_q.pkt_ejected;
    ni_count_inc[5] = eject_evt_q.drop_pkt;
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
    irq_pulse[IRQ_DROP_PKT]    = eject_evt_q.drop_pkt != '0 || inject_evt_q.cts_drop;
    irq_pulse[IRQ_NACK_SENT]   = eject_evt_q.nack_sent;
    irq_pulse[IRQ_WRITE_ERROR] = eject_evt_q.write_error;
    irq_pulse[IRQ_SEQ_GAP]     = eject_evt_q.seq_gap;
    irq_pulse[IRQ_RX_TIMEOUT]  = eject_evt_q.timeout;
  end

  // CLOCK GATES
  // Counters stay on for the whole idle time, so their clocks run only in a cycle that clears
  // them or brings an event.
  logic link_cnt_clk;
  logic port_cnt_clk;
  logic ni_cnt_clk;
  logic pwr_cnt_clk;
  logic link_cnt_clk_en;
  logic port_cnt_clk_en;
  logic ni_cnt_clk_en;
  logic pwr_cnt_clk_en;

  assign link_cnt_clk_en = link_pulse != '0 || (link_cnt_hit && any_write);
  assign port_cnt_clk_en = port_pulse != '0 || (port_cnt_hit && any_write);
  assign ni_cnt_clk_en   = ni_count_inc != '0 || (ni_cnt_hit && any_write);
  assign pwr_cnt_clk_en  = pwr_pulse != '0 || (pwr_cnt_hit && any_write);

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

  // COUNTERS
  word_t [NUM_LINKS-1:0][LINK_CNTS-1:0] link_count;
  word_t [NUM_PORTS-1:0][PORT_CNTS-1:0] port_count;
  word_t [  NI_CNTS-1:0]                ni_count;
  word_t [NUM_PORTS-1:0][ PWR_CNTS-1:0] pwr_count;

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

  // READ
  // Each group's word is registered next to its counters, and the groups are merged by an OR in
  // the next cycle, so the selection from 109 counters does not cross the unit in one cycle.
  logic  read_clk;
  word_t link_word_q;
  word_t port_word_q;
  word_t ni_word_q;
  word_t pwr_word_q;

  ck_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (read_load),
      .test_enable(1'b0),
      .gated_clk  (read_clk)
  );

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      link_word_q <= '0;
      port_word_q <= '0;
      ni_word_q   <= '0;
      pwr_word_q  <= '0;
    end else begin
      link_word_q <= link_cnt_hit ? link_count[link_index][link_cnt_index] : '0;
      port_word_q <= port_cnt_hit ? port_count[port_index][port_cnt_index] : '0;
      ni_word_q   <= ni_cnt_hit ? ni_count[ni_cnt_index] : '0;
      pwr_word_q  <= pwr_cnt_hit ? pwr_count[pwr_index][pwr_cnt_index] : '0;
    end
  end

  assign read_hit  = link_cnt_hit || port_cnt_hit || ni_cnt_hit || pwr_cnt_hit;
  assign read_word = link_word_q | port_word_q | ni_word_q | pwr_word_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_events_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 link_evt_q == $past(
      link_evt
  ) && router_evt_q == $past(
      router_evt
  ) && inject_evt_q == $past(
      inject_evt
  ) && eject_evt_q == $past(
      eject_evt
  ) && pwr_evt_q == $past(
      pwr_evt
  ));
  a_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {link_cnt_hit, port_cnt_hit, ni_cnt_hit, pwr_cnt_hit}
  ));
`endif

endmodule
