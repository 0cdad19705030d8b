module ck_cover_router
  import ck_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input ck_route_cfg_t                              route_cfg,
    input logic             [NUM_PORTS-1:0]           in_valid,
    input ck_flit_t         [NUM_PORTS-1:0]           in_flit,
    input logic             [NUM_PORTS-1:0]           out_valid,
    input ck_flit_t         [NUM_PORTS-1:0]           out_flit,
    input logic             [NUM_PORTS-1:0]           out_ready,
    input ck_grant_t        [NUM_PORTS-1:0]           take,
    input ck_bid_t          [NUM_PORTS-1:0][NUM_VCS-1:0][1:0] bid,
    input ck_credit_state_t [NUM_PORTS-1:0]           credit_state
);

  logic [NUM_VCS-1:0] link_in_vc;
  logic [NUM_VCS-1:0] link_out_vc;
  logic [NUM_VCS-1:0] host_in_vc;
  logic [NUM_VCS-1:0] host_out_vc;
  logic               two_node_crossing;
  logic               drop_at_two_free;
  logic               entry_refused;

  // HEADERS BY PORT CLASS AND VC
  always_comb begin
    link_in_vc        = '0;
    link_out_vc       = '0;
    host_in_vc        = '0;
    host_out_vc       = '0;
    two_node_crossing = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (in_valid[p] && in_flit[p].head) begin
        if (ck_port_is_link(ck_port_e'(p))) link_in_vc[in_flit[p].vc] = 1'b1;
        else host_in_vc[in_flit[p].vc] = 1'b1;
      end
      if (out_valid[p] && out_ready[p] && out_flit[p].head) begin
        if (ck_port_is_link(ck_port_e'(p))) begin
          link_out_vc[out_flit[p].vc] = 1'b1;
          // Every hop of a two-node ring crosses the dateline
          if (route_cfg.ring[p/2] == RING_W'(2) && ck_vc_kind(out_flit[p].vc) == KIND_D1)
            two_node_crossing = 1'b1;
        end else begin
          host_out_vc[out_flit[p].vc] = 1'b1;
        end
      end
    end
  end

  // ESCAPE ENTRY
  always_comb begin
    drop_at_two_free = 1'b0;
    entry_refused    = 1'b0;
    for (int p = 0; p < NUM_LINKS; p++) begin
      if (take[p].valid && ck_vc_kind(take[p].out_vc) == KIND_E
          && ck_vc_kind(take[p].in_vc) inside {KIND_A0, KIND_A1}
          && credit_state[p].esc_free[ck_vc_class(take[p].out_vc)] == 2'd2)
        drop_at_two_free = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (bid[p][v][0].valid && !bid[p][v][0].route.eject && bid[p][v][0].route.esc_enter
            && bid[p][v][0].route.dor_kind == KIND_E
            && credit_state[bid[p][v][0].route.dor_port].esc_free[bid[p][v][0].route.cls] == 2'd1)
          entry_refused = 1'b1;
      end
    end
  end

  // COVER POINTS
  // One point per VC by name, because Verilator merges the points of a generate loop
`define CK_COVER_VC(dir, vc) \
  c_``dir``_vc``vc: cover property (@(posedge clk) disable iff (!rst_n) dir``_vc[vc]);

  `CK_COVER_VC(link_in, 0)
  `CK_COVER_VC(link_in, 1)
  `CK_COVER_VC(link_in, 2)
  `CK_COVER_VC(link_in, 3)
  `CK_COVER_VC(link_in, 4)
  `CK_COVER_VC(link_in, 5)
  `CK_COVER_VC(link_in, 6)
  `CK_COVER_VC(link_in, 7)
  `CK_COVER_VC(link_in, 8)
  `CK_COVER_VC(link_in, 9)

  `CK_COVER_VC(link_out, 0)
  `CK_COVER_VC(link_out, 1)
  `CK_COVER_VC(link_out, 2)
  `CK_COVER_VC(link_out, 3)
  `CK_COVER_VC(link_out, 4)
  `CK_COVER_VC(link_out, 5)
  `CK_COVER_VC(link_out, 6)
  `CK_COVER_VC(link_out, 7)
  `CK_COVER_VC(link_out, 8)
  `CK_COVER_VC(link_out, 9)

  // Host inputs carry VC 0, 2, 3, 5 and 7, and host outputs VC 0 and 5 only
  `CK_COVER_VC(host_in, 0)
  `CK_COVER_VC(host_in, 2)
  `CK_COVER_VC(host_in, 3)
  `CK_COVER_VC(host_in, 5)
  `CK_COVER_VC(host_in, 7)

  `CK_COVER_VC(host_out, 0)
  `CK_COVER_VC(host_out, 5)

`undef CK_COVER_VC

  c_two_node_dateline: cover property (@(posedge clk) disable iff (!rst_n) two_node_crossing);
  c_drop_to_escape_two_free: cover property (@(posedge clk) disable iff (!rst_n) drop_at_two_free);
  c_escape_entry_refused: cover property (@(posedge clk) disable iff (!rst_n) entry_refused);

endmodule
