// Hsiao (72,64) SECDED check bit encoder.
module awl_secded_enc (
    input  logic [63:0] i_data,
    output logic [ 7:0] o_check
);

  // Data columns are the 56 weight-3 patterns and the eight rotations of
  // 8'h1F, which gives every check bit 26 data inputs. The decoder holds
  // the same table.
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

  always_comb begin
    for (int row = 0; row < 8; row++) begin
      o_check[row] = ^(i_data & ROW_MASK[row]);
    end
  end

endmodule
