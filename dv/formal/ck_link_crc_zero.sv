// Data term of the sideword held at zero, for proofs whose channel corrupts only the sideword.
module ck_link_crc
  import ck_pkg::*;
  import ck_link_pkg::*;
(
    input  logic     [FLIT_W-1:0] data,
    output ck_side_t              term
);

  logic unused_data;

  assign unused_data = ^data;
  assign term        = '0;

endmodule
