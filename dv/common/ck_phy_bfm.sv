// PHY and cable model joining two link ends, with latency, bit errors, loss of lock and wake delay.
module ck_phy_bfm
  import ck_pkg::*;
#(
    parameter int unsigned LATENCY = 10
) (
    input  logic       clk,
    input  logic       rst_n,
    input  ck_phy_tx_t a_tx,
    output ck_phy_rx_t a_rx,
    input  ck_phy_tx_t b_tx,
    output ck_phy_rx_t b_rx
);

  localparam int unsigned MAX_LATENCY = 64;
  localparam int unsigned LP_ENTRY_CYCLES = 4;
  localparam int unsigned NUM_DIRS = 2;

  typedef struct packed {
    logic         valid;
    ck_phy_word_t word;
    logic         flipped;  // an error was injected into this word
  } lane_t;

  typedef enum logic [1:0] {
    LP_ACTIVE,
    LP_ENTERING,
    LP_LOW,
    LP_WAKING
  } lp_state_e;

  typedef struct {
    longint unsigned position;   // entry count of the word to hit
    int unsigned     bit_index;
  } corruption_t;

  // SETTINGS
  int unsigned latency = LATENCY;
  int unsigned error_one_in[NUM_DIRS] = '{0, 0};  // zero disables random errors
  int unsigned wake_delay = 20;
  int unsigned lock_low_cycles[NUM_DIRS] = '{0, 0};
  int unsigned lock_low_serial[NUM_DIRS] = '{0, 0};
  corruption_t corruptions[NUM_DIRS][$];
  int unsigned drop_request[NUM_DIRS] = '{0, 0};  // valid words still to lose, lock kept high
  int unsigned refuse_entries[NUM_DIRS] = '{0, 0};  // requests for low power still to ignore
  int unsigned slow_wake[NUM_DIRS] = '{0, 0};  // length of the next wake of a side, zero for none
  int unsigned entry_delay[NUM_DIRS] = '{LP_ENTRY_CYCLES, LP_ENTRY_CYCLES};
  int unsigned side_wake_delay[NUM_DIRS] = '{0, 0};  // wake of one side, zero takes wake_delay
  bit sleeping_receiver[NUM_DIRS] = '{0, 0};  // a side's receiver is off with its own PHY

  // STATE
  lane_t line[NUM_DIRS][MAX_LATENCY];
  int unsigned write_index;
  lane_t out_lane[NUM_DIRS];
  int unsigned lock_low_left[NUM_DIRS];
  int unsigned lock_low_served[NUM_DIRS];
  lp_state_e lp_state[NUM_DIRS];  // indexed by side, 0 is a and 1 is b
  int unsigned lp_count[NUM_DIRS];
  bit refusing[NUM_DIRS];  // ignoring the lp_req now high

  // COUNTERS
  longint unsigned word_count[NUM_DIRS];  // valid words entering the cable
  longint unsigned error_count[NUM_DIRS];  // words with an injected error
  longint unsigned dropped_count[NUM_DIRS];  // words lost to low lock or low power
  longint unsigned refused_count[NUM_DIRS];  // requests ignored by refuse_entries
  longint unsigned slow_wakes[NUM_DIRS];  // wakes lengthened by slow_wake
  longint unsigned lp_entries[NUM_DIRS];  // times a side reached low power
  longint unsigned lp_wakes[NUM_DIRS];  // wakes begun

  // TASKS
  // A latency change shifts the words in flight, so it is made only while the link is idle.
  task automatic set_latency(input int unsigned cycles);
    if (cycles < 1 || cycles >= MAX_LATENCY)
      $fatal(1, "ck_phy_bfm: latency %0d out of range", cycles);
    latency = cycles;
  endtask

  task automatic set_error_rate(input int unsigned dir, input int unsigned one_in_n);
    error_one_in[dir] = one_in_n;
  endtask

  // Index 0 is the next valid word that the sending side presents at a clock edge.
  task automatic corrupt_word(input int unsigned dir, input int unsigned index,
                              input int unsigned bit_index);
    corruption_t request;
    request.position  = word_count[dir] + longint'(index);
    request.bit_index = bit_index % PHY_W;
    corruptions[dir].push_back(request);
  endtask

  task automatic drop_lock(input int unsigned dir, input int unsigned cycles);
    lock_low_cycles[dir] = cycles;
    lock_low_serial[dir]++;
  endtask

  // Loses words without a loss of lock, which a real PHY does not do. Tests use it to starve an
  // ACK or a NAK without setting off a retrain.
  task automatic drop_words(input int unsigned dir, input int unsigned count);
    drop_request[dir] = count;
  endtask

  task automatic set_wake_delay(input int unsigned cycles);
    wake_delay = cycles;
  endtask

  // Every later wake of the side takes this many cycles, in place of wake_delay.
  task automatic set_side_wake_delay(input int unsigned side, input int unsigned cycles);
    side_wake_delay[side] = cycles;
  endtask

  // Faults of the power sideband. A side ignores its next requests for low power, so lp_ack never
  // rises and the partner keeps its lock, or its next wake takes the given number of cycles.
  task automatic refuse_low_power(input int unsigned side, input int unsigned requests);
    refuse_entries[side] = requests;
  endtask

  task automatic stall_wake(input int unsigned side, input int unsigned cycles);
    slow_wake[side] = cycles;
  endtask

  // Every later entry of the side takes this many cycles from lp_req to lp_ack.
  task automatic set_entry_delay(input int unsigned side, input int unsigned cycles);
    if (cycles < 1) $fatal(1, "ck_phy_bfm: entry delay %0d out of range", cycles);
    entry_delay[side] = cycles;
  endtask

  // A real receiver powers down with its PHY, so it has no lock until its own wake ends. Without
  // the setting a side hears its partner during its own wake.
  task automatic set_sleeping_receiver(input int unsigned side, input bit sleeps);
    sleeping_receiver[side] = sleeps;
  endtask

  function automatic logic carrier_off(input int unsigned side);
    return lp_state[side] == LP_LOW || lp_state[side] == LP_WAKING;
  endfunction

  function automatic logic receiver_off(input int unsigned side);
    return sleeping_receiver[side] && carrier_off(side);
  endfunction

  function automatic ck_phy_tx_t tx_of(input int unsigned dir);
    return dir == 0 ? a_tx : b_tx;
  endfunction

  // CABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index = 0;
      for (int dir = 0; dir < NUM_DIRS; dir++) begin
        for (int slot = 0; slot < MAX_LATENCY; slot++) line[dir][slot] = '0;
        out_lane[dir] <= '0;
        lock_low_left[dir] <= 0;
        lock_low_served[dir] = lock_low_serial[dir];
        word_count[dir] = 0;
        error_count[dir] = 0;
        dropped_count[dir] = 0;
      end
    end else begin
      for (int dir = 0; dir < NUM_DIRS; dir++) begin
        ck_phy_tx_t tx;
        lane_t entering;
        int unsigned read_index;
        int unsigned random_bit;
        tx = tx_of(dir);
        entering = '0;

        // Entry, with injected errors
        if (tx.valid && !carrier_off(dir)) begin
          entering.valid = 1'b1;
          entering.word  = tx.word;
          for (int k = corruptions[dir].size() - 1; k >= 0; k--) begin
            if (corruptions[dir][k].position == word_count[dir]) begin
              entering.word[corruptions[dir][k].bit_index] ^= 1'b1;
              entering.flipped = 1'b1;
              corruptions[dir].delete(k);
            end
          end
          if (error_one_in[dir] != 0 && $urandom_range(error_one_in[dir] - 1, 0) == 0) begin
            random_bit = $urandom_range(PHY_W - 1, 0);
            entering.word[random_bit] ^= 1'b1;
            entering.flipped = 1'b1;
          end
          if (entering.flipped) error_count[dir]++;
          word_count[dir]++;
          if (drop_request[dir] != 0) begin
            drop_request[dir]--;
            dropped_count[dir]++;
            entering = '0;
          end
        end
        line[dir][write_index] = entering;

        // Exit after the latency, lost while the receiver has no lock
        read_index = (write_index + MAX_LATENCY - (latency - 1)) % MAX_LATENCY;
        if (lock_low_left[dir] != 0 || carrier_off(dir) || receiver_off(1 - dir)) begin
          if (line[dir][read_index].valid) dropped_count[dir]++;
          out_lane[dir] <= '0;
        end else begin
          out_lane[dir] <= line[dir][read_index];
        end

        if (lock_low_serial[dir] != lock_low_served[dir]) begin
          lock_low_left[dir] <= lock_low_cycles[dir];
          lock_low_served[dir] = lock_low_serial[dir];
        end else if (lock_low_left[dir] != 0) begin
          lock_low_left[dir] <= lock_low_left[dir] - 1;
        end
      end
      write_index = (write_index + 1) % MAX_LATENCY;
    end
  end

  // LOW POWER
  // Each side enters low power entry_delay cycles after it asks and leaves wake_delay cycles after
  // it stops asking. Its partner sees no lock meanwhile and wake detect while it wakes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int side = 0; side < NUM_DIRS; side++) begin
        lp_state[side] <= LP_ACTIVE;
        lp_count[side] <= 0;
        refusing[side] = 0;
        refused_count[side] = 0;
        slow_wakes[side] = 0;
        lp_entries[side] = 0;
        lp_wakes[side] = 0;
      end
    end else begin
      for (int side = 0; side < NUM_DIRS; side++) begin
        ck_phy_tx_t tx;
        tx = tx_of(side);
        case (lp_state[side])
          LP_ACTIVE: begin
            if (refusing[side]) begin
              if (!tx.lp_req) refusing[side] = 0;
            end else if (tx.lp_req && refuse_entries[side] != 0) begin
              refuse_entries[side]--;
              refused_count[side]++;
              refusing[side] = 1;
            end else if (tx.lp_req) begin
              lp_state[side] <= LP_ENTERING;
              lp_count[side] <= entry_delay[side];
            end
          end
          LP_ENTERING: begin
            if (!tx.lp_req) lp_state[side] <= LP_ACTIVE;
            else if (lp_count[side] <= 1) begin
              lp_state[side] <= LP_LOW;
              lp_entries[side]++;
            end else lp_count[side] <= lp_count[side] - 1;
          end
          LP_LOW: begin
            if (!tx.lp_req) begin
              lp_state[side] <= LP_WAKING;
              lp_wakes[side]++;
              if (slow_wake[side] != 0) lp_count[side] <= slow_wake[side];
              else if (side_wake_delay[side] != 0) lp_count[side] <= side_wake_delay[side];
              else lp_count[side] <= wake_delay;
              if (slow_wake[side] != 0) slow_wakes[side]++;
              slow_wake[side] = 0;
            end
          end
          default: begin
            if (lp_count[side] <= 1) lp_state[side] <= LP_ACTIVE;
            else lp_count[side] <= lp_count[side] - 1;
          end
        endcase
      end
    end
  end

  // RECEIVE SIDES
  always_comb begin
    a_rx          = '0;
    a_rx.valid    = out_lane[1].valid;
    a_rx.word     = out_lane[1].word;
    a_rx.lock     = lock_low_left[1] == 0 && !carrier_off(1) && !receiver_off(0);
    a_rx.lp_ack   = lp_state[0] == LP_LOW;
    a_rx.wake_det = lp_state[1] == LP_WAKING;

    b_rx          = '0;
    b_rx.valid    = out_lane[0].valid;
    b_rx.word     = out_lane[0].word;
    b_rx.lock     = lock_low_left[0] == 0 && !carrier_off(0) && !receiver_off(1);
    b_rx.lp_ack   = lp_state[1] == LP_LOW;
    b_rx.wake_det = lp_state[0] == LP_WAKING;
  end

endmodule
