module ck_router_src
  import ck_pkg::*;
  import ck_router_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     in_valid,
    output ck_flit_t in_flit,
    input  logic     in_free_valid,
    input  ck_vc_t   in_free_vc
);

  localparam int unsigned JUNK_ID = 32'hFFFF_0000 + PORT;

  ck_router_pkt current;
  int           index;
  int           junk_index;

  function automatic ck_flit_t junk_flit(input int position);
    ck_flit_t flit;
    ck_hdr_flit_t header;
    flit.data = random_flit();
    flit.vc = ck_vc_t'(0);
    flit.poison = 1'b0;
    flit.head = position == 0;
    flit.tail = position == 2;
    if (position == 0) begin
      header = ck_hdr_flit_t'(flit.data);
      header.hdr.msg[31:0] = JUNK_ID;
      header.hdr.route.len = LEN_W'(2);
      header.hdr.route.dst = rc.here;
      header.hdr.route.la_port = PORT_H0;
      header.hdr.route.la_prod = '0;
      flit.data = header;
    end
    return flit;
  endfunction

  // VC SELECTION
  function automatic int pick_vc();
    int eligible[$];
    for (int vc = 0; vc < NUM_VCS; vc++)
    if (src_queue[PORT][vc].size() != 0 && link_credit_ok(src_count[PORT], vc))
      eligible.push_back(vc);
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      index   = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) src_count[PORT][vc] = 0;
      in_flit <= ck_flit_t'(random_flit());
      if (src_junk_in_reset[PORT]) begin
        in_valid <= 1'b1;
        in_flit  <= junk_flit(junk_index);
        junk_index = junk_index == 2 ? 0 : junk_index + 1;
      end else begin
        in_valid <= 1'b0;
        junk_index = 0;
      end
    end else begin
      junk_index = 0;

      // slot returns
      if (in_free_valid) begin
        if (int'(in_free_vc) >= NUM_VCS || src_count[PORT][in_free_vc] == 0)
          tb_error($sformatf(
                   "input %0d freed a slot of VC %0d that holds no packet", PORT, in_free_vc));
        else src_count[PORT][in_free_vc]--;
        if (trace) $display("%0d: input %0d slot freed on VC %0d", cycle - 1, PORT, in_free_vc);
      end

      // next packet
      if (current == null && !src_hold[PORT]) begin
        int vc;
        vc = pick_vc();
        if (vc >= 0) begin
          current = src_queue[PORT][vc].pop_front();
          src_count[PORT][vc]++;
          index = 0;
        end
      end

      // one flit, or a gap
      if (current != null && $urandom_range(99) >= src_gap_pct[PORT]) begin
        ck_flit_t flit;
        flit.head = index == 0;
        flit.tail = index == current.len;
        flit.poison = current.poison[index];
        flit.vc = current.in_vc;
        flit.data = current.data[index];
        if (index == 0) current.sent_cycle = cycle;
        if (trace)
          $display(
              "%0d: input %0d flit %0d of packet %0d vc %0d",
              cycle,
              PORT,
              index,
              current.id,
              current.in_vc
          );
        in_valid <= 1'b1;
        in_flit  <= flit;
        index++;
        if (index > current.len) current = null;
      end else begin
        in_valid <= 1'b0;
        in_flit  <= ck_flit_t'(random_flit());
      end
    end
  end

endmodule
