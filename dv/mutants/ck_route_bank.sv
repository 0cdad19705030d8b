// One ck_route for every stored bid and arriving header of a router, for proofs.
module ck_route_bank
  import ck_pkg::*;
#(
    parameter int unsigned SLOTS = 2 * NUM_VCS + 1  // per input port
) (
    input  ck_route_cfg_t [NUM_PORTS-1:0][SLOTS-1:0]      route_cfg,
    input  ck_vc_t        [NUM_PORTS-1:0][SLOTS-1:0]      in_vc,
    input  ck_port_e      [NUM_PORTS-1:0][SLOTS-1:0]      la_port,
    input  logic          [NUM_PORTS-1:0][SLOTS-1:0][5:0] la_prod,
    output ck_route_t     [NUM_PORTS-1:0][SLOTS-1:0]      route
);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      ck_route #(
          .IN_PORT(ck_port_e'(port))
      ) u_route (
          .route_cfg(route_cfg[port][slot]),
          .in_vc    (in_vc[port][slot]),
          .la_port  (la_port[port][slot]),
          .la_prod  (la_prod[port][slot]),
          .route    (route[port][slot])
      );
    end
  end

endmodule
