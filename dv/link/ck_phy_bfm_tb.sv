// Self-test of the PHY model: latency, injected errors, loss of lock and low power.
module ck_phy_bfm_tb;
  import ck_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 20000;

  logic                        clk;
  logic                        rst_n;
  ck_phy_tx_t                  a_tx;
  ck_phy_rx_t                  a_rx;
  ck_phy_tx_t                  b_tx;
  ck_phy_rx_t                  b_rx;

  int unsigned                 errors;
  longint unsigned             cycle;
  longint unsigned             sent_cycle[$];
  logic            [PHY_W-1:0] sent_word [$];

  ck_phy_bfm #(
      .LATENCY(10)
  ) phy (
      .clk  (clk),
      .rst_n(rst_n),
      .a_tx (a_tx),
      .a_rx (a_rx),
      .b_tx (b_tx),
      .b_rx (b_rx)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic logic [PHY_W-1:0] pattern(input int unsigned n);
    return {9{n}};
  endfunction

  // SEND AND CHECK
  task automatic send_burst(input int unsigned count, input int unsigned start);
    for (int unsigned n = 0; n < count; n++) begin
      @(negedge clk);
      a_tx.valid = 1'b1;
      a_tx.word  = pattern(start + n);
    end
    @(negedge clk);
    a_tx.valid = 1'b0;
  endtask

  // Record words as they enter the cable and compare what leaves it.
  always @(posedge clk) begin
    if (rst_n && a_tx.valid) begin
      sent_cycle.push_back(cycle);
      sent_word.push_back(a_tx.word);
    end
  end

  int unsigned expect_latency = 10;
  int unsigned flips_seen;
  int unsigned received;
  logic checking = 1'b1;
  always @(posedge clk) begin
    if (rst_n && b_rx.valid && checking) begin
      logic [PHY_W-1:0] diff;
      if (sent_word.size() == 0) begin
        $display("ERROR: word out of nothing");
        errors++;
      end else begin
        if (cycle - sent_cycle[0] != longint'(expect_latency)) begin
          $display("ERROR: latency %0d, expected %0d", cycle - sent_cycle[0], expect_latency);
          errors++;
        end
        diff = sent_word[0] ^ b_rx.word;
        if (diff != '0) flips_seen += $countones(diff);
        void'(sent_word.pop_front());
        void'(sent_cycle.pop_front());
        received++;
      end
    end
  end

  initial begin
    a_tx  = '0;
    b_tx  = '0;
    // Reset falls after time zero, so every flop sees the edge whatever its initial value.
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    send_burst(20, 0);
    repeat (20) @(posedge clk);
    if (received != 20 || flips_seen != 0) begin
      $display("ERROR: plain burst, %0d received, %0d flipped bits", received, flips_seen);
      errors++;
    end

    @(negedge clk);
    phy.corrupt_word(0, 2, 5);
    phy.corrupt_word(0, 4, 287);
    send_burst(8, 100);
    repeat (20) @(posedge clk);
    if (flips_seen != 2 || phy.error_count[0] != 2) begin
      $display("ERROR: two corruptions gave %0d bits, %0d counted", flips_seen, phy.error_count[0]);
      errors++;
    end

    @(negedge clk);
    phy.set_latency(3);
    expect_latency = 3;
    send_burst(5, 200);
    repeat (10) @(posedge clk);

    // Loss of lock drops what arrives meanwhile
    @(negedge clk);
    checking = 1'b0;
    phy.drop_lock(0, 6);
    repeat (2) @(posedge clk);
    if (b_rx.lock) begin
      $display("ERROR: lock still high");
      errors++;
    end
    repeat (8) @(posedge clk);
    if (!b_rx.lock) begin
      $display("ERROR: lock did not return");
      errors++;
    end

    // Low power entry and wake
    @(negedge clk);
    a_tx.lp_req = 1'b1;
    repeat (8) @(posedge clk);
    if (!a_rx.lp_ack || b_rx.lock) begin
      $display("ERROR: low power not entered");
      errors++;
    end
    phy.set_wake_delay(12);
    @(negedge clk);
    a_tx.lp_req = 1'b0;
    repeat (3) @(posedge clk);
    if (!b_rx.wake_det) begin
      $display("ERROR: no wake detect");
      errors++;
    end
    repeat (14) @(posedge clk);
    if (a_rx.lp_ack || !b_rx.lock || b_rx.wake_det) begin
      $display("ERROR: wake did not finish");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
