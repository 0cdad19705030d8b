module ck_router_sink
  import ck_pkg::*;
  import ck_router_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     out_valid,
    input  ck_flit_t                                 out_flit,
    output logic                                     out_ready,
    output logic     [NUM_VCS-1:0][CREDIT_CNT_W-1:0] out_credit
);

  typedef struct {
    longint due;
    int     vc;
  } credit_return_t;

  credit_return_t                                 pending [$];
  logic           [NUM_VCS-1:0][CREDIT_CNT_W-1:0] freed;  // packets freed this cycle per VC
  int                                             stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      freed = '0;
      stall   = 0;
      out_credit <= '0;
      out_ready  <= 1'b0;
    end else begin

      // accepted flit
      if (out_valid && out_ready) begin
        if (trace)
          $display(
              "%0d: output %0d flit head %0d tail %0d vc %0d data %h",
              cycle - 1,
              PORT,
              out_flit.head,
              out_flit.tail,
              out_flit.vc,
              out_flit.data[63:0]
          );
        check_flit(PORT, out_flit);
        if (out_flit.tail)
          pending.push_back(
              '{due: cycle + longint'($urandom_range(sink_delay_max[PORT], sink_delay_min[PORT])),
              vc: int'(out_flit.vc)});
      end

      // credit returns, one per VC and cycle
      freed = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int entry = 0; entry < pending.size(); entry++) begin
          if (pending[entry].vc != vc || pending[entry].due > cycle) continue;
          if (sink_hold[PORT][vc]) begin
            if (sink_release[PORT][vc] == 0) break;
            sink_release[PORT][vc]--;
          end
          pending.delete(entry);
          freed[vc] = 1'b1;
          credit_returned(PORT, vc);
          if (trace)
            $display("%0d: output %0d credit returned on VC %0d", cycle, PORT, vc);
          break;
        end
      end
      out_credit <= freed;

      // back-pressure
      if (stall > 0) begin
        stall--;
        out_ready <= 1'b0;
      end else if ($urandom_range(99) < sink_burst_pct[PORT]) begin
        stall = $urandom_range(24, 1);
        out_ready <= 1'b0;
      end else begin
        out_ready <= $urandom_range(99) < sink_ready_pct[PORT];
      end
    end
  end

endmodule
