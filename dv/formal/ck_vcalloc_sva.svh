  // ESCAPE RULE
  // A request for an escape VC from a host port, from another VC kind, or from escape on a
  // link of another dimension or direction enters the ring and needs the downstream escape VC
  // empty. A packet continuing straight on escape needs one free credit.
  for (genvar in_port = 0; in_port < NUM_PORTS; in_port++) begin : g_sva_escape
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      for (genvar slot = 0; slot < 2; slot++) begin : g_slot
        logic sva_enter;

        assign sva_enter = ck_vc_kind(ck_vc_t'(vc)) != KIND_E
            || !ck_port_is_link(ck_port_e'(in_port))
            || req[in_port][vc][slot].out_port != ck_port_opposite(ck_port_e'(in_port));

        a_sva_escape_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid && ck_vc_kind(req[in_port][vc][slot].out_vc) == KIND_E
              && ck_port_is_link(req[in_port][vc][slot].out_port) && sva_enter
          |-> credit_state[req[in_port][vc][slot].out_port].esc_free[ck_vc_class(
              req[in_port][vc][slot].out_vc
          )] == 2'd2);
        a_sva_escape_continue :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[in_port][vc][slot].valid && ck_vc_kind(req[in_port][vc][slot].out_vc) == KIND_E
          |-> credit_state[req[in_port][vc][slot].out_port].esc_free[ck_vc_class(
              req[in_port][vc][slot].out_vc
          )] != 2'd0);
      end
    end
  end
