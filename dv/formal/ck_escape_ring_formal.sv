// Escape VCs of a two-node ring, each hop counted by the credit unit of its output.
module ck_escape_ring_formal
  import ck_pkg::*;
#(
    localparam int unsigned NODES = 2
) (
    input logic             clk,
    input logic [NODES-1:0] enter,     // a packet enters the ring towards the next node
    input logic [NODES-1:0] forward,   // the oldest packet held moves on along the ring
    input logic [NODES-1:0] leave,     // the oldest packet held leaves the ring
    input logic [NODES-1:0] arrive,    // a packet on the on_wire reaches the next node
    input logic [NODES-1:0] credit_go  // a freed slot is credited to the node upstream
);

  localparam int unsigned CNT_W = 4;
  localparam ck_vc_t ESCAPE = ck_vc_t'(KIND_E);  // request class
  localparam int unsigned CAPACITY = NODES * CK_CFG_DEFAULT.esc_reserve;

  // RESET
  // The credit state leaves reset at zero and follows the counts from the second cycle.
  logic rst_n = 1'b0;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    started <= rst_n;
  end

  // Node n sends to node n + 1 mod NODES through the credit unit of its output.
  logic             [NODES-1:0]                    take;
  logic             [NODES-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] credit;
  ck_credit_state_t [NODES-1:0]                    state;
  logic             [NODES-1:0][CNT_W-1:0]         held;      // packets in the input of node n
  logic             [NODES-1:0][CNT_W-1:0]         on_wire;      // sent by node n, not yet arrived
  logic             [NODES-1:0][CNT_W-1:0]         returning; // freed at node n, not yet credited
  logic             [NODES-1:0]                    freed;

  for (genvar node = 0; node < NODES; node++) begin : g_node
    ck_credit u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .take_valid   (take[node]),
        .take_vc      (ESCAPE),
        .credit       (credit[node]),
        .restart      (1'b0),
        .restart_count('0),
        .load         (1'b0),
        .load_count   ('0),
        .state        (state[node])
    );
  end

  // BUBBLE RULE
  // A packet entering the ring needs two free escape credits downstream, one moving on along the
  // ring needs one. A packet moving on or leaving frees its slot in the input of its node.
  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      int unsigned upstream;
      upstream = (node + NODES - 1) % NODES;
      take[node] = (enter[node] && state[node].esc_free[CLASS_REQ] == 2'd2)
          || (forward[node] && held[node] != '0 && state[node].esc_free[CLASS_REQ] != 2'd0);
      if (enter[node]) assume (!forward[node]);
      freed[node] = (forward[node] && take[node]) || (leave[node] && !forward[node]
                                                      && held[node] != '0);
      credit[upstream] = '0;
      credit[upstream][ESCAPE] = CREDIT_CNT_W'(credit_go[node] && returning[node] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= '0;
      on_wire      <= '0;
      returning <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        on_wire[node] <= on_wire[node] + CNT_W'(take[node]) - CNT_W'(arrive[node] && on_wire[node] != '0);
        held[node] <= held[node] - CNT_W'(freed[node])
            + CNT_W'(arrive[(node + NODES - 1) % NODES] && on_wire[(node + NODES - 1) % NODES] != '0);
        returning[node] <= returning[node] + CNT_W'(freed[node])
            - CNT_W'(credit_go[node] && returning[node] != '0);
      end
    end
  end

  // INVARIANTS
  // Each credit count is the packets on the on_wire, held and freed but not yet credited at the
  // node downstream, and the ring never holds more than its capacity less one maximum packet.
  logic [CNT_W+1:0] in_ring;

  always_comb begin
    in_ring = '0;
    for (int node = 0; node < NODES; node++) begin
      in_ring = in_ring + (CNT_W + 2)'(held[node]) + (CNT_W + 2)'(on_wire[node]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(g_node[0].u_credit.count[ESCAPE]) == 32'(on_wire[0]) + 32'(held[1])
              + 32'(returning[1]));
      assert (32'(g_node[1].u_credit.count[ESCAPE]) == 32'(on_wire[1]) + 32'(held[0])
              + 32'(returning[0]));
      assert (32'(g_node[0].u_credit.count[ESCAPE]) <= CK_CFG_DEFAULT.esc_reserve);
      assert (32'(g_node[1].u_credit.count[ESCAPE]) <= CK_CFG_DEFAULT.esc_reserve);
      if (started) begin
        assert (32'(state[0].esc_free[CLASS_REQ]) == CK_CFG_DEFAULT.esc_reserve
                - 32'(g_node[0].u_credit.count[ESCAPE]));
        assert (32'(state[1].esc_free[CLASS_REQ]) == CK_CFG_DEFAULT.esc_reserve
                - 32'(g_node[1].u_credit.count[ESCAPE]));
      end else begin
        assert (state == '0);
      end
      for (int node = 0; node < NODES; node++) begin
        assert (32'(held[node]) <= CK_CFG_DEFAULT.esc_reserve);
      end
      assert (32'(in_ring) <= CAPACITY - 1);
    end
  end

  always_comb begin
    if (rst_n) cover (32'(in_ring) == CAPACITY - 1);
  end

endmodule
