// Output unit: flit FIFO, output register and downstream packet credits of one port.
module ck_obuf
  import ck_pkg::*;
#(
    parameter ck_cfg_t  CFG  = CK_CFG_DEFAULT,
    parameter ck_port_e PORT = PORT_XP
) (
    input logic clk,
    input logic rst_n,
    input ck_grant_t take,  // credit taken on take.out_vc
    output logic accept,  // joined input may read a flit
    input logic in_valid,  // flit read one cycle earlier
    input ck_flit_t in_flit,
    output logic out_valid,
    output ck_flit_t out_flit,
    input logic out_ready,
    input logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit,
    input logic out_restart,
    input logic out_load,
    input logic [NUM_VCS-1:0][OCC_W-1:0] out_load_count,
    output ck_credit_state_t credit_state,
    output logic holding,  // a flit in the FIFO or output register
    output logic evt_escape_entry,
    output logic evt_flit_out
);

  localparam bit EJECT = PORT >= PORT_H0;
  localparam int unsigned DEPTH = CFG.out_fifo_depth;
  localparam int unsigned CAPACITY = DEPTH + 1;  // FIFO and output register
  localparam int unsigned FILL_W = $clog2(CAPACITY + 2);
  localparam int unsigned FIFO_CNT_W = $clog2(DEPTH + 1);

  typedef logic [OCC_W-1:0] count_t;

  logic                      fifo_push;
  logic                      fifo_pop;
  logic                      fifo_valid;
  logic                      fifo_ready;
  ck_flit_t                  fifo_flit;
  logic     [FIFO_CNT_W-1:0] fifo_count;
  logic                      pop;
  logic                      load_register;
  logic     [    FILL_W-1:0] fill;
  logic     [    FILL_W-1:0] fill_next;
  logic                      head_out;
  count_t   [   NUM_VCS-1:0] pending;  // granted, header not yet out
  count_t   [   NUM_VCS-1:0] pending_left;  // pending after this cycle's header
  count_t   [   NUM_VCS-1:0] pending_next;

  // FLIT FIFO
  // A flit goes straight to the output register when the FIFO is empty and the register frees.
  assign pop           = out_valid && out_ready;
  assign load_register = !out_valid || pop;
  assign fifo_push     = in_valid && !(load_register && !fifo_valid);
  assign fifo_pop      = fifo_valid && load_register;

  ck_fifo #(
      .data_t(ck_flit_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fifo_push),
      .in_ready (fifo_ready),
      .in_data  (in_flit),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_flit),
      .count    (fifo_count)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (load_register) out_valid <= fifo_valid || in_valid;
  end

  always_ff @(posedge clk) begin
    if (load_register && fifo_valid) out_flit <= fifo_flit;
    else if (load_register && in_valid) out_flit <= in_flit;
  end

  // ACCEPT
  // Accept is a flop and counts the flit it allowed last cycle as if it had been read, so the
  // FIFO cannot overflow although the read is seen only when the flit arrives.
  assign fill      = FILL_W'(fifo_count) + FILL_W'(out_valid);
  assign fill_next = fill + FILL_W'(in_valid) - FILL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept <= 1'b0;
    else accept <= fill_next + FILL_W'(accept) < FILL_W'(CAPACITY);
  end

  assign holding  = fifo_valid || out_valid;

  // HEADERS NOT YET OUT
  assign head_out = pop && out_flit.head;

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      pending_left[vc] = pending[vc] - count_t'(head_out && out_flit.vc == ck_vc_t'(vc));
      pending_next[vc] = pending_left[vc] + count_t'(take.valid && take.out_vc == ck_vc_t'(vc));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else pending <= pending_next;
  end

  // CREDITS
  ck_credit #(
      .CFG  (CFG),
      .EJECT(EJECT)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_valid   (take.valid),
      .take_vc      (take.out_vc),
      .credit       (out_credit),
      .restart      (out_restart),
      .restart_count(pending_left),
      .load         (out_load),
      .load_count   (out_load_count),
      .state        (credit_state)
  );

  // The take names its own port and a packet position the output does not need.
  logic unused_take;
  assign unused_take = ^{take.second, take.out_port};

  // EVENTS
  assign evt_flit_out = pop;
  assign evt_escape_entry = take.valid && ck_vc_kind(
      take.out_vc
  ) == KIND_E && ck_vc_kind(
      take.in_vc
  ) != KIND_E;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_packet;  // a header arrived and its tail has not

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (in_valid) in_packet <= !in_flit.tail;
  end

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready);
  a_fill_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FILL_W'(CAPACITY));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ));
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_flit.head == !in_packet);
  a_header_granted :
  assert property (@(posedge clk) disable iff (!rst_n) head_out |-> pending[out_flit.vc] != '0);
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {take.valid, in_valid, out_ready, out_restart, out_load}
  ));
  a_take_port :
  assert property (@(posedge clk) disable iff (!rst_n) take.valid |-> take.out_port == PORT);
`endif

endmodule
