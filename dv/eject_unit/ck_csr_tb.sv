// Unit smoke testbench of ck_csr: register map, strobes, counters, interrupt and errors.
module ck_csr_tb;
  import ck_pkg::*;

`ifdef CK_REDUCED
  localparam ck_cfg_t CFG = ck_reduced_pkg::CK_CSR_REDUCED_CFG;
`else
  localparam ck_cfg_t CFG = CK_CFG_DEFAULT;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ck_apb_req_t apb_req;
  ck_apb_rsp_t apb_rsp;
  ck_route_cfg_t route_cfg;
  ck_ni_cfg_t ni_cfg;
  logic [NUM_LINKS-1:0] link_enable;
  ck_link_status_t [NUM_LINKS-1:0] link_status;
  ck_sconn_t [CFG.send_conns-1:0] sconn;
  logic sconn_reset;
  logic [CONN_W-1:0] sconn_reset_idx;
  ck_rconn_t [CFG.recv_conns-1:0] rconn;
  logic rconn_reset;
  logic [CONN_W-1:0] rconn_reset_idx;
  logic cfg_written;
  ck_link_evt_t [NUM_LINKS-1:0] link_evt;
  ck_router_evt_t [NUM_PORTS-1:0] router_evt;
  ck_inject_evt_t inject_evt;
  ck_eject_evt_t eject_evt;
  ck_pwr_cfg_t pwr_cfg;
  ck_pwr_state_e [NUM_PORTS-1:0] pwr_state;
  ck_pwr_evt_t [NUM_PORTS-1:0] pwr_evt;
  logic irq;

  ck_csr #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .route_cfg      (route_cfg),
      .ni_cfg         (ni_cfg),
      .link_enable    (link_enable),
      .link_status    (link_status),
      .sconn          (sconn),
      .sconn_reset    (sconn_reset),
      .sconn_reset_idx(sconn_reset_idx),
      .rconn          (rconn),
      .rconn_reset    (rconn_reset),
      .rconn_reset_idx(rconn_reset_idx),
      .cfg_written    (cfg_written),
      .link_evt       (link_evt),
      .router_evt     (router_evt),
      .inject_evt     (inject_evt),
      .eject_evt      (eject_evt),
      .pwr_cfg        (pwr_cfg),
      .pwr_state      (pwr_state),
      .pwr_evt        (pwr_evt),
      .irq            (irq)
  );

  int errors = 0;
  int sconn_resets = 0;
  int last_sconn_reset = -1;
  int rconn_resets = 0;
  int last_rconn_reset = -1;
  int writes_seen = 0;

  task automatic fail(string text);
    $display("%%Error: %s", text);
    errors++;
  endtask

  // Register map values, and the wait states of a read and of a write
  localparam logic [31:0] ID_VALUE = 32'h434B_0009;
  localparam int unsigned READ_WAITS = 1;
  localparam int unsigned WRITE_WAITS = 0;

  // Rising edges since time zero, read before this edge's update by every process at the edge
  int unsigned edge_count = 0;
  int unsigned last_done_edge;  // edge that completed the last access
  time release_time = '1;

  always @(posedge clk) edge_count <= edge_count + 1;

  // APB MASTER
  task automatic apb_access(input logic [15:0] addr, input bit write, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited;
    // An access that follows another in the same time step waits a cycle, because Verilator
    // may apply the previous release after this setup.
    if (release_time == $time) @(posedge clk);
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= write;
    apb_req.pwdata  <= data;
    apb_req.pstrb   <= write ? strb : 4'h0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_rsp.pready && waited < 20);
    last_done_edge = edge_count;
    if (!apb_rsp.pready) fail($sformatf("no PREADY at %h", addr));
    else if (waited - 1 != (write ? WRITE_WAITS : READ_WAITS))
      fail($sformatf("%0d wait states at %s %h", waited - 1, write ? "write" : "read", addr));
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    release_time = $time;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input bit error = 1'b0);
    logic [31:0] rdata;
    bit slverr;
    apb_access(addr, 1'b1, data, strb, rdata, slverr);
    if (slverr != error) fail($sformatf("write %h: pslverr %0d", addr, slverr));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected,
                          input bit error = 1'b0);
    logic [31:0] rdata;
    bit slverr;
    apb_access(addr, 1'b0, '0, '0, rdata, slverr);
    if (slverr != error) fail($sformatf("read %h: pslverr %0d", addr, slverr));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // EVENT PULSES
  task automatic pulse_link(input int link, input int kind);
    link_evt[link] <= ck_link_evt_t'(8'h80 >> kind);
    @(posedge clk);
    link_evt[link] <= '0;
    @(posedge clk);
  endtask

  // One cycle of drop_pkt, cleared while the caller goes on
  task automatic drop_pkt_pulse();
    eject_evt.drop_pkt <= 1'b1;
    fork
      begin
        @(posedge clk);
        eject_evt.drop_pkt <= 1'b0;
      end
    join_none
  endtask

  always @(posedge clk) begin
    if (rst_n && sconn_reset) begin
      sconn_resets++;
      last_sconn_reset = int'(sconn_reset_idx);
    end
    if (rst_n && rconn_reset) begin
      rconn_resets++;
      last_rconn_reset = int'(rconn_reset_idx);
    end
    if (rst_n && cfg_written) writes_seen++;
  end


  // FIRST ACCESS AFTER RESET
  // Counters and connection tables, one address per reset, read by an access that is offered in
  // reset and held until the slave takes it. Reset values are those of the register map.
  localparam int unsigned RELEASE_LIMIT = 6;  // edges from rst_n rising to a held access
  logic [15:0] first_addresses[$];
  bit traffic_on = 0;

  function automatic void list_first_addresses();
    for (int l = 0; l < NUM_LINKS; l++)
      for (int c = 0; c < 8; c++) first_addresses.push_back(16'h800 + 16'(32 * l + 4 * c));
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < 3; c++) first_addresses.push_back(16'hA00 + 16'(16 * p + 4 * c));
    for (int c = 0; c < 13; c++) first_addresses.push_back(16'hB00 + 16'(4 * c));
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < 3; c++) first_addresses.push_back(16'hC00 + 16'(16 * p + 4 * c));
    for (int i = 0; i < 64; i++) begin
      if (i < CFG.send_conns) begin
        first_addresses.push_back(16'h100 + 16'(8 * i));
        first_addresses.push_back(16'h104 + 16'(8 * i));
      end
      if (i < CFG.recv_conns) begin
        first_addresses.push_back(16'h300 + 16'(8 * i));
        first_addresses.push_back(16'h304 + 16'(8 * i));
      end
    end
  endfunction

  function automatic bit is_counter(input logic [15:0] addr);
    return addr >= 16'h800;
  endfunction

  // Random event pulses on every source while traffic_on is set
  task automatic drive_events();
    forever begin
      @(posedge clk);
      if (traffic_on) begin
        ck_link_evt_t   [NUM_LINKS-1:0] links;
        ck_router_evt_t [NUM_PORTS-1:0] routers;
        ck_pwr_evt_t    [NUM_PORTS-1:0] pwrs;
        ck_eject_evt_t                  eject;
        for (int l = 0; l < NUM_LINKS; l++) links[l] = ck_link_evt_t'($urandom);
        for (int p = 0; p < NUM_PORTS; p++) begin
          routers[p] = ck_router_evt_t'($urandom);
          pwrs[p]    = ck_pwr_evt_t'($urandom);
        end
        link_evt   <= links;
        router_evt <= routers;
        pwr_evt    <= pwrs;
        inject_evt <= ck_inject_evt_t'($urandom);
        eject = ck_eject_evt_t'($urandom);
        if (eject.pkt_ejected == 2'd3) eject.pkt_ejected = 2'd2;
        eject_evt <= eject;
      end else begin
        link_evt   <= '0;
        router_evt <= '0;
        pwr_evt    <= '0;
        inject_evt <= '0;
        eject_evt  <= '0;
      end
    end
  endtask

  // Edges from the release until PREADY, at most 20
  task automatic edges_to_ready(output int edges);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!apb_rsp.pready && edges < 20);
  endtask

  // A read offered in reset, released after hold edges. It must not complete in reset, must
  // complete within RELEASE_LIMIT edges of the release, and must return the reset value.
  task automatic held_read(input logic [15:0] addr, input int hold, input string when);
    int edges;
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= 1'b0;
    apb_req.pwdata  <= '0;
    apb_req.pstrb   <= 4'h0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    repeat (hold) begin
      @(posedge clk);
      if (apb_rsp.pready) fail($sformatf("%s: PREADY in reset at %h", when, addr));
    end
    rst_n <= 1'b1;
    edges_to_ready(edges);
    if (!apb_rsp.pready) fail($sformatf("%s: read at %h never completed", when, addr));
    else if (edges > RELEASE_LIMIT)
      fail($sformatf("%s: read at %h completed %0d edges after the release", when, addr, edges));
    if (apb_rsp.pslverr) fail($sformatf("%s: read at %h gave PSLVERR", when, addr));
    if (apb_rsp.prdata !== 32'h0)
      fail($sformatf("%s: first read at %h gives %h, reset value 0", when, addr, apb_rsp.prdata));
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_first_cycle();
    int unsigned nonzero;
    list_first_addresses();
    nonzero = 0;
    fork
      drive_events();
    join_none
    foreach (first_addresses[k]) begin
      logic [15:0] addr;
      logic [31:0] data;
      bit          slverr;
      addr = first_addresses[k];

      // Reset alone
      @(posedge clk);
      rst_n <= 1'b0;
      held_read(addr, $urandom_range(4, 1), "after reset");

      // Reset in mid-traffic: events on every source, and for a table entry a write that the
      // reset cuts in its access phase after an earlier write has landed.
      traffic_on = 1;
      repeat ($urandom_range(30, 10)) @(posedge clk);
      if (is_counter(addr)) begin
        apb_access(addr, 1'b0, '0, '0, data, slverr);
        if (data != 0) nonzero++;
      end else begin
        wr(addr, 32'hFFFF_FFFF);
        apb_access(addr, 1'b0, '0, '0, data, slverr);
        if (data != 0) nonzero++;
        apb_req.paddr   <= addr;
        apb_req.pwrite  <= 1'b1;
        apb_req.pwdata  <= $urandom;
        apb_req.pstrb   <= 4'hF;
        apb_req.psel    <= 1'b1;
        apb_req.penable <= 1'b0;
        @(posedge clk);
        apb_req.penable <= 1'b1;
      end
      @(negedge clk);
      rst_n = 1'b0;
      traffic_on = 0;
      @(posedge clk);
      apb_req.psel    <= 1'b0;
      apb_req.penable <= 1'b0;
      @(posedge clk);
      held_read(addr, $urandom_range(4, 1), "after a reset in traffic");
    end
    $display("%0d addresses read first after each reset, %0d of them nonzero before the second",
             first_addresses.size(), nonzero);
    // Nearly every counter sees an event, and every table entry takes the write.
    if (nonzero < first_addresses.size() - 8)
      fail($sformatf("only %0d addresses held a value before the reset in traffic", nonzero));
  endtask

  // DROP COUNTS
  // drop_pkt carries up to three packets a cycle. The bench keeps what it drove at each edge. An
  // event driven at edge e is counted at edge e + 2, a read completing at edge a returns the
  // events driven up to edge a - 5, and a clearing write completing at edge a keeps those
  // driven from edge a - 2 on.
  localparam int unsigned DROP_EDGES = 1 << 16;
  localparam logic [15:0] DROP_CNT = 16'hB00 + 16'(4 * 5);
  localparam logic [31:0] DROP_IRQ = 32'h0000_0080;
  byte unsigned drops_at[DROP_EDGES];
  bit drops_on = 0;
  int drop_mode = 0;  // 0 random 0 to 3, 1 random 2 or 3, 2 always 3

  task automatic drive_drops();
    forever begin
      @(posedge clk);
      if (drops_on) begin
        logic [1:0] count;
        unique case (drop_mode)
          0: count = 2'($urandom_range(3, 0));
          1: count = 2'($urandom_range(3, 2));
          default: count = 2'd3;
        endcase
        eject_evt.drop_pkt <= count;
        drops_at[edge_count] = 8'(count);
      end else begin
        eject_evt.drop_pkt <= 2'd0;
      end
    end
  endtask

  function automatic logic [31:0] drops_between(input int unsigned first, input int unsigned last);
    logic [31:0] total = 0;
    for (int unsigned e = first; e <= last && e < DROP_EDGES; e++) total += 32'(drops_at[e]);
    return total;
  endfunction

  task automatic test_drop_count();
    logic [31:0] data;
    bit slverr;
    int unsigned cleared_from;
    int unsigned reads;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    wr(16'h028, DROP_IRQ);

    // Two, then three, in a single cycle
    for (int count = 2; count <= 3; count++) begin
      wr(DROP_CNT, 32'h0);
      cleared_from = last_done_edge - 2;
      @(posedge clk);
      eject_evt.drop_pkt <= 2'(count);
      drops_at[edge_count] = 8'(count);
      @(posedge clk);
      eject_evt.drop_pkt <= 2'd0;
      repeat (3) @(posedge clk);
      if (!irq) fail($sformatf("no interrupt after %0d drops in one cycle", count));
      rd_check(DROP_CNT, drops_between(cleared_from, edge_count));
      rd_check(DROP_CNT, 32'(count));
      rd_check(16'h024, DROP_IRQ);
      wr(16'h024, DROP_IRQ);
      rd_check(16'h024, 32'h0);
    end

    // Every cycle for a while, at each mode, with reads, clears and interrupt clears inside
    fork
      drive_drops();
    join_none
    for (int mode = 2; mode >= 0; mode--) begin
      wr(DROP_CNT, 32'h0);
      cleared_from = last_done_edge - 2;
      drop_mode = mode;
      drops_on  = 1;
      reads = 0;
      for (int k = 0; k < 60; k++) begin
        int unsigned choice;
        choice = $urandom_range(9, 0);
        repeat ($urandom_range(6, 0)) @(posedge clk);
        if (choice == 0) begin
          wr(DROP_CNT, 32'h0);
          cleared_from = last_done_edge - 2;
        end else if (choice == 1) begin
          // The drop counted at the clearing edge keeps the bit set.
          wr(16'h024, DROP_IRQ);
          @(negedge clk);
          if (!irq && drop_mode != 0) fail("interrupt cleared with drops in every cycle");
        end else begin
          apb_access(DROP_CNT, 1'b0, '0, '0, data, slverr);
          reads++;
          if (data !== drops_between(cleared_from, last_done_edge - 5))
            fail($sformatf("mode %0d: drop count %0d, expected %0d", mode, data,
                           drops_between(cleared_from, last_done_edge - 5)));
        end
      end
      drops_on = 0;
      repeat (4) @(posedge clk);
      rd_check(DROP_CNT, drops_between(cleared_from, edge_count));
      if (!irq) fail($sformatf("mode %0d: no interrupt after the drops", mode));
      wr(16'h024, DROP_IRQ);
      rd_check(16'h024, 32'h0);
      $display("mode %0d: %0d reads, %0d drops since the last clear", mode, reads,
               drops_between(cleared_from, edge_count));
    end
    if (edge_count >= DROP_EDGES) fail("drop test ran past the recorded edges");
  endtask

  // BACK-TO-BACK ACCESSES AND RESET IN A TRANSFER
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;   // write data, or expected read data
    bit          error;
  } xfer_t;

  task automatic run_b2b(input xfer_t list[$], input string tag);
    foreach (list[k]) begin
      int waited;
      apb_req.paddr   <= list[k].addr;
      apb_req.pwrite  <= list[k].write;
      apb_req.pwdata  <= list[k].data;
      apb_req.pstrb   <= list[k].write ? 4'hF : 4'h0;
      apb_req.psel    <= 1'b1;
      apb_req.penable <= 1'b0;
      @(posedge clk);
      if (apb_rsp.pready) fail($sformatf("%s %0d: PREADY in setup", tag, k));
      apb_req.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!apb_rsp.pready && waited < 20);
      if (waited - 1 != (list[k].write ? 0 : 1))
        fail($sformatf("%s %0d: %0d wait states", tag, k, waited - 1));
      if (apb_rsp.pslverr !== list[k].error)
        fail($sformatf("%s %0d: pslverr %b", tag, k, apb_rsp.pslverr));
      if (!list[k].write && apb_rsp.prdata !== list[k].data)
        fail($sformatf("%s %0d: read %h gives %h, expected %h", tag, k, list[k].addr,
                       apb_rsp.prdata, list[k].data));
    end
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    release_time = $time;
  endtask

  task automatic test_b2b();
    xfer_t list[$];
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    list = '{
      '{1, 16'h004, 32'h0001_0203, 0},
      '{0, 16'h004, 32'h0001_0203, 0},
      '{1, 16'h004, 32'h0004_0506, 0},
      '{0, 16'h004, 32'h0004_0506, 0},
      '{0, 16'h000, ID_VALUE, 0},
      '{0, 16'h02C, 32'h0, 1},
      '{1, 16'h02C, 32'hFFFF_FFFF, 1},
      '{0, 16'h004, 32'h0004_0506, 0},
      '{1, 16'h028, 32'h0000_1FFF, 0},
      '{0, 16'h028, 32'h0000_1FFF, 0},
      '{0, 16'h024, 32'h0, 0},
      '{1, 16'h104, 32'h000A_102A, 0},
      '{0, 16'h104, 32'h000A_102A, 0},
      '{0, 16'h100, 32'h0, 0},
      '{1, 16'h300, 32'h8004_0506, 0},
      '{0, 16'h300, 32'h8004_0506, 0},
      '{0, 16'hB14, 32'h0, 0},
      '{1, 16'hB14, 32'h0, 0},
      '{0, 16'h008, 32'h0001_0101, 0}
    };
    run_b2b(list, "b2b");

    // reset in each cycle of a read and of a write, access held through it
    for (int write = 0; write < 2; write++) begin
      for (int at = 0; at < 3; at++) begin
        int edges;
        wr(16'h004, 32'h0001_0203);
        @(posedge clk);
        apb_req.paddr   <= 16'h004;
        apb_req.pwrite  <= 1'(write);
        apb_req.pwdata  <= 32'h0007_0809;
        apb_req.pstrb   <= write ? 4'hF : 4'h0;
        apb_req.psel    <= 1'b1;
        apb_req.penable <= 1'b0;
        // at 0: reset in the setup cycle, 1: first access cycle, 2: second access cycle
        if (at == 0) begin
          @(negedge clk);
          rst_n = 1'b0;
          @(posedge clk);
          apb_req.penable <= 1'b1;
        end else begin
          @(posedge clk);
          apb_req.penable <= 1'b1;
          repeat (at) @(negedge clk);
          rst_n = 1'b0;
        end
        repeat (3) begin
          @(posedge clk);
          if (apb_rsp.pready) fail($sformatf("reset %0d/%0d: PREADY in reset", write, at));
        end
        rst_n <= 1'b1;
        edges_to_ready(edges);
        if (edges > RELEASE_LIMIT)
          fail($sformatf("reset %0d/%0d: completed %0d edges after", write, at, edges));
        if (apb_rsp.pslverr) fail($sformatf("reset %0d/%0d: pslverr", write, at));
        if (!write && apb_rsp.prdata !== 32'h0)
          fail($sformatf("reset %0d/%0d: read %h, reset value 0", write, at, apb_rsp.prdata));
        apb_req.psel    <= 1'b0;
        apb_req.penable <= 1'b0;
        @(posedge clk);
        release_time = $time;
        rd_check(16'h004, write ? 32'h0007_0809 : 32'h0);
      end
    end
  endtask

  string test_name;

  initial begin
    apb_req = '0;
    link_status = '0;
    link_evt = '0;
    router_evt = '0;
    inject_evt = '0;
    eject_evt = '0;
    pwr_state = '{default: PWR_ON};
    pwr_evt = '0;
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (test_name == "first_cycle" || test_name == "drop_count" || test_name == "b2b") begin
      if (test_name == "first_cycle") test_first_cycle();
      else if (test_name == "b2b") test_b2b();
      else test_drop_count();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // no ready in reset, even with an access waiting
    apb_req.psel  <= 1'b1;
    apb_req.paddr <= 16'h000;
    repeat (3) @(posedge clk);
    apb_req.penable <= 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (apb_rsp.pready) fail("PREADY in reset");
    end
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);

    // reset values
    rd_check(16'h000, ID_VALUE);
    rd_check(16'h004, 32'h0);
    rd_check(16'h008, 32'h0001_0101);
    rd_check(16'h00C, 32'h0);
    rd_check(16'h014, 32'd4096);
    rd_check(16'h018, 32'h0);
    rd_check(16'h024, 32'h0);

    // read-write fields, unused bits read zero, one write pulse per write
    if (writes_seen != 0) fail("write pulse without a write");
    wr(16'h004, 32'hFFFF_FFFF);
    rd_check(16'h004, 32'h001F_1F1F);
    if (writes_seen != 1) fail($sformatf("%0d write pulses for one write", writes_seen));
    @(posedge clk);
    if (route_cfg.here != '{z: 5'd31, y: 5'd31, x: 5'd31}) fail("NODE output");
    wr(16'h008, 32'h0004_0302);
    rd_check(16'h008, 32'h0004_0302);
    wr(16'h008, 32'h0021_0000);  // 33 is illegal and ignored
    rd_check(16'h008, 32'h0004_0302);
    wr(16'h008, 32'h0020_0000, 4'b0100);
    rd_check(16'h008, 32'h0020_0302);
    @(posedge clk);
    if (route_cfg.ring[2] != 6'd32 || route_cfg.ring[0] != 6'd2) fail("RING output");
    wr(16'h00C, 32'h0001_0100);
    @(posedge clk);
    if (route_cfg.dateline[1] != 5'd1) fail("DATELINE output");
    wr(16'h010, 32'h1);
    @(posedge clk);
    if (!route_cfg.adaptive_en) fail("MODE output");
    wr(16'h014, 32'hFFFF_FFFF);
    rd_check(16'h014, 32'h001F_FFFF);
    wr(16'h018, 32'h0012_3456, 4'b0011);
    rd_check(16'h018, 32'h0000_3456);
    @(posedge clk);
    if (ni_cfg.msg_timeout != 24'h3456) fail("MSG_TIMEOUT output");
    wr(16'h01C, 32'h3F);
    @(posedge clk);
    if (link_enable != 6'h3F) fail("LINK_ENABLE output");
    rd_check(16'h040, 32'h0);
    if (pwr_cfg.idle != 16'd0) fail("PWR_IDLE reset output");
    wr(16'h040, 32'hABCD_1234);
    rd_check(16'h040, 32'h0000_1234);
    if (pwr_cfg.idle != 16'h1234) fail("PWR_IDLE output");
    wr(16'h040, 32'h0000_5600, 4'b0010);
    rd_check(16'h040, 32'h0000_5634);

    // read-only registers ignore writes without an error
    wr(16'h000, 32'h0);
    rd_check(16'h000, ID_VALUE);
    link_status[1] = '{partner_fresh: 1'b1, state: LINK_UP};
    link_status[5] = '{partner_fresh: 1'b0, state: LINK_TRAIN};
    rd_check(16'h020, 32'h0000_8000 | (32'h6 << 3));

    // connection tables
    wr(16'h100 + 8 * 5, 32'h8003_0201);
    wr(16'h104 + 8 * 5, 32'h000A_102A);
    rd_check(16'h100 + 8 * 5, 32'h8003_0201);
    rd_check(16'h104 + 8 * 5, 32'h000A_102A);
    @(posedge clk);
    if (!sconn[5].enable || sconn[5].dst !=
        '{z: 5'd3, y: 5'd2, x: 5'd1}
        || sconn[5].remote_conn != 6'h2A || sconn[5].window != 5'd16 || sconn[5].gen != 4'hA)
      fail("SCONN output");
    wr(16'h104 + 8 * 5, 32'h0000_1100);  // window 17 ignored
    rd_check(16'h104 + 8 * 5, 32'h0000_1000);
    wr(16'h300 + 8 * 63, 32'h8004_0506);
    wr(16'h304 + 8 * 63, 32'h0000_3B07);
    rd_check(16'h304 + 8 * 63, 32'h0000_3B07);
    @(posedge clk);
    if (!rconn[63].enable || rconn[63].src !=
        '{z: 5'd4, y: 5'd5, x: 5'd6}
        || rconn[63].remote_conn != 6'h3B || rconn[63].gen != 4'h7)
      fail("RCONN output");

    // last entries of both tables, written back to back
    wr(16'h100 + 8 * 63, 32'h8000_0001);
    wr(16'h104 + 8 * 63, 32'h0007_103F);
    wr(16'h300 + 8 * 63, 32'h8000_0001);
    wr(16'h304 + 8 * 63, 32'h0000_3F07);
    rd_check(16'h100 + 8 * 63, 32'h8000_0001);
    rd_check(16'h104 + 8 * 63, 32'h0007_103F);

    // connection resets
    wr(16'h030, 32'd17);
    wr(16'h034, 32'd42);
    wr(16'h034, 32'd43, 4'b0000);
    repeat (2) @(posedge clk);
    if (sconn_resets != 1 || last_sconn_reset != 17) fail("SCONN_RESET pulse");
    if (rconn_resets != 1 || last_rconn_reset != 42)
      fail($sformatf("RCONN_RESET pulse %0d %0d", rconn_resets, last_rconn_reset));
    rd_check(16'h030, 32'h0);

    // counters
    repeat (3) pulse_link(2, 2);
    rd_check(16'h800 + 16'h20 * 2 + 4 * 2, 32'd3);
    rd_check(16'h800 + 16'h20 * 2 + 4 * 7, 32'd0);
    router_evt[7].stall <= 1'b1;
    repeat (5) @(posedge clk);
    router_evt[7].stall <= 1'b0;
    @(posedge clk);
    rd_check(16'hA00 + 16'h10 * 7 + 4 * 2, 32'd5);
    eject_evt.pkt_ejected <= 2'd2;
    @(posedge clk);
    eject_evt.pkt_ejected <= 2'd1;
    @(posedge clk);
    eject_evt.pkt_ejected <= 2'd0;
    @(posedge clk);
    rd_check(16'hB00 + 4 * 4, 32'd3);
    wr(16'hB00 + 4 * 4, 32'h0);
    rd_check(16'hB00 + 4 * 4, 32'd0);
    wr(16'h800 + 16'h20 * 2 + 4 * 2, 32'h0, 4'b0000);
    rd_check(16'h800 + 16'h20 * 2 + 4 * 2, 32'd3);

    // interrupt
    rd_check(16'h024, 32'h0);  // replay is counted but raises no interrupt
    if (irq) fail("irq without enable");
    eject_evt.drop_pkt <= 1'b1;
    @(posedge clk);
    eject_evt.drop_pkt <= 1'b0;
    @(posedge clk);
    rd_check(16'h024, 32'h0000_0080);
    wr(16'h028, 32'h0000_0080);
    @(posedge clk);
    if (!irq) fail("irq with status and enable");
    wr(16'h024, 32'h0000_0080);
    @(posedge clk);
    if (irq) fail("irq after clearing");
    rd_check(16'h024, 32'h0);
    rd_check(16'hB00 + 4 * 5, 32'd1);

    // rendezvous counters
    eject_evt.rts_received <= 1'b1;
    repeat (3) @(posedge clk);
    eject_evt.rts_received <= 1'b0;
    eject_evt.data_drop <= 1'b1;
    @(posedge clk);
    eject_evt.data_drop <= 1'b0;
    @(posedge clk);
    rd_check(16'hB00 + 4 * 10, 32'd3);
    rd_check(16'hB00 + 4 * 11, 32'd1);
    rd_check(16'h024, 32'h0);
    inject_evt.cts_drop <= 1'b1;
    @(posedge clk);
    inject_evt.cts_drop <= 1'b0;
    @(posedge clk);
    rd_check(16'hB00 + 4 * 12, 32'd1);
    rd_check(16'h024, 32'h0000_0080);
    wr(16'h024, 32'h0000_0080);
    rd_check(16'h024, 32'h0);

    // an event signalled in the setup cycle of a clearing write reaches the counter and the
    // status bit in its access cycle, so it is counted after the clear and keeps the bit set
    @(posedge clk);
    drop_pkt_pulse();
    wr(16'hB00 + 4 * 5, 32'h0);
    rd_check(16'hB00 + 4 * 5, 32'd1);
    wr(16'h024, 32'h0000_0080);
    rd_check(16'h024, 32'h0);
    @(posedge clk);
    drop_pkt_pulse();
    wr(16'h024, 32'h0000_0080);
    rd_check(16'h024, 32'h0000_0080);
    wr(16'h024, 32'h0000_0080);
    rd_check(16'h024, 32'h0);
    rd_check(16'hB00 + 4 * 5, 32'd2);

    // power state and counters
    rd_check(16'h044, 32'h0);
    pwr_state[0] = PWR_LOW;
    pwr_state[3] = PWR_WAKE;
    pwr_state[7] = PWR_ENTRY;
    rd_check(16'h044, 32'h1000_3002);
    wr(16'h044, 32'hFFFF_FFFF);
    rd_check(16'h044, 32'h1000_3002);
    pwr_evt[4].entry <= 1'b1;
    @(posedge clk);
    pwr_evt[4].wake <= 1'b1;
    @(posedge clk);
    pwr_evt[4] <= '0;
    pwr_evt[1].wake_error <= 1'b1;
    @(posedge clk);
    pwr_evt[1] <= '0;
    @(posedge clk);
    rd_check(16'hC00 + 16'h10 * 4 + 4 * 0, 32'd2);
    rd_check(16'hC00 + 16'h10 * 4 + 4 * 1, 32'd1);
    rd_check(16'hC00 + 16'h10 * 4 + 4 * 2, 32'd0);
    rd_check(16'hC00 + 16'h10 * 1 + 4 * 2, 32'd1);
    rd_check(16'hC00 + 16'h10 * 7 + 4 * 0, 32'd0);
    rd_check(16'h024, 32'h0000_1000);
    wr(16'h028, 32'h0000_1000);
    @(posedge clk);
    if (!irq) fail("irq on wake_error");
    wr(16'h024, 32'h0000_1000);
    @(posedge clk);
    if (irq) fail("irq after clearing wake_error");
    wr(16'hC00 + 16'h10 * 4, 32'h0);
    rd_check(16'hC00 + 16'h10 * 4, 32'd0);
    rd_check(16'hC00 + 16'h10 * 4 + 4 * 1, 32'd1);
    pwr_state = '{default: PWR_ON};

    // unmapped addresses
    rd_check(16'h02C, 32'h0, 1'b1);
    rd_check(16'h048, 32'h0, 1'b1);
    rd_check(16'hC0C, 32'h0, 1'b1);
    rd_check(16'hC80, 32'h0, 1'b1);
    rd_check(16'hBFC, 32'h0, 1'b1);
    rd_check(16'h600, 32'h0, 1'b1);
    rd_check(16'hA0C, 32'h0, 1'b1);
    rd_check(16'hB34, 32'h0, 1'b1);
    rd_check(16'h8C0, 32'h0, 1'b1);
    rd_check(16'hFFFC, 32'h0, 1'b1);
    wr(16'h02C, 32'hFFFF_FFFF, 4'hF, 1'b1);
    rd_check(16'h004, 32'h001F_1F1F);

    // PADDR[1:0] ignored
    rd_check(16'h003, ID_VALUE);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #($test$plusargs("test=") ? 400000 : 20000);
    $display("%%Error: watchdog");
    $finish;
  end

endmodule
