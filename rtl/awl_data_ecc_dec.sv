// SECDED check and correction of the eight words of a data row.
module awl_data_ecc_dec
  import awl_pkg::*;
  import awl_data_pkg::*;
(
    input  logic [ ROW_BITS-1:0] i_row,
    output logic [LINE_BITS-1:0] o_data,
    output logic [    WORDS-1:0] o_single,
    output logic [    WORDS-1:0] o_double
);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    awl_secded_dec u_dec (
        .i_data  (i_row[word*WORD_W+:WORD_W]),
        .i_check (i_row[LINE_BITS+word*CHECK_W+:CHECK_W]),
        .o_data  (o_data[word*WORD_W+:WORD_W]),
        .o_single(o_single[word]),
        .o_double(o_double[word])
    );
  end

endmodule
