// Send and receive connection tables of the register block.
module ck_csr_conn
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // REGISTER READ
    input  logic                           read_load,    // first cycle of a transfer
    output logic      [    APB_DATA_W-1:0] read_word,    // zero unless a table entry was read
    // REGISTER WRITE
    input  logic      [    APB_DATA_W-1:0] wdata,
    input  logic      [               3:0] write_strb,
    input  logic                           second_word,  // address bit 2
    input  logic                           sconn_hit,
    input  logic      [        CONN_W-1:0] sconn_index,
    input  logic                           rconn_hit,
    input  logic      [        CONN_W-1:0] rconn_index,
    // TABLES
    output ck_sconn_t [CFG.send_conns-1:0] sconn,
    output ck_rconn_t [CFG.recv_conns-1:0] rconn
);

  typedef logic [APB_DATA_W-1:0] word_t;

  localparam int unsigned MAX_WINDOW = 16;

  // Byte lanes of a write merged into the old register image.
  function automatic word_t merge(input word_t old, input word_t data, input logic [3:0] strb);
    word_t result;
    result = old;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) result[8*byte_index+:8] = data[8*byte_index+:8];
    end
    return result;
  endfunction

  // CLOCK GATES
  // The tables hold for the whole idle time, so their clocks run only in a cycle that writes them.
  logic sconn_clk;
  logic rconn_clk;
  logic sconn_clk_en;
  logic rconn_clk_en;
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

  // SEND CONNECTIONS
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
    assign dst_write = sconn_hit && sconn_index == CONN_W'(conn) && !second_word;
    assign cfg_write = sconn_hit && sconn_index == CONN_W'(conn) && second_word;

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

  // RECEIVE CONNECTIONS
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
    assign src_write = rconn_hit && rconn_index == CONN_W'(conn) && !second_word;
    assign cfg_write = rconn_hit && rconn_index == CONN_W'(conn) && second_word;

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

  // READ
  logic  read_clk;
  word_t entry_word;
  word_t read_word_q;

  ck_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (read_load),
      .test_enable(1'b0),
      .gated_clk  (read_clk)
  );

  always_comb begin
    entry_word = '0;
    if (sconn_hit) begin
      if (second_word) begin
        entry_word = {
          12'd0,
          sconn[sconn_index].gen,
          3'd0,
          sconn[sconn_index].window,
          2'd0,
          sconn[sconn_index].remote_conn
        };
      end else begin
        entry_word = {
          sconn[sconn_index].enable,
          10'd0,
          sconn[sconn_index].dst.z,
          3'd0,
          sconn[sconn_index].dst.y,
          3'd0,
          sconn[sconn_index].dst.x
        };
      end
    end else if (rconn_hit) begin
      if (second_word) begin
        entry_word = {18'd0, rconn[rconn_index].remote_conn, 4'd0, rconn[rconn_index].gen};
      end else begin
        entry_word = {
          rconn[rconn_index].enable,
          10'd0,
          rconn[rconn_index].src.z,
          3'd0,
          rconn[rconn_index].src.y,
          3'd0,
          rconn[rconn_index].src.x
        };
      end
    end
  end

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) read_word_q <= '0;
    else read_word_q <= entry_word;
  end

  assign read_word = read_word_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(sconn_hit && rconn_hit));
  a_tables_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !sconn_clk_en && !rconn_clk_en |=> $stable(
      sconn
  ) && $stable(
      rconn
  ));
`endif

endmodule
