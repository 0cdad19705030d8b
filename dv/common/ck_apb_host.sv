// APB requester with read and write tasks and checks of the slave's reset behaviour.
module ck_apb_host
  import ck_pkg::*;
#(
    parameter type apb_req_t = ck_apb_req_t,
    parameter type apb_rsp_t = ck_apb_rsp_t,
    parameter int unsigned NODE = 0,
    parameter int unsigned TIMEOUT = 2000,
    parameter int unsigned SETTLE = 8,  // edges after rst_n rises from which the wait states are fixed
    parameter int unsigned READ_WAITS = 1  // wait states of every read once settled, none on writes
) (
    input  logic     clk,
    input  logic     rst_n,
    output apb_req_t apb_req,
    input  apb_rsp_t apb_rsp
);

  int unsigned     errors;
  int unsigned     node_id = NODE;  // set at time zero where one build serves many nodes
  int unsigned     accesses;
  longint unsigned cycle;
  bit              busy;
  time             release_time;
  longint unsigned out_of_reset;  // rising edges with rst_n high
  int unsigned     wait_states;  // of the last access
  int unsigned     total_wait_states;

  initial begin
    apb_req = '0;
    cycle   = 0;
    out_of_reset = 0;
    busy    = 0;
    release_time = '1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_of_reset <= rst_n ? out_of_reset + 1 : 0;
  end

  function automatic void fail(input string what);
    errors++;
    $display("%%Error: ck_apb_host%0d cycle %0d: %s", node_id, cycle, what);
  endfunction

  // One access, setup then access phase. It may start while the slave is in reset, which the
  // slave must then hold off until its reset sequence ends.
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int unsigned waited;
    bit          settled;
    while (busy) @(posedge clk);
    busy = 1;
    // An access that follows another in the same time step waits one cycle, because Verilator
    // may apply the previous access's release after this access's setup.
    if (release_time == $time) @(posedge clk);
    apb_req.paddr   <= addr;
    apb_req.pprot   <= '0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= write;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    settled = out_of_reset >= SETTLE;
    apb_req.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        fail($sformatf("no PREADY within %0d cycles at %h", TIMEOUT, addr));
        break;
      end
    end while (apb_rsp.pready !== 1'b1);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    accesses++;
    check_completion(write, addr, rdata, slverr, waited - 1,
                     settled && out_of_reset >= SETTLE + waited);
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= 1'b0;
    release_time = $time;
    busy = 0;
  endtask

  // The slave inserts no wait state once out of reset, and an unmapped read returns zero.
  function automatic void check_completion(input logic write, input logic [APB_ADDR_W-1:0] addr,
                                           input logic [APB_DATA_W-1:0] rdata,
                                           input logic slverr, input int unsigned waits,
                                           input bit settled);
    wait_states = waits;
    total_wait_states += waits;
    if (settled && waits != (write ? 0 : READ_WAITS))
      fail($sformatf("%0d wait states on a %s at %h", waits, write ? "write" : "read", addr));
    if ($isunknown(slverr)) fail($sformatf("PSLVERR unknown at %h", addr));
    if (!write && !$isunknown(slverr) && slverr && rdata !== '0)
      fail($sformatf("read at %h with PSLVERR returns %h", addr, rdata));
    if (!write && $isunknown(rdata)) fail($sformatf("read data unknown at %h", addr));
  endfunction

  // Accesses with no idle cycle between them: each access phase that completes is followed at
  // once by the setup phase of the next, with PSEL held high.
  task automatic back_to_back(input int unsigned count, input logic write[16],
                              input logic [APB_ADDR_W-1:0] addr[16],
                              input logic [APB_DATA_W-1:0] wdata[16], input logic [3:0] strb[16],
                              output logic [APB_DATA_W-1:0] rdata[16], output logic slverr[16]);
    while (busy) @(posedge clk);
    busy = 1;
    if (release_time == $time) @(posedge clk);
    for (int k = 0; k < int'(count); k++) begin
      int unsigned waited;
      bit          settled;
      apb_req.paddr   <= addr[k];
      apb_req.pprot   <= '0;
      apb_req.psel    <= 1'b1;
      apb_req.penable <= 1'b0;
      apb_req.pwrite  <= write[k];
      apb_req.pwdata  <= wdata[k];
      apb_req.pstrb   <= write[k] ? strb[k] : 4'h0;
      @(posedge clk);
      settled = out_of_reset >= SETTLE;
      apb_req.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > TIMEOUT) begin
          fail($sformatf("no PREADY within %0d cycles at %h", TIMEOUT, addr[k]));
          break;
        end
      end while (apb_rsp.pready !== 1'b1);
      rdata[k]  = apb_rsp.prdata;
      slverr[k] = apb_rsp.pslverr;
      accesses++;
      check_completion(write[k], addr[k], rdata[k], slverr[k], waited - 1,
                       settled && out_of_reset >= SETTLE + waited);
    end
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= 1'b0;
    release_time = $time;
    busy = 0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_error = 0);
    logic [APB_DATA_W-1:0] unused;
    logic                  slverr;
    access (1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr !== expect_error) begin
      fail($sformatf("write %h: PSLVERR %b, expected %b", addr, slverr, expect_error));
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 0);
    logic slverr;
    access (1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr !== expect_error) begin
      fail($sformatf("read %h: PSLVERR %b, expected %b", addr, slverr, expect_error));
    end
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] expected,
                            input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("read %h: %h, expected %h under mask %h", addr, data, expected, mask));
    end
  endtask

  // No access may complete while the slave's reset input is asserted.
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) begin
      fail("access completed while the slave is in reset");
    end
  end

endmodule
