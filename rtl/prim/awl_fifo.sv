// Show-ahead FIFO held in flops.
module awl_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [PTR_WIDTH-1:0] LAST_SLOT = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  // Packed so that synthesis keeps the storage in flops rather than
  // inferring a memory, which the flow refuses past its size limit.
  logic [DEPTH-1:0][WIDTH-1:0] storage_r;

  logic [PTR_WIDTH-1:0] write_ptr_r;
  logic [PTR_WIDTH-1:0] write_ptr_nxt;
  logic [PTR_WIDTH-1:0] read_ptr_r;
  logic [PTR_WIDTH-1:0] read_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic do_push;
  logic do_pop;

  // HANDSHAKE
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == FULL_COUNT);
  assign o_count = count_r;
  assign o_data  = storage_r[read_ptr_r];

  assign do_pop  = i_pop && !o_empty;
  assign do_push = i_push && (!o_full || do_pop);

  // POINTERS
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    count_nxt = count_r;

    if (do_push) begin
      write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
    end

    if (do_pop) begin
      read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
    end

    if (do_push && !do_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (do_pop && !do_push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      storage_r[write_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop);
  endproperty
  assert property (p_no_overflow)
  else $error("awl_fifo: push while full");

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty;
  endproperty
  assert property (p_no_underflow)
  else $error("awl_fifo: pop while empty");

  property p_pointers_agree;
    @(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == FULL_COUNT) |-> (write_ptr_r == read_ptr_r);
  endproperty
  assert property (p_pointers_agree)
  else $error("awl_fifo: pointers disagree with count");

  property p_count_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  assert property (p_count_in_range)
  else $error("awl_fifo: count %0d past the depth", count_r);
`endif

endmodule
