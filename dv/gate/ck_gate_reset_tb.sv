// Reset of the ck_icn netlist from unknown state, with every control output checked for X.
`timescale 1ns / 1ps
module ck_gate_reset_tb;

  // PORT WIDTHS
  // Icarus cannot read ck_pkg, so the widths and control bits of its port structs are given here.
  // A changed struct changes a width, and the port width check below then fails.
  localparam integer NUM_LINKS = 6;
  localparam integer PHY_TX_W = 290;
  localparam integer PHY_RX_W = 292;
  localparam integer CMD_REQ_W = 259;
  localparam integer CPL_REQ_W = 105;
  localparam integer AXI_REQ_W = 456;
  localparam integer AXI_RSP_W = 282;
  localparam integer APB_REQ_W = 58;
  localparam integer APB_RSP_W = 34;

  localparam integer TX_VALID = 289;
  localparam integer TX_LP_REQ = 0;
  localparam integer CPL_VALID = 104;
  localparam integer AXI_AW_VALID = 374;
  localparam integer AXI_W_VALID = 84;
  localparam integer AXI_B_READY = 83;
  localparam integer AXI_AR_VALID = 1;
  localparam integer AXI_R_READY = 0;
  localparam integer APB_PREADY = 33;
  localparam integer APB_PSLVERR = 0;

  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 64;

  reg                            clk;
  reg                            rst_n;
  wire [NUM_LINKS*PHY_TX_W-1:0] phy_tx;
  reg  [NUM_LINKS*PHY_RX_W-1:0] phy_rx;
  reg  [       CMD_REQ_W-1:0] cmd_req;
  wire                        cmd_rsp;
  wire [       CPL_REQ_W-1:0] cpl_req;
  reg                         cpl_rsp;
  wire [       AXI_REQ_W-1:0] axi_req;
  reg  [       AXI_RSP_W-1:0] axi_rsp;
  reg  [       APB_REQ_W-1:0] apb_req;
  wire [       APB_RSP_W-1:0] apb_rsp;
  wire                        irq;

  ck_icn u_icn (
      .clk    (clk),
      .rst_n  (rst_n),
      .phy_tx (phy_tx),
      .phy_rx (phy_rx),
      .cmd_req(cmd_req),
      .cmd_rsp(cmd_rsp),
      .cpl_req(cpl_req),
      .cpl_rsp(cpl_rsp),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .irq    (irq)
  );

  // CONTROL OUTPUTS
  wire [NUM_LINKS-1:0] tx_valid;
  wire [NUM_LINKS-1:0] tx_lp_req;

  genvar l;
  generate
    for (l = 0; l < NUM_LINKS; l = l + 1) begin : g_link
      assign tx_valid[l]  = phy_tx[l*PHY_TX_W+TX_VALID];
      assign tx_lp_req[l] = phy_tx[l*PHY_TX_W+TX_LP_REQ];
    end
  endgenerate

  wire [21:0] control;

  assign control = {
    tx_valid,
    tx_lp_req,
    cmd_rsp,
    cpl_req[CPL_VALID],
    axi_req[AXI_AW_VALID],
    axi_req[AXI_W_VALID],
    axi_req[AXI_B_READY],
    axi_req[AXI_AR_VALID],
    axi_req[AXI_R_READY],
    apb_rsp[APB_PREADY],
    apb_rsp[APB_PSLVERR],
    irq
  };

  // STIMULUS
  // The inputs are idle and known. Every flop and macro starts unknown.
  initial begin
    clk     = 1'b0;
    rst_n   = 1'b0;
    phy_rx  = {NUM_LINKS * PHY_RX_W{1'b0}};
    cmd_req = {CMD_REQ_W{1'b0}};
    cpl_rsp = 1'b0;
    axi_rsp = {AXI_RSP_W{1'b0}};
    apb_req = {APB_REQ_W{1'b0}};
  end

  always #1.389 clk = !clk;

  // CHECK
  // Outputs are sampled on the falling edge, from the second cycle of reset to the end of the run.
  integer cycle;
  integer errors;
  integer first_known;

  initial begin
    errors      = 0;
    first_known = -1;
    if ($bits(u_icn.phy_tx) != NUM_LINKS * PHY_TX_W || $bits(u_icn.axi_req) != AXI_REQ_W ||
        $bits(u_icn.cpl_req) != CPL_REQ_W || $bits(u_icn.apb_rsp) != APB_RSP_W ||
        $bits(u_icn.phy_rx) != NUM_LINKS * PHY_RX_W || $bits(u_icn.cmd_req) != CMD_REQ_W ||
        $bits(u_icn.axi_rsp) != AXI_RSP_W || $bits(u_icn.apb_req) != APB_REQ_W) begin
      $display("ERROR: netlist port widths differ from the port structs");
      errors = errors + 1;
    end

    for (cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      if (^control === 1'bx) begin
        if (cycle >= 1) begin
          errors = errors + 1;
          if (errors <= 10) $display("ERROR: cycle %0d, control outputs unknown: %b", cycle, control);
        end
      end else if (first_known < 0) begin
        first_known = cycle;
      end
    end

    $display("control outputs first all known in cycle %0d, %0d cycles checked", first_known,
             RESET_CYCLES + RUN_CYCLES - 1);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
