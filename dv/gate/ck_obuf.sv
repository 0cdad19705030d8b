// Output unit of the gate-level top test, the synthesized netlist at link ports and the RTL at host ports.
module ck_obuf
  import ck_pkg::*;
#(
    parameter ck_cfg_t  CFG  = CK_CFG_DEFAULT,
    parameter ck_port_e PORT = PORT_XP
) (
    input logic clk,
    input logic rst_n,
    input ck_grant_t take,
    output logic accept,
    input logic in_valid,
    input ck_flit_t in_flit,
    output logic out_valid,
    output ck_flit_t out_flit,
    input logic out_ready,
    input logic [NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit,
    input logic out_restart,
    input logic out_load,
    input logic [NUM_VCS-1:0][OCC_W-1:0] out_load_count,
    output ck_credit_state_t credit_state,
    output logic holding,
    output logic evt_escape_entry,
    output logic evt_flit_out
);

  // The netlist was synthesized with the default configuration and PORT_XP. PORT reaches the
  // logic only through the host port credit table, so the netlist stands for every link port.
  if (CFG != CK_CFG_DEFAULT) begin : g_cfg_check
    $error("ck_obuf netlist: synthesized for the default configuration only");
  end

  if (ck_port_is_link(PORT)) begin : g_gate
    ck_obuf_gate u_gate (.*);
  end else begin : g_rtl
    ck_obuf_rtl #(
        .CFG (CFG),
        .PORT(PORT)
    ) u_rtl (
        .*
    );
  end

endmodule
