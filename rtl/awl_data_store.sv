// Write-back line store: one line and its byte enables per write-back entry.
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

    // FORWARD READ
    input  logic [ WB_IDX_W-1:0] i_fwd_idx,
    output logic                 o_fwd_present,
    output logic [LINE_BITS-1:0] o_fwd_data,
    output logic                 o_fwd_poison,

    // W READ
    input  logic                  i_ls_rd_valid,
    input  logic [  WB_IDX_W-1:0] i_ls_rd_idx,
    input  logic                  i_ls_rd_beat,
    output logic [    BEAT_W-1:0] o_ls_rdata,
    output logic [BEAT_BYTES-1:0] o_ls_rstrb
);

  // Flops rather than an SRAM, because W and forwards read in parallel with writes and W wants
  // its data in the next cycle.
  logic [WB_ENTRIES-1:0][LINE_BITS-1:0] data_r;
  logic [WB_ENTRIES-1:0][LINE_BYTES-1:0] be_r;
  logic [WB_ENTRIES-1:0] poison_r;
  logic [WB_ENTRIES-1:0] present_r;
  logic ready_valid_r;
  logic [WB_IDX_W-1:0] ready_idx_r;
  logic [BEAT_W-1:0] rdata_r;
  logic [BEAT_BYTES-1:0] rstrb_r;
  logic fwd_present;
  logic [LINE_BITS-1:0] fwd_data;
  logic fwd_poison;
  logic ls_present;
  logic [LINE_BITS-1:0] ls_line;
  logic [LINE_BYTES-1:0] ls_be;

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

  // LINES
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < WB_ENTRIES; entry++) begin
      if (i_wr_valid && i_wr_idx == WB_IDX_W'(entry)) begin
        data_r[entry]   <= i_wr_data;
        be_r[entry]     <= i_wr_be;
        poison_r[entry] <= i_wr_poison;
      end
    end
    ready_idx_r <= i_wr_idx;
  end

  assign o_wb_ready_valid = ready_valid_r;
  assign o_wb_ready_idx   = ready_idx_r;

  // READ PORTS
  always_comb begin
    fwd_present = 1'b0;
    fwd_data = '0;
    fwd_poison = 1'b0;
    ls_present = 1'b0;
    ls_line = '0;
    ls_be = '0;
    for (int entry = 0; entry < WB_ENTRIES; entry++) begin
      if (i_fwd_idx == WB_IDX_W'(entry)) begin
        fwd_present = present_r[entry];
        fwd_data = data_r[entry];
        fwd_poison = poison_r[entry];
      end
      if (i_ls_rd_idx == WB_IDX_W'(entry)) begin
        ls_present = present_r[entry];
        ls_line = data_r[entry];
        ls_be = be_r[entry];
      end
    end
  end

  assign o_fwd_present = fwd_present;
  assign o_fwd_data = fwd_data;
  assign o_fwd_poison = fwd_poison;

  always_ff @(posedge i_clk) begin
    if (i_ls_rd_valid) begin
      rdata_r <= ls_line[int'(i_ls_rd_beat)*BEAT_W+:BEAT_W];
      rstrb_r <= ls_be[int'(i_ls_rd_beat)*BEAT_BYTES+:BEAT_BYTES];
    end
  end

  assign o_ls_rdata = rdata_r;
  assign o_ls_rstrb = rstrb_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_read_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_ls_rd_valid |-> ls_present;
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

  property p_alloc_not_written;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_valid && i_wr_valid) |-> (i_alloc_idx != i_wr_idx);
  endproperty
  assert property (p_alloc_not_written)
  else $error("awl_data_store: entry allocated and written in one cycle");
`endif

endmodule
