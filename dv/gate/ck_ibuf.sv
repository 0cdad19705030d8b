// Input unit of the gate-level top test, the synthesized netlist at input port XP and the RTL elsewhere.
module ck_ibuf
  import ck_pkg::*;
#(
    parameter ck_cfg_t  CFG     = CK_CFG_DEFAULT,
    parameter ck_port_e IN_PORT = PORT_XP
) (
    input  logic                                     clk,
    input  logic                                     free_clk,
    input  logic                                     clk_on,
    input  logic                                     rst_n,
    input  ck_route_cfg_t                            route_cfg,
    input  logic                                     clk_en,
    output logic                                     empty,
    input  logic                                     in_valid,
    input  ck_flit_t                                 in_flit,
    output logic                                     free_valid,
    output ck_vc_t                                   free_vc,
    output logic          [  NUM_VCS-1:0][OCC_W-1:0] occupancy,
    output ck_bid_t       [  NUM_VCS-1:0][      1:0] bid,
    output ck_bid_t                                  arrive_bid,
    output ck_vc_t                                   arrive_vc,
    output logic          [  NUM_VCS-1:0][      3:0] arrive_place,
    output logic                                     busy,
    output logic                                     last,
    input  ck_grant_t                                grant,
    input  logic          [NUM_PORTS-1:0]            accept,
    output logic                                     out_valid,
    output ck_port_e                                 out_port,
    output ck_flit_t                                 out_flit
);

  // The netlist was synthesized with the default configuration and IN_PORT of PORT_XP. The
  // route logic depends on the input port, so any other port keeps its RTL.
  if (CFG != CK_CFG_DEFAULT) begin : g_cfg_check
    $error("ck_ibuf netlist: synthesized for the default configuration only");
  end

  if (IN_PORT == PORT_XP) begin : g_gate
    ck_ibuf_gate u_gate (.*);
  end else begin : g_rtl
    ck_ibuf_rtl #(
        .CFG    (CFG),
        .IN_PORT(IN_PORT)
    ) u_rtl (
        .*
    );
  end

endmodule
