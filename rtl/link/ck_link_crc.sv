// Data term of the link sideword as one XOR tree.
module ck_link_crc
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input  logic     [FLIT_W-1:0] data,
    output ck_side_t              term
);

  always_comb begin
    term = '0;
    for (int bit_index = 0; bit_index < FLIT_W; bit_index++) begin
      if (data[bit_index]) term = term ^ DATA_COLUMNS[bit_index];
    end
  end

endmodule
