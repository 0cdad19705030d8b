// Crossbar of flits with one slice per output, each slice steered by the joined input.
module ck_xbar
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [NUM_PORTS-1:0] enable,     // per output slice
    input  logic     [NUM_PORTS-1:0] in_valid,
    input  ck_port_e [NUM_PORTS-1:0] in_port,    // output each input is driving
    input  ck_flit_t [NUM_PORTS-1:0] in_flit,
    output logic     [NUM_PORTS-1:0] out_valid,
    output ck_flit_t [NUM_PORTS-1:0] out_flit
);

  if (CFG.num_ports != NUM_PORTS) begin : g_cfg_check
    $error("ck_xbar: built for %0d ports", NUM_PORTS);
  end

  // SELECTS
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] select;  // [output][input]

  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_slice
    for (genvar in = 0; in < NUM_PORTS; in++) begin : g_select
      assign select[out][in] = in_valid[in] && in_port[in] == ck_port_e'(out);
    end

    // An idle slice drives zeros, so its output wires do not toggle. A disabled slice is never
    // selected, so the enable is left out of the data path and need not reach all its bits.
    always_comb begin
      out_flit[out] = '0;
      for (int in = 0; in < NUM_PORTS; in++) begin
        if (select[out][in]) out_flit[out] = out_flit[out] | in_flit[in];
      end
    end

    assign out_valid[out] = enable[out] && select[out] != '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_slice_check
    a_one_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select[out]));
    a_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) select[out] != '0 |-> enable[out]);
  end
`endif

endmodule
