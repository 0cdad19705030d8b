  // COMPLETIONS AND ACKS IN SEQUENCE
  // Receive completions of a connection, and the ACKs sent for it, leave with rising sequence
  // numbers, modulo 65536 within half the range. A connection reset renumbers from zero, so
  // each reset lets a stream step back once. ACKs are kept by the sender's connection, which
  // the reset does not name, so a reset of any connection counts for every ACK stream.
  localparam int unsigned SVA_CONNS = 1 << CONN_W;

  logic [SVA_CONNS-1:0][MSG_SEQ_W-1:0] sva_cpl_seq;
  logic [SVA_CONNS-1:0]                sva_cpl_seen;
  logic [SVA_CONNS-1:0][1:0]           sva_cpl_resets;
  logic [SVA_CONNS-1:0][MSG_SEQ_W-1:0] sva_ack_seq;
  logic [SVA_CONNS-1:0]                sva_ack_seen;
  logic [SVA_CONNS-1:0][1:0]           sva_ack_resets;
  logic                                sva_cpl_out;
  logic                                sva_ack_out;
  logic                                sva_cpl_back;
  logic                                sva_ack_back;
  logic                [MSG_SEQ_W-1:0] sva_cpl_step;
  logic                [MSG_SEQ_W-1:0] sva_ack_step;

  assign sva_cpl_out  = cpl_req.valid && cpl_rsp.ready && cpl_req.cpl.recv;
  assign sva_ack_out  = resp_valid && resp_ready && resp.ptype == PT_ACK;
  assign sva_cpl_step = cpl_req.cpl.seq - sva_cpl_seq[cpl_req.cpl.conn];
  assign sva_ack_step = resp.seq - sva_ack_seq[resp.conn];
  assign sva_cpl_back = sva_cpl_seen[cpl_req.cpl.conn]
      && (sva_cpl_step == '0 || sva_cpl_step[MSG_SEQ_W-1]);
  assign sva_ack_back = sva_ack_seen[resp.conn]
      && (sva_ack_step == '0 || sva_ack_step[MSG_SEQ_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_cpl_seq    <= '0;
      sva_cpl_seen   <= '0;
      sva_cpl_resets <= '0;
      sva_ack_seq    <= '0;
      sva_ack_seen   <= '0;
      sva_ack_resets <= '0;
    end else begin
      for (int conn = 0; conn < SVA_CONNS; conn++) begin
        logic [1:0] cpl_count;
        logic [1:0] ack_count;
        cpl_count = sva_cpl_resets[conn];
        ack_count = sva_ack_resets[conn];
        if (sva_cpl_out && sva_cpl_back && cpl_req.cpl.conn == CONN_W'(conn) && cpl_count != '0)
          cpl_count--;
        if (sva_ack_out && sva_ack_back && resp.conn == CONN_W'(conn) && ack_count != '0)
          ack_count--;
        if (rconn_reset && rconn_reset_idx == CONN_W'(conn) && cpl_count != '1) cpl_count++;
        if (rconn_reset && ack_count != '1) ack_count++;
        sva_cpl_resets[conn] <= cpl_count;
        sva_ack_resets[conn] <= ack_count;
      end
      if (sva_cpl_out) begin
        sva_cpl_seq[cpl_req.cpl.conn]  <= cpl_req.cpl.seq;
        sva_cpl_seen[cpl_req.cpl.conn] <= 1'b1;
      end
      if (sva_ack_out) begin
        sva_ack_seq[resp.conn]  <= resp.seq;
        sva_ack_seen[resp.conn] <= 1'b1;
      end
    end
  end

  a_sva_cpl_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_cpl_out && sva_cpl_back |-> sva_cpl_resets[cpl_req.cpl.conn] != '0);
  a_sva_ack_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_ack_out && sva_ack_back |-> sva_ack_resets[resp.conn] != '0);
