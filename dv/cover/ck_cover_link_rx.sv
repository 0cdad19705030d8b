module ck_cover_link_rx (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic in_packet,
    input logic evt_crc_error
);

  // With no packet open the bad word was a header or a link-control word, and both carry credits
  c_crc_error_on_credit_word: cover property (@(posedge clk) disable iff (!rst_n)
      evt_crc_error && link_up && !in_packet);

endmodule
