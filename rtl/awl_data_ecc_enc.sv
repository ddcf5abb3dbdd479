// SECDED check bits for the eight words of a line.
module awl_data_ecc_enc
  import awl_pkg::*;
  import awl_data_pkg::*;
(
    input  logic [ LINE_BITS-1:0] i_data,
    output logic [CHECK_BITS-1:0] o_check
);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    awl_secded_enc u_enc (
        .i_data (i_data[word*WORD_W+:WORD_W]),
        .o_check(o_check[word*CHECK_W+:CHECK_W])
    );
  end

endmodule
