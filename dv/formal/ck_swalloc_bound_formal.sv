// Switch allocator with a fair environment, where every waiting head is granted within a bound.
module ck_swalloc_bound_formal
  import ck_pkg::*;
#(
    parameter int unsigned INPUTS    = 2,  // requesting inputs, from port 0
    parameter int unsigned OUTPUTS   = 2,  // outputs they ask for, from port 0
    parameter int unsigned VCS       = 2,  // requesting VCs per input, from VC 0
    parameter int unsigned MAX_LEN   = 1,  // payload flits
    parameter int unsigned OLD_AFTER = 3,  // cycles of waiting before a head is old
    parameter int unsigned BOUND     = 31,
    parameter int unsigned LONG_WAIT = 13,  // longest wait the cover task reaches
    parameter bit          SECONDS   = 1'b1,
    parameter bit          STALLS    = 1'b0   // inputs may miss their tails
) (
    input logic                                         clk,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]        arrive,  // a new head is written
    input ck_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]        arrive_port,
    input ck_vc_t   [NUM_PORTS-1:0][NUM_VCS-1:0]        arrive_out_vc,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0][LEN_W-1:0] arrive_len,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]        credit,  // head has a credit
    input ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0]      second_in,
    input logic     [NUM_PORTS-1:0]                     tail_ready
);

  localparam int unsigned WAIT_W = $clog2(BOUND + 1);
  localparam int unsigned AGE_W = $clog2(OLD_AFTER + 1);

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [AGE_W-1:0] age_t;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // HEADS
  // A head keeps its output, VC and length until it is granted, and the next head of its VC
  // bids no earlier than two cycles after the grant, as the input buffer and VC allocator
  // order it. A head's request drops for one cycle after any take at its output, or after a
  // grant of its VC, and drops whenever its credit is gone.
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]            present;
  ck_port_e   [NUM_PORTS-1:0][NUM_VCS-1:0]            head_port;
  ck_vc_t     [NUM_PORTS-1:0][NUM_VCS-1:0]            head_out_vc;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][LEN_W-1:0] head_len;
  age_t       [NUM_PORTS-1:0][NUM_VCS-1:0]            age;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]            head_granted;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]            vc_granted;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]            vc_granted_q;
  logic       [NUM_PORTS-1:0]                         take_q;
  ck_vc_req_t [NUM_PORTS-1:0][NUM_VCS-1:0][1:0]       req;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] head_ports;
  logic       [NUM_PORTS-1:0]                         out_enable;
  ck_grant_t  [NUM_PORTS-1:0]                         grant;
  ck_grant_t  [NUM_PORTS-1:0]                         take;
  logic       [NUM_PORTS-1:0]                         out_busy;

  function automatic logic active(input int in_port, input int vc);
    return in_port < INPUTS && vc < VCS;
  endfunction

  always_comb begin
    out_enable = '1;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        head_granted[in_port][vc] = grant[in_port].valid && grant[in_port].in_vc == ck_vc_t'(vc)
            && !grant[in_port].second;
        vc_granted[in_port][vc] = grant[in_port].valid && grant[in_port].in_vc == ck_vc_t'(vc);
        assume (arrive_port[in_port][vc] < ck_port_e'(OUTPUTS));
        assume (arrive_out_vc[in_port][vc] < ck_vc_t'(NUM_VCS));
        assume (arrive_len[in_port][vc] <= LEN_W'(MAX_LEN));
        assume (second_in[in_port][vc].out_port < ck_port_e'(OUTPUTS));
        assume (second_in[in_port][vc].out_vc < ck_vc_t'(NUM_VCS));
        assume (second_in[in_port][vc].len <= LEN_W'(MAX_LEN));
      end
    end
  end

  always_comb begin
    req        = '0;
    head_ports = '0;
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (active(in_port, vc) && present[in_port][vc]) begin
          req[in_port][vc][0].valid = credit[in_port][vc] && !take_q[head_port[in_port][vc]]
              && !vc_granted_q[in_port][vc];
          req[in_port][vc][0].old = age[in_port][vc] == age_t'(OLD_AFTER);
          req[in_port][vc][0].out_port = head_port[in_port][vc];
          req[in_port][vc][0].out_vc = head_out_vc[in_port][vc];
          req[in_port][vc][0].len = head_len[in_port][vc];
          head_ports[in_port][vc][head_port[in_port][vc]] = 1'b1;
          if (SECONDS) begin
            req[in_port][vc][1] = second_in[in_port][vc];
            req[in_port][vc][1].old = 1'b0;
            req[in_port][vc][1].valid = second_in[in_port][vc].valid
                && second_in[in_port][vc].out_port != head_port[in_port][vc]
                && !take_q[second_in[in_port][vc].out_port] && !vc_granted_q[in_port][vc];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present      <= '0;
      head_port    <= '0;
      head_out_vc  <= '0;
      head_len     <= '0;
      age          <= '0;
      vc_granted_q <= '0;
      take_q       <= '0;
    end else begin
      vc_granted_q <= vc_granted;
      for (int port = 0; port < NUM_PORTS; port++) take_q[port] <= take[port].valid;
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (present[in_port][vc]) begin
            if (head_granted[in_port][vc]) present[in_port][vc] <= 1'b0;
          end else if (active(in_port, vc) && arrive[in_port][vc]) begin
            present[in_port][vc]     <= 1'b1;
            head_port[in_port][vc]   <= arrive_port[in_port][vc];
            head_out_vc[in_port][vc] <= arrive_out_vc[in_port][vc];
            head_len[in_port][vc]    <= arrive_len[in_port][vc];
          end
          if (!present[in_port][vc] || head_granted[in_port][vc]) age[in_port][vc] <= '0;
          else if (age[in_port][vc] != age_t'(OLD_AFTER)) age[in_port][vc] <= age[in_port][vc] + 1'b1;
        end
      end
    end
  end

  // INPUTS
  // With outputs always ready and packets arriving without gaps, a joined input reads its tail
  // exactly when the packet's flits have been read. With stalls it may read it later, and the
  // cycles in which some input is late do not count towards the bound.
  logic [NUM_PORTS-1:0]             joined;
  logic [NUM_PORTS-1:0][LEN_W-1:0]  left;
  logic [NUM_PORTS-1:0]             in_last;
  logic [NUM_PORTS-1:0]             late;
  logic [NUM_PORTS-1:0][LEN_W-1:0]  held_len;

  always_comb begin
    for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
      in_last[in_port] = joined[in_port] && left[in_port] == '0
          && (!STALLS || tail_ready[in_port]);
      late[in_port] = joined[in_port] && left[in_port] == '0 && !in_last[in_port];
    end
  end

  ck_swalloc u_swalloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .head_ports(head_ports),
      .in_busy   (joined),
      .in_last   (in_last),
      .out_enable(out_enable),
      .grant     (grant),
      .take      (take),
      .out_busy  (out_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined   <= '0;
      left     <= '0;
      held_len <= '0;
    end else begin
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        if (grant[in_port].valid) begin
          joined[in_port] <= 1'b1;
          left[in_port]   <= u_swalloc.hold_valid[in_port] ? held_len[in_port]
              : req[in_port][grant[in_port].in_vc][grant[in_port].second].len;
        end else begin
          if (in_last[in_port]) joined[in_port] <= 1'b0;
          if (left[in_port] != '0) left[in_port] <= left[in_port] - 1'b1;
        end
        if (u_swalloc.hold_start[in_port]) begin
          held_len[in_port] <= req[in_port][u_swalloc.in_pick_vc[in_port]][
              u_swalloc.pick_second[in_port]].len;
        end
      end
    end
  end

  // WAIT OF EVERY HEAD
  // Counted from the first cycle of the head, or from the last cycle in which its request was
  // down for another reason than a take or a grant in the cycle before, which means that it had
  // no credit. The concurrent form of this check sees only these signals.
  wait_t [NUM_PORTS-1:0][NUM_VCS-1:0] waited;
  logic                               counted;

  assign counted = late == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (!present[in_port][vc] || head_granted[in_port][vc]
              || (!req[in_port][vc][0].valid && !take_q[head_port[in_port][vc]]
                  && !vc_granted_q[in_port][vc])) begin
            waited[in_port][vc] <= '0;
          end else if (counted && waited[in_port][vc] != wait_t'(BOUND)) begin
            waited[in_port][vc] <= waited[in_port][vc] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int in_port = 0; in_port < INPUTS; in_port++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          assert (waited[in_port][vc] < wait_t'(BOUND));
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (late[port] == (u_swalloc.in_joined[port] && u_swalloc.in_remaining[port] <= 1
                               && !in_last[port]));
      end
      cover (waited[0][0] == wait_t'(LONG_WAIT));
    end
  end

endmodule
