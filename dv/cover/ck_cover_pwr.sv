module ck_cover_pwr
  import ck_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input ck_pwr_state_e [NUM_PORTS-1:0] state
);

  ck_pwr_state_e [NUM_PORTS-1:0] state_q;
  logic          [3:0][3:0]      link_step;  // [from][to]
  logic          [3:0][3:0]      host_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '{default: PWR_ON};
    else state_q <= state;
  end

  // TRANSITIONS BY PORT CLASS
  always_comb begin
    link_step = '0;
    host_step = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (state_q[p] != state[p]) begin
        if (p < NUM_LINKS) link_step[state_q[p]][state[p]] = 1'b1;
        else host_step[state_q[p]][state[p]] = 1'b1;
      end
    end
  end

  c_link_on_entry: cover property (@(posedge clk) disable iff (!rst_n)
      link_step[PWR_ON][PWR_ENTRY]);
  c_link_entry_on: cover property (@(posedge clk) disable iff (!rst_n)
      link_step[PWR_ENTRY][PWR_ON]);
  c_link_entry_low: cover property (@(posedge clk) disable iff (!rst_n)
      link_step[PWR_ENTRY][PWR_LOW]);
  c_link_low_wake: cover property (@(posedge clk) disable iff (!rst_n)
      link_step[PWR_LOW][PWR_WAKE]);
  c_link_wake_on: cover property (@(posedge clk) disable iff (!rst_n)
      link_step[PWR_WAKE][PWR_ON]);
  c_host_on_low: cover property (@(posedge clk) disable iff (!rst_n)
      host_step[PWR_ON][PWR_LOW]);
  c_host_low_on: cover property (@(posedge clk) disable iff (!rst_n)
      host_step[PWR_LOW][PWR_ON]);

endmodule
