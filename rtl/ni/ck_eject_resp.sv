// Response queue of the ejection side, with a slot kept for every request credit.
module ck_eject_resp
  import ck_pkg::*;
#(
    parameter  ck_cfg_t     CFG    = CK_CFG_DEFAULT,
    localparam int unsigned HOLD_W = $clog2(CFG.eject_credits + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // ACK OF A RELEASE
    input  logic                                 ack_valid,
    input  ck_resp_t                             ack,
    output logic                                 ack_space,
    // CTS OR NACK OF THE HEADER STAGE
    input  logic                                 hdr_pending,     // a header waits in the stage
    input  logic                                 hdr_host,
    input  logic                                 hdr_resp_valid,
    input  ck_resp_t                             hdr_resp,
    output logic                                 in_ready,
    output logic     [NUM_HOSTS-1:0][HOLD_W-1:0] req_hold,
    // RESPONSES TO SEND
    output logic                                 resp_valid,
    input  logic                                 resp_ready,
    output ck_resp_t                             resp,
    output logic                                 empty
);

  localparam int unsigned ACK_SLOTS = 4;
  localparam int unsigned RESERVED = NUM_HOSTS * CFG.eject_credits;  // one per request credit
  localparam int unsigned RESP_DEPTH = RESERVED + ACK_SLOTS;
  localparam int unsigned RESP_CNT_W = $clog2(RESP_DEPTH + 1);
  localparam int unsigned ACK_CNT_W = $clog2(ACK_SLOTS + 1);

  // A CTS or NACK holds the request credit of the output its request came from until it leaves.
  typedef struct packed {
    logic     hold;
    logic     host;
    ck_resp_t resp;
  } resp_slot_t;

  logic                                    resp_push;
  ck_resp_t                                resp_in;
  logic       [RESP_CNT_W-1:0]             resp_count;
  resp_slot_t                              resp_slot_in;
  resp_slot_t                              resp_slot_out;
  logic                                    resp_pop;
  logic       [ NUM_HOSTS-1:0][HOLD_W-1:0] resp_held_q;  // CTS and NACK queued per output
  logic       [ ACK_CNT_W-1:0]             ack_count_q;

  // The ACK of a release goes ahead of a header's response in the same cycle.
  always_comb begin
    resp_in   = '0;
    resp_push = 1'b0;
    if (ack_valid) begin
      resp_push = 1'b1;
      resp_in   = ack;
    end else if (hdr_resp_valid) begin
      resp_push = 1'b1;
      resp_in   = hdr_resp;
    end
  end

  assign resp_slot_in.hold = !ack_valid;
  assign resp_slot_in.host = hdr_host;
  assign resp_slot_in.resp = resp_in;

  ck_fifo #(
      .data_t(resp_slot_t),
      .DEPTH (RESP_DEPTH)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (resp_push),
      .in_ready (in_ready),
      .in_data  (resp_slot_in),
      .out_valid(resp_valid),
      .out_ready(resp_ready),
      .out_data (resp_slot_out),
      .count    (resp_count)
  );

  assign resp = resp_slot_out.resp;
  assign resp_pop = resp_valid && resp_ready;
  assign empty = resp_count == '0;

  // RESPONSE SPACE
  // ACKs may fill only the slots above the reserved ones, so a release waits for ACK room and
  // never takes a slot kept for a request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_held_q <= '0;
      ack_count_q <= '0;
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        resp_held_q[host] <= resp_held_q[host]
            + HOLD_W'(resp_push && resp_slot_in.hold && resp_slot_in.host == 1'(host))
            - HOLD_W'(resp_pop && resp_slot_out.hold && resp_slot_out.host == 1'(host));
      end
      ack_count_q <= ack_count_q + ACK_CNT_W'(resp_push && !resp_slot_in.hold)
          - ACK_CNT_W'(resp_pop && !resp_slot_out.hold);
    end
  end

  assign ack_space = ack_count_q < ACK_CNT_W'(ACK_SLOTS);

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_hold
    assign req_hold[host] = resp_held_q[host] + HOLD_W'(hdr_pending && hdr_host == 1'(host));
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_resp_push :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> in_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(ack_valid && hdr_resp_valid));
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(RESP_DEPTH) - 32'(resp_count) >= 32'(RESERVED) - 32'(resp_held_q[0]) - 32'(resp_held_q[1]));
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(req_hold[0]) <= CFG.eject_credits && 32'(req_hold[1]) <= CFG.eject_credits);
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ack_count_q) <= ACK_SLOTS);
`endif

endmodule
