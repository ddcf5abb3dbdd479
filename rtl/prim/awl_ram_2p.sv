// Two-port RAM with a per-bit write mask, behavioural model.
module awl_ram_2p #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 288,
    // verilator lint_off UNUSEDPARAM
    parameter bit ALWAYS_MACROS = 1'b0  // read by the synthesis wrapper only
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     i_clk,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic [        WIDTH-1:0] i_wr_mask
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // ARRAY
  // Both ports sample on the same edge, so a read of the address being
  // written returns the old contents.
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end

    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_read_address_in_range;
    @(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH);
  endproperty
  assert property (p_read_address_in_range)
  else $error("awl_ram_2p: read address %0d out of range", i_rd_addr);

  property p_write_address_in_range;
    @(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH);
  endproperty
  assert property (p_write_address_in_range)
  else $error("awl_ram_2p: write address %0d out of range", i_wr_addr);
`endif

endmodule
