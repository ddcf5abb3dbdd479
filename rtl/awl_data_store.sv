// Write-back line store: one line and its byte enables per write-back entry, in two beat arrays.
module awl_data_store
  import awl_pkg::*;
#(
    parameter int WB_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION AND WRITE
    input  logic                  i_alloc_valid,
    input  logic [  WB_IDX_W-1:0] i_alloc_idx,
    input  logic                  i_wr_valid,
    input  logic [  WB_IDX_W-1:0] i_wr_idx,
    input  logic [ LINE_BITS-1:0] i_wr_data,
    input  logic [LINE_BYTES-1:0] i_wr_be,
    input  logic                  i_wr_poison,
    output logic                  o_wb_ready_valid,
    output logic [  WB_IDX_W-1:0] o_wb_ready_idx,

    // FORWARDS
    input  logic                 i_fwd_valid,
    input  logic [ WB_IDX_W-1:0] i_fwd_idx,
    input  logic [    SRC_W-1:0] i_fwd_src,
    input  logic [   RTAG_W-1:0] i_fwd_rtag,
    output logic                 o_fwd_pop,
    output logic                 o_fwd_valid,
    output logic [LINE_BITS-1:0] o_fwd_data,
    output logic [    SRC_W-1:0] o_fwd_src,
    output logic [   RTAG_W-1:0] o_fwd_rtag,
    output logic                 o_fwd_poison,
    input  logic                 i_fwd_take,
    output logic                 o_fwd_done_valid,
    output logic [ WB_IDX_W-1:0] o_fwd_done_idx,

    // W READ
    input  logic                  i_ls_rd_valid,
    input  logic [  WB_IDX_W-1:0] i_ls_rd_idx,
    input  logic                  i_ls_rd_beat,
    output logic [    BEAT_W-1:0] o_ls_rdata,
    output logic [BEAT_BYTES-1:0] o_ls_rstrb
);

  localparam int ENTRY_W = $clog2(WB_ENTRIES);

  // ENTRY FLAGS
  logic [WB_ENTRIES-1:0] present_r;
  logic [WB_ENTRIES-1:0] poison_r;
  logic ready_valid_r;
  logic [WB_IDX_W-1:0] ready_idx_r;

  // PRESENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
      ready_valid_r <= 1'b0;
    end else begin
      for (int entry = 0; entry < WB_ENTRIES; entry++) begin
        if (i_wr_valid && i_wr_idx == WB_IDX_W'(entry)) begin
          present_r[entry] <= 1'b1;
        end
        if (i_alloc_valid && i_alloc_idx == WB_IDX_W'(entry)) begin
          present_r[entry] <= 1'b0;
        end
      end
      ready_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WB_ENTRIES; entry++) begin
      if (i_wr_valid && i_wr_idx == WB_IDX_W'(entry)) begin
        poison_r[entry] <= i_wr_poison;
      end
    end
    ready_idx_r <= i_wr_idx;
  end

  assign o_wb_ready_valid = ready_valid_r;
  assign o_wb_ready_idx   = ready_idx_r;

  // BEAT ARRAYS
  localparam int HALF_W = BEAT_W + BEAT_BYTES;  // one beat, data below byte enables

  logic [BEATS-1:0] rd_en;
  logic [BEATS-1:0][ENTRY_W-1:0] rd_addr;
  logic [BEATS-1:0][HALF_W-1:0] rd_row;
  logic [BEATS-1:0][HALF_W-1:0] wr_row;
  logic [BEATS-1:0] w_use;  // W reads this array in this cycle
  logic [BEATS-1:0] fetch_rd;  // a forward reads this array in this cycle
  logic [BEATS-1:0] fetch_line;
  logic [BEATS-1:0][WB_IDX_W-1:0] fetch_idx;
  logic ls_beat_r;

  // Every write is a whole line into both arrays, so the write mask is all ones.
  for (genvar beat = 0; beat < BEATS; beat++) begin : g_array
    assign wr_row[beat]  = {i_wr_be[beat*BEAT_BYTES+:BEAT_BYTES], i_wr_data[beat*BEAT_W+:BEAT_W]};
    assign w_use[beat]   = i_ls_rd_valid && (i_ls_rd_beat == 1'(beat));
    assign rd_en[beat]   = w_use[beat] || fetch_rd[beat];
    assign rd_addr[beat] = w_use[beat] ? ENTRY_W'(i_ls_rd_idx) : ENTRY_W'(fetch_idx[beat]);

    awl_ram_2p #(
        .DEPTH(WB_ENTRIES),
        .WIDTH(HALF_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en[beat]),
        .i_rd_addr(rd_addr[beat]),
        .o_rd_data(rd_row[beat]),
        .i_wr_en  (i_wr_valid),
        .i_wr_addr(ENTRY_W'(i_wr_idx)),
        .i_wr_data(wr_row[beat]),
        .i_wr_mask({HALF_W{1'b1}})
    );
  end

  // W READ
  // The beat is on its array output in the cycle after the read only. A forward may read the
  // same array in that cycle, which changes the output one cycle later.
  always_ff @(posedge i_clk) begin
    if (i_ls_rd_valid) begin
      ls_beat_r <= i_ls_rd_beat;
    end
  end

  assign o_ls_rdata = rd_row[ls_beat_r][BEAT_W-1:0];
  assign o_ls_rstrb = rd_row[ls_beat_r][BEAT_W+:BEAT_BYTES];

  // FORWARD LINES
  // Two line registers in forward queue order. head_r is the oldest, tail_r the next to start.
  localparam int FWD_LINES = 2;

  logic [FWD_LINES-1:0] line_valid_r;
  logic [FWD_LINES-1:0][BEATS-1:0] line_need_r;  // beat not read yet
  logic [FWD_LINES-1:0][BEATS-1:0] line_have_r;  // beat held in the register
  logic [FWD_LINES-1:0][WB_IDX_W-1:0] line_wb_r;
  logic [FWD_LINES-1:0][SRC_W-1:0] line_src_r;
  logic [FWD_LINES-1:0][RTAG_W-1:0] line_rtag_r;
  logic [FWD_LINES-1:0] line_poison_r;
  logic [FWD_LINES-1:0][BEATS-1:0][BEAT_W-1:0] line_data_r;
  logic head_r;
  logic tail_r;
  logic [BEATS-1:0] pend_r;  // forward read issued on this array in the previous cycle
  logic [BEATS-1:0] pend_line_r;
  logic start;
  logic start_present;
  logic start_poison;
  logic [FWD_LINES-1:0][BEATS-1:0] want;
  logic [FWD_LINES-1:0][BEATS-1:0] fetched;
  logic [FWD_LINES-1:0][WB_IDX_W-1:0] line_entry;
  logic [BEATS-1:0] beat_ready;
  logic done_r;
  logic [WB_IDX_W-1:0] done_idx_r;

  always_comb begin
    start_present = 1'b0;
    start_poison  = 1'b0;
    for (int entry = 0; entry < WB_ENTRIES; entry++) begin
      if (i_fwd_idx == WB_IDX_W'(entry)) begin
        start_present = present_r[entry];
        start_poison  = poison_r[entry];
      end
    end
  end

  // FETCH
  // A queued forward starts once its entry is present and the tail register is free. Each array
  // that W leaves free in this cycle reads a beat for the oldest line that still needs it.
  assign start = i_fwd_valid && start_present && !line_valid_r[tail_r];
  assign o_fwd_pop = start;

  always_comb begin
    for (int line = 0; line < FWD_LINES; line++) begin
      want[line] = line_valid_r[line] ? line_need_r[line] : '0;
      line_entry[line] = line_wb_r[line];
    end
    if (start) begin
      want[tail_r] = '1;
      line_entry[tail_r] = i_fwd_idx;
    end
  end

  always_comb begin
    fetched = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      fetch_rd[beat]   = 1'b0;
      fetch_line[beat] = head_r;
      if (!w_use[beat]) begin
        if (want[head_r][beat]) begin
          fetch_rd[beat] = 1'b1;
        end else if (want[!head_r][beat]) begin
          fetch_rd[beat]   = 1'b1;
          fetch_line[beat] = !head_r;
        end
      end
      fetch_idx[beat] = line_entry[fetch_line[beat]];
      if (fetch_rd[beat]) begin
        fetched[fetch_line[beat]][beat] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
      line_need_r <= '0;
      line_have_r <= '0;
      head_r <= 1'b0;
      tail_r <= 1'b0;
      pend_r <= '0;
      done_r <= 1'b0;
    end else begin
      for (int line = 0; line < FWD_LINES; line++) begin
        line_need_r[line] <= want[line] & ~fetched[line];
        for (int beat = 0; beat < BEATS; beat++) begin
          if (pend_r[beat] && pend_line_r[beat] == 1'(line)) begin
            line_have_r[line][beat] <= 1'b1;
          end
        end
      end
      if (start) begin
        line_valid_r[tail_r] <= 1'b1;
        line_have_r[tail_r] <= '0;
        tail_r <= !tail_r;
      end
      if (i_fwd_take) begin
        line_valid_r[head_r] <= 1'b0;
        head_r <= !head_r;
      end
      pend_r <= fetch_rd;
      done_r <= i_fwd_take;
    end
  end

  // CAPTURE
  always_ff @(posedge i_clk) begin
    if (start) begin
      line_wb_r[tail_r] <= i_fwd_idx;
      line_src_r[tail_r] <= i_fwd_src;
      line_rtag_r[tail_r] <= i_fwd_rtag;
      line_poison_r[tail_r] <= start_poison;
    end
    for (int beat = 0; beat < BEATS; beat++) begin
      if (pend_r[beat]) begin
        line_data_r[pend_line_r[beat]][beat] <= rd_row[beat][BEAT_W-1:0];
      end
    end
    pend_line_r <= fetch_line;
    done_idx_r  <= line_wb_r[head_r];
  end

  // HEAD LINE
  // A beat read in the previous cycle is shown straight from its array output, so the forward is
  // valid in the cycle its last beat arrives.
  always_comb begin
    for (int beat = 0; beat < BEATS; beat++) begin
      beat_ready[beat] = line_have_r[head_r][beat] || (pend_r[beat] && pend_line_r[beat] == head_r);
      o_fwd_data[beat*BEAT_W+:BEAT_W] = line_have_r[head_r][beat] ?
          line_data_r[head_r][beat] : rd_row[beat][BEAT_W-1:0];
    end
  end

  assign o_fwd_valid = line_valid_r[head_r] && (&beat_ready);
  assign o_fwd_src = line_src_r[head_r];
  assign o_fwd_rtag = line_rtag_r[head_r];
  assign o_fwd_poison = line_poison_r[head_r];
  assign o_fwd_done_valid = done_r;
  assign o_fwd_done_idx = done_idx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WB_ENTRIES-1:0] fwd_held;  // entries of the forward line registers

  always_comb begin
    fwd_held = '0;
    for (int line = 0; line < FWD_LINES; line++) begin
      for (int entry = 0; entry < WB_ENTRIES; entry++) begin
        if (line_valid_r[line] && line_wb_r[line] == WB_IDX_W'(entry)) begin
          fwd_held[entry] = 1'b1;
        end
      end
    end
  end

  property p_read_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_ls_rd_valid |-> present_r[ENTRY_W'(i_ls_rd_idx)];
  endproperty
  assert property (p_read_written)
  else $error("awl_data_store: W read of entry %0d before its data", i_ls_rd_idx);

  property p_write_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (int'(i_wr_idx) < WB_ENTRIES);
  endproperty
  assert property (p_write_index)
  else $error("awl_data_store: write to entry %0d out of range", i_wr_idx);

  property p_alloc_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> (int'(i_alloc_idx) < WB_ENTRIES);
  endproperty
  assert property (p_alloc_index)
  else $error("awl_data_store: allocation of entry %0d out of range", i_alloc_idx);

  property p_read_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_ls_rd_valid |-> (int'(i_ls_rd_idx) < WB_ENTRIES);
  endproperty
  assert property (p_read_index)
  else $error("awl_data_store: W read of entry %0d out of range", i_ls_rd_idx);

  property p_fwd_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> (int'(i_fwd_idx) < WB_ENTRIES);
  endproperty
  assert property (p_fwd_index)
  else $error("awl_data_store: forward of entry %0d out of range", i_fwd_idx);

  property p_alloc_not_written;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_valid && i_wr_valid) |-> (i_alloc_idx != i_wr_idx);
  endproperty
  assert property (p_alloc_not_written)
  else $error("awl_data_store: entry allocated and written in one cycle");

  property p_alloc_not_forwarded;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !fwd_held[ENTRY_W'(i_alloc_idx)];
  endproperty
  assert property (p_alloc_not_forwarded)
  else $error("awl_data_store: entry %0d allocated while a forward holds it", i_alloc_idx);

  property p_fetch_present;
    @(posedge i_clk) disable iff (!i_rst_n)
    (|fetch_rd) |-> (fetch_rd[0] ? present_r[ENTRY_W'(fetch_idx[0])] : 1'b1) &&
        (fetch_rd[1] ? present_r[ENTRY_W'(fetch_idx[1])] : 1'b1);
  endproperty
  assert property (p_fetch_present)
  else $error("awl_data_store: forward fetch of an entry without its data");

  property p_one_reader_per_array;
    @(posedge i_clk) disable iff (!i_rst_n) (w_use & fetch_rd) == '0;
  endproperty
  assert property (p_one_reader_per_array)
  else $error("awl_data_store: W and a forward read one array in one cycle");

  property p_read_not_written;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> !(rd_en[0] && rd_addr[0] == ENTRY_W'(i_wr_idx)) &&
        !(rd_en[1] && rd_addr[1] == ENTRY_W'(i_wr_idx));
  endproperty
  assert property (p_read_not_written)
  else $error("awl_data_store: entry %0d read in the cycle it is written", i_wr_idx);

  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_fwd_take |-> o_fwd_valid;
  endproperty
  assert property (p_take_valid)
  else $error("awl_data_store: forward taken before both beats are fetched");
`endif

endmodule
