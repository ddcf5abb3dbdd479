// Hsiao (72,64) SECDED decoder and corrector.
module awl_secded_dec (
    input  logic [63:0] i_data,
    input  logic [ 7:0] i_check,
    output logic [63:0] o_data,
    output logic        o_single,
    output logic        o_double
);

  // Same table as the encoder.
  localparam logic [63:0] ROW_MASK[8] = '{
      64'hF1000000001FFFFF,
      64'hE300000FFFE0003F,
      64'hC7003FF003E007C1,
      64'h8F0FC0F03C207842,
      64'h1F71C711C4438884,
      64'h3EB65926488C9108,
      64'h7CDAAA4A91152210,
      64'hF8ED348D221A4420
  };

  logic [7:0] syndrome;
  logic [63:0] data_flip;
  logic check_flip;

  // SYNDROME
  always_comb begin
    for (int row = 0; row < 8; row++) begin
      syndrome[row] = ^(i_data & ROW_MASK[row]) ^ i_check[row];
    end
  end

  // CORRECTION
  always_comb begin
    for (int column = 0; column < 64; column++) begin
      logic [7:0] pattern;
      for (int row = 0; row < 8; row++) begin
        pattern[row] = ROW_MASK[row][column];
      end
      data_flip[column] = (syndrome == pattern);
    end
  end

  assign check_flip = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // A syndrome that matches no column, including every even-weight one, is
  // reported as uncorrectable.
  assign o_data = i_data ^ data_flip;
  assign o_single = (data_flip != '0) || check_flip;
  assign o_double = (syndrome != '0) && !o_single;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(data_flip))
    else $error("awl_secded_dec: more than one data bit corrected");
    assert final (!(o_single && o_double))
    else $error("awl_secded_dec: error reported as both correctable and uncorrectable");
  end
`endif

endmodule
