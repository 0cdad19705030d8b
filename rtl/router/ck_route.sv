// Candidate outputs and VC kind for one header arriving at an input port.
module ck_route
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    parameter ck_port_e IN_PORT = PORT_XP
) (
    input  ck_route_cfg_t       route_cfg,
    input  ck_vc_t              in_vc,
    input  ck_port_e            la_port,    // lookahead fields of the header
    input  logic          [5:0] la_prod,
    output ck_route_t           route
);

  if (CFG.num_vcs != NUM_VCS) begin : g_cfg_check
    $error("ck_route: the VC kinds assume %0d VCs per port", NUM_VCS);
  end

  ck_vc_kind_e in_kind;
  ck_class_e   in_class;
  logic        from_link;
  logic        eject;
  logic        same_dim;
  logic        straight;
  logic        crossing;

  assign in_kind   = ck_vc_kind(in_vc);
  assign in_class  = ck_vc_class(in_vc);
  assign from_link = ck_port_is_link(IN_PORT);
  assign eject     = !ck_port_is_link(la_port);
  assign same_dim  = from_link && la_port[PORT_W-1:1] == IN_PORT[PORT_W-1:1];
  assign straight  = from_link && la_port == ck_port_opposite(IN_PORT);
  assign crossing  = ck_crosses_dateline(route_cfg, route_cfg.here, la_port);

  always_comb begin
    route             = '0;
    route.cls         = in_class;
    route.dor_port    = la_port;
    route.dor_kind    = KIND_D0;
    route.eject       = eject;
    route.esc_enter   = 1'b0;
    route.adapt_ports = '0;

    if (!eject) begin
      unique case (in_kind)
        KIND_D0, KIND_D1: begin
          if (crossing || (in_kind == KIND_D1 && same_dim)) route.dor_kind = KIND_D1;
        end
        KIND_A0, KIND_A1: begin
          route.dor_kind    = KIND_E;
          route.esc_enter   = 1'b1;
          route.adapt_ports = la_prod;
        end
        default: begin
          route.dor_kind  = KIND_E;
          route.esc_enter = !straight;
        end
      endcase
    end
  end

endmodule
