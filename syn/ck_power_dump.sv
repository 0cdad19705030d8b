// Switching activity dump of a whole testbench, bound into the two-node top testbench.
module ck_power_dump;

  string       file;
  int unsigned start_cycles;

  // The dump starts after bring-up, so that the activity is the traffic's own.
  initial begin
    if ($value$plusargs("dump=%s", file)) begin
      if (!$value$plusargs("dump_start=%d", start_cycles)) start_cycles = 0;
      repeat (start_cycles) @(posedge ck_top_tb.clk);
      $dumpfile(file);
      $dumpvars(0);
    end
  end

endmodule

bind ck_top_tb ck_power_dump u_power_dump ();
