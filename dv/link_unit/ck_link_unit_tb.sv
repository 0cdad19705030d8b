// Smoke testbench of two ck_link ends joined by the PHY model.
module ck_link_unit_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned VC_LIMIT = 2;  // packets out per VC, well inside the input's credits
  localparam int unsigned WATCHDOG = 400_000;

  logic                                                           clk;
  logic                                                           phy_rst_n;
  logic            [NUM_SIDES-1:0]                                rst_n;
  logic            [NUM_SIDES-1:0]                                enable;

  ck_phy_tx_t      [NUM_SIDES-1:0]                                phy_tx;
  ck_phy_rx_t      [NUM_SIDES-1:0]                                phy_rx;
  logic            [NUM_SIDES-1:0]                                tx_valid;
  ck_flit_t        [NUM_SIDES-1:0]                                tx_flit;
  logic            [NUM_SIDES-1:0]                                tx_ready;
  logic            [NUM_SIDES-1:0][NUM_VCS-1:0][CREDIT_CNT_W-1:0] tx_credit;
  logic            [NUM_SIDES-1:0]                                tx_restart;
  logic            [NUM_SIDES-1:0]                                tx_load;
  logic            [NUM_SIDES-1:0][NUM_VCS-1:0][       OCC_W-1:0] tx_load_count;
  logic            [NUM_SIDES-1:0]                                rx_valid;
  ck_flit_t        [NUM_SIDES-1:0]                                rx_flit;
  logic            [NUM_SIDES-1:0]                                rx_free_valid;
  ck_vc_t          [NUM_SIDES-1:0]                                rx_free_vc;
  logic            [NUM_SIDES-1:0][NUM_VCS-1:0][       OCC_W-1:0] rx_occupancy;
  ck_link_status_t [NUM_SIDES-1:0]                                status;
  ck_link_evt_t    [NUM_SIDES-1:0]                                evt;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_link
    ck_link u_link (
        .clk          (clk),
        .rst_n        (rst_n[side]),
        .enable       (enable[side]),
        .status       (status[side]),
        .phy_tx       (phy_tx[side]),
        .phy_rx       (phy_rx[side]),
        .tx_valid     (tx_valid[side]),
        .tx_flit      (tx_flit[side]),
        .tx_ready     (tx_ready[side]),
        .tx_credit    (tx_credit[side]),
        .tx_restart   (tx_restart[side]),
        .tx_load      (tx_load[side]),
        .tx_load_count(tx_load_count[side]),
        .rx_valid     (rx_valid[side]),
        .rx_flit      (rx_flit[side]),
        .rx_free_valid(rx_free_valid[side]),
        .rx_free_vc   (rx_free_vc[side]),
        .rx_occupancy (rx_occupancy[side]),
        .evt          (evt[side])
    );
  end

  ck_phy_bfm #(
      .LATENCY(20)
  ) u_phy (
      .clk  (clk),
      .rst_n(phy_rst_n),
      .a_tx (phy_tx[0]),
      .a_rx (phy_rx[0]),
      .b_tx (phy_tx[1]),
      .b_rx (phy_rx[1])
  );

  // SOURCES
  // Header bits 191:184 hold the sender's epoch, 183:176 the VC, 175:144 the packet number and
  // 143:128 the payload length.
  int unsigned        outstanding[NUM_SIDES] [NUM_VCS];
  int unsigned        sent       [NUM_SIDES] [NUM_VCS];
  int unsigned        epoch      [NUM_SIDES];
  int unsigned        to_send    [NUM_SIDES];
  int unsigned        gap_one_in;
  bit                 src_active [NUM_SIDES];
  int unsigned        flit_left  [NUM_SIDES];
  int unsigned        flit_index [NUM_SIDES];
  logic        [63:0] packet_id  [NUM_SIDES];

  function automatic logic [FLIT_W-1:0] payload(input logic [63:0] id, input int unsigned index);
    logic [FLIT_W-1:0] data;
    for (int word = 0; word < FLIT_W / 32; word++)
    data[32*word+:32] = 32'(id) * 32'h9E37_79B9 + 32'(index * 131 + word);
    return data;
  endfunction

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_src
    always @(posedge clk) begin
      if (!rst_n[side]) begin
        tx_valid[side] <= 1'b0;
        src_active[side] = 1'b0;
        for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] = 0;
      end else begin
        // credits back
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (tx_credit[side][vc] > outstanding[side][vc]) begin
            $error("side %0d vc %0d credit %0d above outstanding %0d", side, vc,
                   tx_credit[side][vc], outstanding[side][vc]);
          end else begin
            outstanding[side][vc] -= tx_credit[side][vc];
          end
        end
        // A header offered and not taken was granted but has not started, so it stays counted.
        if (tx_restart[side]) begin
          for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] = 0;
          if (tx_valid[side] && tx_flit[side].head && !tx_ready[side])
            outstanding[side][tx_flit[side].vc] = 1;
        end
        if (tx_load[side])
          for (int vc = 0; vc < NUM_VCS; vc++) outstanding[side][vc] += tx_load_count[side][vc];

        if (tx_valid[side] && tx_ready[side]) begin
          if (flit_left[side] == 0) src_active[side] = 1'b0;
        end
        if (!tx_valid[side] || tx_ready[side]) begin
          tx_valid[side] <= 1'b0;
          if (!src_active[side] && to_send[side] != 0) begin
            int unsigned vc;
            vc = $urandom_range(NUM_VCS - 1, 0);
            if (outstanding[side][vc] < VC_LIMIT) begin
              ck_hdr_flit_t header;
              int unsigned  len;
              len = $urandom_range(MAX_PAYLOAD, 0);
              header = ck_hdr_flit_t'(payload(64'(sent[side][vc]), 99));
              header.hdr.route.len = LEN_W'(len);
              packet_id[side] = {8'(epoch[side]), 8'(vc), 32'(sent[side][vc]), 16'(len)};
              header[191:128] = packet_id[side];
              sent[side][vc]++;
              outstanding[side][vc]++;
              to_send[side]--;
              src_active[side] = 1'b1;
              flit_left[side]  = len;
              flit_index[side] = 0;
              tx_valid[side] <= 1'b1;
              tx_flit[side] <= '{
                  head: 1'b1,
                  tail: len == 0,
                  poison: 1'b0,
                  vc: ck_vc_t'(vc),
                  data: header
              };
            end
          end else if (src_active[side] && flit_left[side] != 0
                       && (gap_one_in == 0 || $urandom_range(
                  gap_one_in - 1, 0
              ) != 0)) begin
            tx_valid[side] <= 1'b1;
            tx_flit[side].head <= 1'b0;
            tx_flit[side].tail <= flit_left[side] == 1;
            tx_flit[side].data <= payload(packet_id[side], flit_index[side]);
            flit_left[side]--;
            flit_index[side]++;
          end
        end
      end
    end
  end

  // SINKS
  int unsigned            received   [NUM_SIDES] [NUM_VCS];
  int                     last_number[NUM_SIDES] [NUM_VCS];
  int unsigned            last_epoch [NUM_SIDES] [NUM_VCS];
  int unsigned            held       [NUM_SIDES] [NUM_VCS];
  int unsigned            poisoned   [NUM_SIDES];
  int unsigned            errors;
  bit                     allow_loss;
  logic            [63:0] rx_id      [NUM_SIDES] [NUM_VCS];
  int unsigned            rx_index   [NUM_SIDES] [NUM_VCS];
  bit                     rx_open    [NUM_SIDES] [NUM_VCS];
  int unsigned            free_queue [NUM_SIDES] [      $];
  longint unsigned        free_time  [NUM_SIDES] [      $];
  longint unsigned        cycle;

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_sink
    always @(posedge clk) begin
      if (!rst_n[side]) begin
        rx_free_valid[side] <= 1'b0;
        rx_occupancy[side]  <= '0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          held[side][vc] = 0;
          rx_open[side][vc] = 1'b0;
        end
        free_queue[side].delete();
        free_time[side].delete();
      end else begin
        if (rx_free_valid[side]) held[side][rx_free_vc[side]]--;
        rx_free_valid[side] <= 1'b0;
        if (free_queue[side].size() != 0 && free_time[side][0] <= cycle) begin
          rx_free_valid[side] <= 1'b1;
          rx_free_vc[side] <= ck_vc_t'(free_queue[side].pop_front());
          void'(free_time[side].pop_front());
        end

        if (rx_valid[side]) begin
          ck_flit_t flit;
          int unsigned vc;
          flit = rx_flit[side];
          vc   = flit.vc;
          if (flit.head) begin
            int unsigned number;
            int unsigned sender_epoch;
            if (rx_open[side][vc]) begin
              $error("side %0d vc %0d header inside a packet", side, vc);
              errors++;
            end
            rx_id[side][vc] = flit.data[191:128];
            sender_epoch = flit.data[191:184];
            number = flit.data[175:144];
            if (flit.data[183:176] != 8'(vc)) begin
              $error("side %0d header on vc %0d names vc %0d", side, vc, flit.data[183:176]);
              errors++;
            end
            if (sender_epoch == last_epoch[side][vc]) begin
              if (number != last_number[side][vc] + 1 && !(allow_loss && number > last_number[side][vc] + 1)) begin
                $error("side %0d vc %0d packet %0d after %0d", side, vc, number,
                       last_number[side][vc]);
                errors++;
              end
            end
            last_epoch[side][vc] = sender_epoch;
            last_number[side][vc] = number;
            rx_index[side][vc] = 0;
            rx_open[side][vc] = 1'b1;
            held[side][vc]++;
            received[side][vc]++;
          end else begin
            if (!rx_open[side][vc]) begin
              $error("side %0d vc %0d payload outside a packet", side, vc);
              errors++;
            end
            if (!flit.poison && flit.data != payload(rx_id[side][vc], rx_index[side][vc])) begin
              $error("side %0d vc %0d payload %0d corrupted", side, vc, rx_index[side][vc]);
              errors++;
            end
            rx_index[side][vc]++;
          end
          if (flit.poison) begin
            poisoned[side]++;
            if (!allow_loss) begin
              $error("side %0d unexpected poison", side);
              errors++;
            end
          end
          if (flit.tail) begin
            if (rx_index[side][vc] != int'(rx_id[side][vc][15:0])) begin
              $error("side %0d vc %0d tail after %0d payload flits, header said %0d", side, vc,
                     rx_index[side][vc], rx_id[side][vc][15:0]);
              errors++;
            end
            rx_open[side][vc] = 1'b0;
            free_queue[side].push_back(vc);
            free_time[side].push_back(cycle + $urandom_range(30, 1));
          end
        end
        for (int vc = 0; vc < NUM_VCS; vc++) rx_occupancy[side][vc] <= OCC_W'(held[side][vc]);
      end
    end
  end

  // The occupancy register above lags the held count by one cycle, matching the rule that a
  // TRAIN word's occupancy and counters are sampled in the same cycle.

  // SEQUENCE
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = to_send[0] != 0 || to_send[1] != 0 || src_active[0] || src_active[1];
      for (int side = 0; side < NUM_SIDES; side++) begin
        busy |= free_queue[side].size() != 0;
        for (int vc = 0; vc < NUM_VCS; vc++) busy |= outstanding[side][vc] != 0;
      end
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      $error("traffic did not drain");
      errors++;
    end
  endtask

  task automatic check_all_delivered();
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (received[1-side][vc] != sent[side][vc]) begin
          $error("side %0d vc %0d sent %0d, partner received %0d", side, vc, sent[side][vc],
                 received[1-side][vc]);
          errors++;
        end
      end
    end
  endtask

  string       test;
  int unsigned seed;
  int unsigned packets;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 1500;
    void'($urandom(seed));
    errors = 0;
    allow_loss = 1'b0;
    gap_one_in = 4;
    for (int side = 0; side < NUM_SIDES; side++) begin
      to_send[side] = 0;
      epoch[side]   = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        sent[side][vc] = 0;
        received[side][vc] = 0;
        last_number[side][vc] = -1;
        last_epoch[side][vc] = 0;
      end
    end
    phy_rst_n = 1'b0;
    rst_n = '0;
    enable = '0;
    wait_cycles(5);
    phy_rst_n = 1'b1;
    rst_n = '1;
    wait_cycles(3);
    enable = '1;

    case (test)
      "basic": begin
        to_send = '{packets, packets};
        wait_drained(200_000);
        check_all_delivered();
      end
      "full_rate": begin
        gap_one_in = 0;
        to_send = '{packets, packets};
        wait_drained(200_000);
        check_all_delivered();
      end
      "errors": begin
        u_phy.set_error_rate(0, 200);
        u_phy.set_error_rate(1, 300);
        to_send = '{packets, packets};
        wait_drained(300_000);
        check_all_delivered();
      end
      "heavy_errors": begin
        gap_one_in = 0;
        u_phy.set_error_rate(0, 40);
        u_phy.set_error_rate(1, 25);
        to_send = '{packets, packets};
        wait_drained(300_000);
        check_all_delivered();
      end
      "disable": begin
        to_send = '{packets, packets};
        for (int k = 0; k < 4; k++) begin
          wait_cycles($urandom_range(3000, 500));
          enable[k%2] = 1'b0;
          wait_cycles($urandom_range(300, 1));
          enable[k%2] = 1'b1;
        end
        wait_drained(300_000);
        check_all_delivered();
      end
      "lock": begin
        to_send = '{packets, packets};
        for (int k = 0; k < 4; k++) begin
          wait_cycles($urandom_range(3000, 500));
          u_phy.drop_lock(k % 2, $urandom_range(50, 5));
        end
        wait_drained(300_000);
        check_all_delivered();
      end
      "partner_reset": begin
        allow_loss = 1'b1;
        if (seed % 2 == 0) begin
          u_phy.set_error_rate(0, 300);
          u_phy.set_error_rate(1, 300);
        end
        to_send = '{packets, packets};
        for (int k = 0; k < 3; k++) begin
          int unsigned side;
          wait_cycles($urandom_range(3000, 800));
          side = k % 2;
          rst_n[side] = 1'b0;
          enable[side] = 1'b0;
          epoch[side]++;
          wait_cycles($urandom_range(20, 2));
          rst_n[side] = 1'b1;
          wait_cycles(3);
          enable[side] = 1'b1;
        end
        wait_drained(300_000);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    for (int side = 0; side < NUM_SIDES; side++) begin
      $display("side %0d: state %0d, poisoned %0d, errors on phy %0d", side, status[side].state,
               poisoned[side], u_phy.error_count[side]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // EVENT COUNTS
  int unsigned evt_count[NUM_SIDES][8];

  always @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int k = 0; k < 8; k++) if (evt[side][k]) evt_count[side][k]++;
    end
  end

  final begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      $display(
          "side %0d events: crc %0d seq %0d replay %0d retrain %0d lost_word %0d reset %0d lost_packet %0d flit_tx %0d",
          side, evt_count[side][7], evt_count[side][6], evt_count[side][5], evt_count[side][4],
          evt_count[side][3], evt_count[side][2], evt_count[side][1], evt_count[side][0]);
    end
  end


  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $fatal(1, "TEST FAILED");
  end

endmodule
