// Single-port RAM, behavioural model with the macro's two-cycle read.
module awl_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] macro_rdata_r;
  logic [WIDTH-1:0] rdata_r;

  // ARRAY
  // The read port is left undefined after a write or an idle cycle, because
  // the macro gives no promise there and nothing may rely on it.
  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end

    if (i_en && !i_we) begin
      macro_rdata_r <= mem[i_addr];
    end else begin
      macro_rdata_r <= 'x;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    rdata_r <= macro_rdata_r;
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_address_in_range;
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH);
  endproperty
  assert property (p_address_in_range)
  else $error("awl_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
