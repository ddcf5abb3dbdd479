// Single-port RAM tiled onto the ASAP7 fakeram macros.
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

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;  // flow's SYNTH_MEMORY_MAX_BITS

  // MACRO CHOICE
  // Arrays up to 64 deep use fakeram7_64x256 columns. Deeper arrays use the
  // 256-deep family: full 256-bit columns, then the rest on the 128, 64 and
  // 32-bit macros.
  localparam bit SHALLOW = (DEPTH <= 64);
  localparam int MACRO_DEPTH = SHALLOW ? 64 : 256;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int REMAINDER = SHALLOW ? 0 : ((WIDTH % 256) + 31) / 32 * 32;
  localparam int PIECES = (REMAINDER == 256) ? 0 : REMAINDER;
  localparam int FULL_COLUMNS = SHALLOW ? (WIDTH + 255) / 256 :
      (WIDTH / 256) + ((REMAINDER == 256) ? 1 : 0);
  localparam int TILED_WIDTH = FULL_COLUMNS * 256 + PIECES;
  localparam int OFFSET_128 = FULL_COLUMNS * 256;
  localparam int OFFSET_64 = OFFSET_128 + (PIECES & 128);
  localparam int OFFSET_32 = OFFSET_64 + (PIECES & 64);

  logic [WIDTH-1:0] rdata_r;

  assign o_rdata = rdata_r;

  if ((DEPTH * WIDTH) <= FLOP_LIMIT_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] storage_r[DEPTH];
    logic [WIDTH-1:0] array_rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        storage_r[i_addr] <= i_wdata;
      end

      if (i_en && !i_we) begin
        array_rdata_r <= storage_r[i_addr];
      end
    end

    always_ff @(posedge i_clk) begin
      rdata_r <= array_rdata_r;
    end

  end else begin : g_macros

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row_select;
    logic [ROW_WIDTH-1:0] row_select_r;
    logic [TILED_WIDTH-1:0] tiled_wdata;
    logic [ROWS-1:0][TILED_WIDTH-1:0] row_rdata;
    // Padding bits of the last column are read out and dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILED_WIDTH-1:0] selected_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_deep
      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign row_select = i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
      assign row_select = '0;
    end

    assign tiled_wdata = TILED_WIDTH'(i_wdata);

    // MACRO TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = i_en && (row_select == ROW_WIDTH'(row));

      for (genvar column = 0; column < FULL_COLUMNS; column++) begin : g_column
        if (SHALLOW) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tiled_wdata[column*256+:256]),
              .rd_out (row_rdata[row][column*256+:256])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tiled_wdata[column*256+:256]),
              .rd_out (row_rdata[row][column*256+:256])
          );
        end
      end

      if ((PIECES & 128) != 0) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tiled_wdata[OFFSET_128+:128]),
            .rd_out (row_rdata[row][OFFSET_128+:128])
        );
      end

      if ((PIECES & 64) != 0) begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tiled_wdata[OFFSET_64+:64]),
            .rd_out (row_rdata[row][OFFSET_64+:64])
        );
      end

      if ((PIECES & 32) != 0) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tiled_wdata[OFFSET_32+:32]),
            .rd_out (row_rdata[row][OFFSET_32+:32])
        );
      end
    end

    // ROW SELECT AND OUTPUT REGISTER
    // The select is registered with the macro read so that it lines up with
    // rd_out one cycle later.
    always_ff @(posedge i_clk) begin
      row_select_r <= row_select;
    end

    assign selected_rdata = row_rdata[row_select_r];

    always_ff @(posedge i_clk) begin
      rdata_r <= selected_rdata[WIDTH-1:0];
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_address_in_range;
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH);
  endproperty
  assert property (p_address_in_range)
  else $error("awl_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
