// Payload placement of the ejection side: AXI4 write bursts and their responses.
module ck_eject_wr
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter type axi_req_t = ck_axi_req_t,
    parameter type axi_rsp_t = ck_axi_rsp_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // PAYLOAD FLITS
    input  logic                     data_valid,
    output logic                     data_ready,
    input  ck_flit_t                 data_flit,
    // PACKETS
    input  logic                     pkt_valid,
    output logic                     pkt_ready,
    input  logic                     pkt_write,        // place the payload, else discard it
    input  logic     [TRACKER_W-1:0] pkt_entry,
    input  logic     [   CONN_W-1:0] pkt_conn,
    input  logic     [   ADDR_W-1:0] pkt_addr,
    input  logic     [    LEN_W-1:0] pkt_len,
    input  logic     [    LEN_W-1:0] pkt_first_beats,  // beats before a 4 KB boundary
    input  logic     [          8:0] pkt_bytes,        // bytes of the message in this packet
    // AXI WRITE
    output axi_req_t                 axi_req,
    input  axi_rsp_t                 axi_rsp,
    // ENTRY UPDATES
    output logic                     issue_valid,      // a burst's address is taken
    output logic     [TRACKER_W-1:0] issue_entry,
    output logic     [   CONN_W-1:0] issue_conn,
    output logic                     poison_valid,
    output logic     [TRACKER_W-1:0] poison_entry,
    output logic                     b_valid,
    output logic     [TRACKER_W-1:0] b_entry,
    output logic     [   CONN_W-1:0] b_conn,
    output logic                     b_error,
    output logic                     idle
);

  localparam int unsigned MAX_WRITES = CFG.axi_max_writes;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  typedef struct packed {
    logic              poison;
    logic [FLIT_W-1:0] data;
  } data_t;

  typedef struct packed {
    logic                 write;
    logic [TRACKER_W-1:0] entry;
    logic [LEN_W-1:0]     len;
    logic [LEN_W-1:0]     first_beats;
    logic [8:0]           bytes;
  } ctx_t;

  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [LEN_W-1:0]     len;
    logic [LEN_W-1:0]     first_beats;
    logic [TRACKER_W-1:0] entry;
    logic [CONN_W-1:0]    conn;
  } job_t;

  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    logic [CONN_W-1:0]    conn;
  } burst_t;

  // QUEUES
  logic                             data_out_valid;
  logic                             data_out_ready;
  data_t                            data_out;
  logic                             ctx_in_ready;
  logic                             ctx_out_valid;
  logic                             ctx_out_ready;
  ctx_t                             ctx;
  logic                             job_in_ready;
  logic                             job_in_valid;
  logic                             job_out_valid;
  logic                             job_out_ready;
  job_t                             job;

  // Read channels and sideband bits of payload flits are not used here.
  logic                             unused_inputs;
  logic  [                     2:0] data_count;
  logic  [                     2:0] ctx_count;
  logic  [                     2:0] job_count;
  logic  [                     1:0] w_count;
  logic  [$clog2(MAX_WRITES+1)-1:0] burst_count;

  assign unused_inputs = ^{axi_rsp.ar_ready, axi_rsp.r, axi_rsp.r_valid, axi_rsp.b.id,
                           data_flit.head, data_flit.tail, data_flit.vc};

  assign pkt_ready = ctx_in_ready && job_in_ready;
  assign job_in_valid = pkt_valid && pkt_ready && pkt_write;

  ck_fifo #(
      .data_t(data_t),
      .DEPTH (4)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (data_valid),
      .in_ready (data_ready),
      .in_data  ('{poison: data_flit.poison, data: data_flit.data}),
      .out_valid(data_out_valid),
      .out_ready(data_out_ready),
      .out_data (data_out),
      .count    (data_count)
  );

  ck_fifo #(
      .data_t(ctx_t),
      .DEPTH (4)
  ) u_ctx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(pkt_valid && pkt_ready),
      .in_ready(ctx_in_ready),
      .in_data(
      '{
          write: pkt_write,
          entry: pkt_entry,
          len: pkt_len,
          first_beats: pkt_first_beats,
          bytes: pkt_bytes
      }
      ),
      .out_valid(ctx_out_valid),
      .out_ready(ctx_out_ready),
      .out_data(ctx),
      .count(ctx_count)
  );

  ck_fifo #(
      .data_t(job_t),
      .DEPTH (4)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(job_in_valid),
      .in_ready(job_in_ready),
      .in_data(
      '{
          addr: pkt_addr,
          len: pkt_len,
          first_beats: pkt_first_beats,
          entry: pkt_entry,
          conn: pkt_conn
      }
      ),
      .out_valid(job_out_valid),
      .out_ready(job_out_ready),
      .out_data(job),
      .count(job_count)
  );

  // BEAT FORMATION
  // A poisoned flit still takes its beat, with every strobe low, so the burst keeps its length.
  logic      [LEN_W-1:0] beat_q;
  logic                  w_in_valid;
  logic                  w_in_ready;
  ck_axi_w_t             w_in;
  logic                  beat_take;
  logic                  pkt_end;
  logic      [      8:0] beat_lo;

  assign beat_lo = {beat_q[3:0], 5'd0};
  assign pkt_end = beat_q == ctx.len - 1'b1;
  assign beat_take = ctx_out_valid && ctx.len != '0 && data_out_valid && (!ctx.write || w_in_ready);

  assign data_out_ready = beat_take;
  assign ctx_out_ready = ctx_out_valid && (ctx.len == '0 || (beat_take && pkt_end));
  assign w_in_valid = beat_take && ctx.write;

  always_comb begin
    w_in      = '0;
    w_in.data = data_out.data;
    w_in.last = pkt_end || beat_q == ctx.first_beats - 1'b1;
    for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
      w_in.strb[byte_index] = !data_out.poison && 9'(beat_lo + 9'(byte_index)) < ctx.bytes;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_q <= '0;
    else if (beat_take) beat_q <= pkt_end ? '0 : beat_q + 1'b1;
  end

  assign poison_valid = beat_take && ctx.write && data_out.poison;
  assign poison_entry = ctx.entry;

  logic      w_out_valid;
  logic      w_out_ready;
  ck_axi_w_t w_out;

  ck_fifo #(
      .data_t(ck_axi_w_t),
      .DEPTH (2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data (w_out),
      .count    (w_count)
  );

  // WRITE ADDRESS
  // A packet crossing a 4 KB boundary is written as two bursts, issued one after the other.
  logic                    aw_valid_q;
  ck_axi_ax_t              aw_q;
  burst_t                  aw_burst_q;
  logic                    second_q;
  logic                    split;
  logic                    aw_load;
  logic                    burst_in_ready;
  logic       [ LEN_W-1:0] aw_beats;
  logic       [ADDR_W-1:0] aw_addr;

  assign split         = job.first_beats < job.len;
  assign aw_load       = (!aw_valid_q || axi_rsp.aw_ready) && job_out_valid && burst_in_ready;
  assign job_out_ready = aw_load && (second_q || !split);
  assign aw_beats      = second_q ? job.len - job.first_beats : split ? job.first_beats : job.len;
  assign aw_addr       = second_q ? job.addr + ADDR_W'({job.first_beats, 5'd0}) : job.addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_burst_q <= '0;
      second_q   <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_burst_q <= '{entry: job.entry, conn: job.conn};
        aw_q <= '{
            id: '0,
            addr: aw_addr,
            len: 8'(aw_beats - 1'b1),
            size: AXI_SIZE_32B,
            burst: AXI_BURST_INCR,
            lock: 1'b0,
            cache: '0,
            prot: '0,
            qos: '0
        };
        second_q <= !second_q && split;
      end else if (axi_rsp.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // W beats leave as soon as they are formed, in burst order, whether or not their address has
  // been taken, because a slave may hold AWREADY until it sees WVALID.
  logic aw_fire;
  logic w_fire;

  assign aw_fire     = aw_valid_q && axi_rsp.aw_ready;
  assign w_fire      = w_out_valid && axi_rsp.w_ready;
  assign w_out_ready = w_fire;
  assign issue_valid = aw_fire;
  assign issue_entry = aw_burst_q.entry;
  assign issue_conn  = aw_burst_q.conn;

  // WRITE RESPONSES
  // Every burst uses ID 0, so responses return in issue order.
  burst_t burst_out;
  logic   burst_out_valid;

  ck_fifo #(
      .data_t(burst_t),
      .DEPTH (MAX_WRITES)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_load),
      .in_ready (burst_in_ready),
      .in_data  ('{entry: job.entry, conn: job.conn}),
      .out_valid(burst_out_valid),
      .out_ready(axi_rsp.b_valid),
      .out_data (burst_out),
      .count    (burst_count)
  );

  assign b_valid = axi_rsp.b_valid && burst_out_valid;
  assign b_entry = burst_out.entry;
  assign b_conn = burst_out.conn;
  assign b_error = axi_rsp.b.resp == AXI_RESP_SLVERR || axi_rsp.b.resp == AXI_RESP_DECERR;

  // IDLE
  assign idle = data_count == '0 && ctx_count == '0 && job_count == '0 && w_count == '0
      && burst_count == '0 && !aw_valid_q && !second_q;

  // AXI REQUEST
  always_comb begin
    axi_req          = '0;
    axi_req.aw       = aw_q;
    axi_req.aw_valid = aw_valid_q;
    axi_req.w        = w_out;
    axi_req.w_valid  = w_out_valid;
    axi_req.b_ready  = 1'b1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ));
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rsp.b_valid |-> burst_out_valid);
  a_burst_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid |-> {1'b0, axi_req.aw.addr[11:0]} + {axi_req.aw.len, 5'd0} < 13'h1000);
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid |-> axi_req.aw.len < 8'(MAX_PAYLOAD));

  // W beats of each burst match the length of its address, in order. Write data may run ahead
  // of its address, so each pair is compared once both are known.
  int unsigned aw_lens [$];
  int unsigned w_lens  [$];
  int unsigned w_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beats <= 0;
    end else begin
      if (aw_fire) aw_lens.push_back(32'(axi_req.aw.len) + 1);
      if (w_fire && w_out.last) begin
        w_lens.push_back(w_beats + 1);
        w_beats <= 0;
      end else if (w_fire) begin
        w_beats <= w_beats + 1;
      end
      // Immediate assertion, so the testbench's assertion control covers it at start-up
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        a_burst_beats :
        assert (aw_lens[0] == w_lens[0])
        else $error("ck_eject_wr: burst of %0d beats for AWLEN+1 %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end
`endif

endmodule
