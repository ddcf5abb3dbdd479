// Line data buffer of one write class, filled in request order.
module awl_ingress_wdata
  import awl_pkg::*;
#(
    parameter int SLOTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // REQUESTS THAT SEND DATA
    input logic              i_req_push,
    input logic [SLOT_W-1:0] i_req_slot,
    input logic              i_req_full,

    // WRITE DATA CHANNEL
    input  logic                  i_wd_valid,
    output logic                  o_wd_ready,
    input  logic [    BEAT_W-1:0] i_wd_data,
    input  logic [BEAT_BYTES-1:0] i_wd_be,
    input  logic                  i_wd_last,

    // LINE COMPLETE
    output logic              o_done,
    output logic [SLOT_W-1:0] o_done_slot,

    // SLOT READ PORT
    input  logic                  i_rd_valid,
    input  logic [    SLOT_W-1:0] i_rd_slot,
    output logic [ LINE_BITS-1:0] o_rd_data,
    output logic [LINE_BYTES-1:0] o_rd_be
);

  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int ROWS = (SLOTS > 1) ? SLOTS : 2;  // a one-slot class keeps an unused second row
  localparam int INDEX_W = $clog2(ROWS);
  localparam int HALF_W = BEAT_W + BEAT_BYTES;  // one beat and its byte enables
  localparam int ROW_W = BEATS * HALF_W;

  // SLOT LINES
  logic [     SLOTS-1:0]                 full_r;
  logic                                  target_full;
  logic [BEAT_BYTES-1:0]                 wr_be;
  logic [     ROW_W-1:0]                 row_rd_data;
  logic [     BEATS-1:0][    BEAT_W-1:0] rd_beat_data;
  logic [     BEATS-1:0][BEAT_BYTES-1:0] rd_beat_be;

  logic                                  beat_r;
  logic                                  fire;
  logic                                  waiting_empty;
  logic                                  waiting_full;
  logic [    SLOT_W-1:0]                 head_slot;
  logic [    SLOT_W-1:0]                 target_slot;
  logic [   COUNT_W-1:0]                 unused_waiting_count;
  logic [   INDEX_W-1:0]                 write_index;
  logic [   INDEX_W-1:0]                 head_index;
  logic [   INDEX_W-1:0]                 push_index;
  logic [   INDEX_W-1:0]                 read_index;

  // WRITES WAITING FOR DATA
  awl_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_waiting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_req_push),
      .i_data (i_req_slot),
      .o_full (waiting_full),
      .i_pop  (fire && beat_r),
      .o_data (head_slot),
      .o_empty(waiting_empty),
      .o_count(unused_waiting_count)
  );

  // BEAT ACCEPT
  // A write accepted in this cycle can send beat 0 at once, so its slot bypasses the queue.
  assign o_wd_ready = i_run && (!waiting_empty || i_req_push);
  assign target_slot = waiting_empty ? i_req_slot : head_slot;
  assign fire = i_wd_valid && o_wd_ready;

  assign write_index = target_slot[INDEX_W-1:0];
  assign head_index = head_slot[INDEX_W-1:0];
  assign push_index = i_req_slot[INDEX_W-1:0];
  assign read_index = i_rd_slot[INDEX_W-1:0];

  // A full-line write is stored with every byte enable set, so a slot read needs no flag. The
  // flag is applied here, away from the slot read, because the read slot arrives late from the
  // slot pick of awl_data and already drives every macro read address. The flag is taken by the
  // queue head rather than by the target slot, which comes late from the slot allocation.
  assign target_full = waiting_empty ? i_req_full : full_r[head_index];
  assign wr_be = target_full ? '1 : i_wd_be;

  assign o_done = fire && beat_r;
  assign o_done_slot = target_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (fire) begin
      beat_r <= !beat_r;
    end
  end

  // STORAGE
  // Beat b of a slot is the half of its row at bit HALF_W * b, data below byte enables. Each half
  // is its own RAM, written by its beat's enable rather than by a write mask of the beat number,
  // which would fan out to every bit.
  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    awl_ram_2p #(
        .DEPTH(ROWS),
        .WIDTH(HALF_W),
        .ALWAYS_MACROS(1'b1)
    ) u_lines (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_valid),
        .i_rd_addr(read_index),
        .o_rd_data(row_rd_data[beat*HALF_W+:HALF_W]),
        .i_wr_en  (fire && (beat_r == 1'(beat))),
        .i_wr_addr(write_index),
        .i_wr_data({wr_be, i_wd_data}),
        .i_wr_mask('1)
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_req_push) begin
      full_r[push_index] <= i_req_full;
    end
  end

  // READ PORT
  always_comb begin
    for (int beat = 0; beat < BEATS; beat++) begin
      {rd_beat_be[beat], rd_beat_data[beat]} = row_rd_data[beat*HALF_W+:HALF_W];
    end
  end

  assign o_rd_data = rd_beat_data;
  assign o_rd_be   = rd_beat_be;

  // Slot numbers are below SLOTS, so their upper bits are always zero.
  logic unused_slot_bits;
  assign unused_slot_bits = ^{target_slot, i_req_slot, i_rd_slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_last_on_second_beat;
    @(posedge i_clk) disable iff (!i_rst_n) fire |-> (i_wd_last == beat_r);
  endproperty
  assert property (p_last_on_second_beat)
  else $error("awl_ingress_wdata: last flag on the wrong beat");

  property p_push_has_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_push |-> !waiting_full;
  endproperty
  assert property (p_push_has_room)
  else $error("awl_ingress_wdata: more writes waiting than slots");

  property p_slot_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_push |-> (int'(i_req_slot) < SLOTS);
  endproperty
  assert property (p_slot_in_range)
  else $error("awl_ingress_wdata: slot out of range");

  // A slot is read only after both beats are in and its write has committed, and it takes new
  // beats only after it has been freed and taken again.
  property p_read_not_written;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rd_valid && fire) |-> (read_index != write_index);
  endproperty
  assert property (p_read_not_written)
  else $error("awl_ingress_wdata: slot read in the cycle one of its beats is written");

  property p_read_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (int'(i_rd_slot) < SLOTS);
  endproperty
  assert property (p_read_in_range)
  else $error("awl_ingress_wdata: read slot out of range");

  property p_second_beat_has_head;
    @(posedge i_clk) disable iff (!i_rst_n) (fire && beat_r) |-> !waiting_empty;
  endproperty
  assert property (p_second_beat_has_head)
  else $error("awl_ingress_wdata: second beat without a waiting write");
`endif

endmodule
