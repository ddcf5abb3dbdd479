// Behavioural body shared by the fakeregfile macro models.
module awl_fakeregfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] storage_r[DEPTH];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_r[waddr_in] <= (storage_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // The liberty view times rdata_out from rclk after a read and promises
  // nothing after an idle cycle, so the model drives it undefined then. It
  // says nothing on a read and a write of one address on one edge either.
  // The model returns the old contents, which the wrapper relies on.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
