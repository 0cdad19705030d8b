// Event counter of the register block, cleared bytewise by a register write.
module ck_csr_counter
  import ck_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           3:0] clear_bytes,
    input  logic [           1:0] increment,
    output logic [APB_DATA_W-1:0] value
);

  logic [APB_DATA_W-1:0] kept;

  // Events in the cycle of a clearing write are counted on top of the cleared value.
  always_comb begin
    kept = value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (clear_bytes[byte_index]) kept[8*byte_index+:8] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) value <= '0;
    else if (increment != '0 || clear_bytes != '0) value <= kept + APB_DATA_W'(increment);
  end

endmodule
