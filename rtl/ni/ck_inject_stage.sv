// Payload staging FIFO in two one-port RAM banks, one write and one read per cycle.
module ck_inject_stage
  import ck_pkg::*;
  import ck_inject_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_DEFAULT,
    localparam int unsigned SLOTS = CFG.axi_max_reads * MAX_PAYLOAD,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1)
) (
    input  logic                  clk,
    input  logic                  free_clk,       // ungated, for the RAM gates
    input  logic                  clk_on,         // enable of the gate of clk
    input  logic                  rst_n,
    // RESERVATION
    output logic [SLOT_CNT_W-1:0] free,
    input  logic                  reserve_valid,
    input  logic [BEAT_CNT_W-1:0] reserve_beats,
    // WRITE
    input  logic                  write_valid,
    input  logic [    FLIT_W-1:0] write_data,
    input  logic                  write_poison,
    // READ
    output logic [SLOT_CNT_W-1:0] filled,         // written and not yet read
    input  logic                  read_valid,
    output logic [    FLIT_W-1:0] read_data,      // the cycle after read_valid
    output logic                  read_poison
);

  // POINTERS AND COUNTS
  logic [    SLOT_W-1:0] write_ptr;
  logic [    SLOT_W-1:0] read_ptr;
  logic [SLOT_CNT_W-1:0] reserved;  // reserved and not yet read
  logic [     SLOTS-1:0] slot_bank;
  logic [     SLOTS-1:0] slot_poison;

  assign free = SLOT_CNT_W'(SLOTS) - reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      reserved  <= '0;
      filled    <= '0;
    end else begin
      if (write_valid) write_ptr <= write_ptr + 1'b1;
      if (read_valid) read_ptr <= read_ptr + 1'b1;
      reserved <= reserved + (reserve_valid ? SLOT_CNT_W'(reserve_beats) : '0)
          - SLOT_CNT_W'(read_valid);
      filled <= filled + SLOT_CNT_W'(write_valid) - SLOT_CNT_W'(read_valid);
    end
  end

  // BANK CHOICE
  // A write goes to the bank the read is not using, and its bank bit records where it went.
  logic read_bank;
  logic write_bank;

  assign read_bank  = slot_bank[read_ptr];
  assign write_bank = read_valid ? !read_bank : 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bank   <= '0;
      slot_poison <= '0;
    end else if (write_valid) begin
      slot_bank[write_ptr]   <= write_bank;
      slot_poison[write_ptr] <= write_poison;
    end
  end

  // RAM BANKS
  logic              sleep;
  logic [FLIT_W-1:0] bank_rdata    [2];
  logic              read_bank_q;
  logic              read_poison_q;

  // Nothing can be written or read while no slot is reserved.
  assign sleep = reserved == '0 && !reserve_valid;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic              bank_read;
    logic              bank_write;
    logic [FLIT_W-1:0] bank_wdata;

    assign bank_read  = read_valid && read_bank == 1'(b);
    assign bank_write = write_valid && write_bank == 1'(b);

    // Write data is held at zero outside the bank's own writes, so the idle bank's data pins do
    // not toggle. The gate also gives each macro its own net from the R beat register, whose
    // direct connection to both macros could not be repaired for hold after global routing.
    assign bank_wdata = bank_write ? write_data : '0;

    ck_ram_1rw #(
        .DEPTH(SLOTS),
        .WIDTH(FLIT_W)
    ) u_ram (
        .clk   (free_clk),
        .clk_on(clk_on),
        .sleep (sleep),
        .enable(bank_read || bank_write),
        .write (bank_write),
        .addr  (bank_write ? write_ptr : read_ptr),
        .wdata (bank_wdata),
        .rdata (bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_bank_q   <= read_bank;
      read_poison_q <= slot_poison[read_ptr];
    end
  end

  assign read_data   = bank_rdata[read_bank_q];
  assign read_poison = read_poison_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= SLOT_CNT_W'(SLOTS));
  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_valid |-> free >= SLOT_CNT_W'(reserve_beats));
  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> filled < reserved);
  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> filled != '0);
  a_filled_bound :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= reserved);
`endif

endmodule
