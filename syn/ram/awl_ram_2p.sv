// Two-port RAM tiled onto the ASAP7 fakeregfile macros.
module awl_ram_2p #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 288,
    parameter bit ALWAYS_MACROS = 1'b0  // macros even at 4,096 bits or less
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

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;  // flow's SYNTH_MEMORY_MAX_BITS

  // MACRO CHOICE
  // Macro areas are in units of 0.001 um2, from the liberty views. The
  // macro whose tiling has the least total area is taken, the smaller macro
  // on a tie.
  localparam int AREA_32X46 = 82413;
  localparam int AREA_64X64 = 229324;
  localparam int AREA_128X64 = 275188;

  function automatic int tiled_area(int macro_depth, int macro_width, int macro_area);
    return ((DEPTH + macro_depth - 1) / macro_depth) *
        ((WIDTH + macro_width - 1) / macro_width) * macro_area;
  endfunction

  localparam int TILED_32X46 = tiled_area(32, 46, AREA_32X46);
  localparam int TILED_64X64 = tiled_area(64, 64, AREA_64X64);
  localparam int TILED_128X64 = tiled_area(128, 64, AREA_128X64);
  localparam int MACRO_DEPTH =
      ((TILED_32X46 <= TILED_64X64) && (TILED_32X46 <= TILED_128X64)) ? 32 :
      (TILED_64X64 <= TILED_128X64) ? 64 : 128;
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int TILED_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [WIDTH-1:0] rd_data_r;

  if (!ALWAYS_MACROS && ((DEPTH * WIDTH) <= FLOP_LIMIT_BITS)) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] storage_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        storage_r[i_wr_addr] <= (storage_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end

      if (i_rd_en) begin
        rd_data_r <= storage_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    logic [MACRO_ADDR_WIDTH-1:0] rd_macro_addr;
    logic [MACRO_ADDR_WIDTH-1:0] wr_macro_addr;
    logic [ROW_WIDTH-1:0] rd_row;
    logic [ROW_WIDTH-1:0] wr_row;
    logic rd_valid_r;
    logic [TILED_WIDTH-1:0] tiled_wr_data;
    logic [TILED_WIDTH-1:0] tiled_wr_mask;
    logic [ROWS-1:0][TILED_WIDTH-1:0] row_rd_data;
    // Padding bits of the last column are never written and are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILED_WIDTH-1:0] selected_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_deep
      assign rd_macro_addr = i_rd_addr[MACRO_ADDR_WIDTH-1:0];
      assign wr_macro_addr = i_wr_addr[MACRO_ADDR_WIDTH-1:0];
      assign rd_row = i_rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign wr_row = i_wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_one_row
      assign rd_macro_addr = MACRO_ADDR_WIDTH'(i_rd_addr);
      assign wr_macro_addr = MACRO_ADDR_WIDTH'(i_wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    assign tiled_wr_data = TILED_WIDTH'(i_wr_data);
    assign tiled_wr_mask = TILED_WIDTH'(i_wr_mask);

    // MACRO TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = i_rd_en && (rd_row == ROW_WIDTH'(row));
      assign row_wr_en = i_wr_en && (wr_row == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * MACRO_WIDTH;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rd_data[row][LSB+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (tiled_wr_data[LSB+:MACRO_WIDTH]),
              .wmask_in (tiled_wr_mask[LSB+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rd_data[row][LSB+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (tiled_wr_data[LSB+:MACRO_WIDTH]),
              .wmask_in (tiled_wr_mask[LSB+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rd_data[row][LSB+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (tiled_wr_data[LSB+:MACRO_WIDTH]),
              .wmask_in (tiled_wr_mask[LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // ROW SELECT
    // The select is registered with the macro read so that it lines up with
    // rdata_out one cycle later.
    always_ff @(posedge i_clk) begin
      rd_valid_r <= i_rd_en;
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_WIDTH-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        rd_row_r <= rd_row;
      end

      assign selected_rd_data = row_rd_data[rd_row_r];
    end else begin : g_no_row_mux
      assign selected_rd_data = row_rd_data[0];
    end

    // READ HOLD
    // The macros do not promise rdata_out after a cycle without a read, so
    // the last read is kept in flops and shown until the next read.
    always_ff @(posedge i_clk) begin
      if (rd_valid_r) begin
        rd_data_r <= selected_rd_data[WIDTH-1:0];
      end
    end

    assign o_rd_data = rd_valid_r ? selected_rd_data[WIDTH-1:0] : rd_data_r;

  end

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
