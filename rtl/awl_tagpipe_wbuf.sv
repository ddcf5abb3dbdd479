// Row write buffer of one tag bank and the port of its one-port RAM.
module awl_tagpipe_wbuf #(
    parameter  int ROW_W  = 672,
    parameter  int ADDR_W = 9,
    parameter  int DEPTH  = 1,
    localparam int SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init,
    input  logic [         ADDR_W-1:0] i_init_addr,
    input  logic                       i_rd,
    input  logic [         ADDR_W-1:0] i_rd_addr,
    input  logic                       i_wr,
    input  logic [         ADDR_W-1:0] i_wr_addr,
    input  logic [          ROW_W-1:0] i_wr_row,
    input  logic [         ADDR_W-1:0] i_find_addr,
    output logic                       o_find_hit,
    output logic [         SLOT_W-1:0] o_find_slot,
    input  logic [         SLOT_W-1:0] i_peek_slot,
    output logic [          ROW_W-1:0] o_peek_row,
    output logic                       o_busy,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic                       o_ram_en,
    output logic                       o_ram_we,
    output logic [         ADDR_W-1:0] o_ram_addr,
    output logic [          ROW_W-1:0] o_ram_wdata
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [ DEPTH-1:0]             valid_r;
  logic [ DEPTH-1:0]             valid_nxt;
  logic [ DEPTH-1:0][ADDR_W-1:0] addr_r;
  logic [ DEPTH-1:0][ ROW_W-1:0] row_r;

  logic [ DEPTH-1:0]             wr_match;
  logic [ DEPTH-1:0]             find_match;
  logic                          wr_hit;
  logic                          push;
  logic                          direct;
  logic                          drain;
  logic                          full;
  logic [SLOT_W-1:0]             match_slot;
  logic [SLOT_W-1:0]             free_slot;
  logic [SLOT_W-1:0]             drain_slot;
  logic [SLOT_W-1:0]             push_slot;

  // MATCHES
  always_comb begin
    match_slot = '0;
    free_slot  = '0;
    drain_slot = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      wr_match[slot]   = valid_r[slot] && (addr_r[slot] == i_wr_addr);
      find_match[slot] = valid_r[slot] && (addr_r[slot] == i_find_addr);
      if (wr_match[slot]) match_slot = SLOT_W'(slot);
      if (!valid_r[slot]) free_slot = SLOT_W'(slot);
      if (valid_r[slot]) drain_slot = SLOT_W'(slot);
    end
  end

  assign wr_hit = |wr_match;
  assign full = &valid_r;

  // A write meets a read of its bank only when the bank is read, so only then is it buffered. A
  // write that goes straight to the RAM retires any older copy of its row in the buffer.
  assign push = i_wr && i_rd;
  assign direct = i_wr && !i_rd;
  assign drain = !i_wr && !i_rd && !i_init && (|valid_r);
  assign push_slot = wr_hit ? match_slot : free_slot;

  always_comb begin
    valid_nxt = valid_r;
    if (push) begin
      valid_nxt[push_slot] = 1'b1;
    end
    if (direct) begin
      valid_nxt = valid_nxt & ~wr_match;
    end
    if (drain) begin
      valid_nxt[drain_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      addr_r[push_slot] <= i_wr_addr;
      row_r[push_slot]  <= i_wr_row;
    end
  end

  // SEARCH
  // The row is read a cycle after the search, from the slot that it found.
  always_comb begin
    o_find_slot = '0;
    o_peek_row  = row_r[0];
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (find_match[slot]) begin
        o_find_slot = SLOT_W'(slot);
      end
      if (i_peek_slot == SLOT_W'(slot)) begin
        o_peek_row = row_r[slot];
      end
    end
  end

  assign o_find_hit = |find_match;
  assign o_busy = |valid_r;

  always_comb begin
    o_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      o_count = o_count + COUNT_W'(valid_r[slot]);
    end
  end

  // RAM PORT
  assign o_ram_en = i_init || i_rd || i_wr || (|valid_r);
  assign o_ram_we = i_init || (!i_rd && (i_wr || (|valid_r)));

  always_comb begin
    if (i_init) begin
      o_ram_addr = i_init_addr;
    end else if (i_rd) begin
      o_ram_addr = i_rd_addr;
    end else if (i_wr) begin
      o_ram_addr = i_wr_addr;
    end else begin
      o_ram_addr = addr_r[drain_slot];
    end
  end

  // The initialization walk writes the invalid row that the parent holds on i_wr_row.
  assign o_ram_wdata = drain ? row_r[drain_slot] : i_wr_row;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> (wr_hit || !full);
  endproperty
  assert property (p_no_overflow)
  else $error("awl_tagpipe_wbuf: row write lost to a full buffer");

  property p_one_copy_per_row;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        wr_match
    ) && $onehot0(
        find_match
    );
  endproperty
  assert property (p_one_copy_per_row)
  else $error("awl_tagpipe_wbuf: two buffered copies of one row");

  property p_no_access_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_init |-> !i_rd && !i_wr;
  endproperty
  assert property (p_no_access_in_init)
  else $error("awl_tagpipe_wbuf: access during the initialization walk");
`endif

endmodule
