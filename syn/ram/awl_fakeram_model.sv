// Behavioural body shared by the fakeram macro models.
module awl_fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] storage_r[DEPTH];

  // The macro's liberty view promises rd_out only after a read, so the
  // model drives it undefined after a write or an idle cycle.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_r[addr_in] <= wd_in;
    end

    if (ce_in && !we_in) begin
      rd_out <= storage_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
