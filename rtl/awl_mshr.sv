// Line miss trackers and the write-back buffer bookkeeping.
module awl_mshr
  import awl_pkg::*;
#(
    parameter int SETS       = 2048,
    parameter int WAYS       = 16,
    parameter int TRACKERS   = 64,
    parameter int WB_ENTRIES = 16
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input commit_t i_commit,

    // SEARCHES, LAUNCHED IN P1
    input  logic                  i_lk_valid,
    input  logic [    LINE_W-1:0] i_lk_line,
    input  logic [ SET_IDX_W-1:0] i_lk_set,
    output logic                  o_lk_trk_hit,
    output logic [ TRK_IDX_W-1:0] o_lk_trk_idx,
    output logic                  o_lk_trk_mergeable,
    output logic                  o_lk_wb_hit,
    output logic [  WB_IDX_W-1:0] o_lk_wb_idx,
    output logic                  o_lk_wb_fwd_ok,
    output logic [  MAX_WAYS-1:0] o_lk_held_ways,
    output logic [  TRACKERS-1:0] o_trk_free,
    output logic [  TRACKERS-1:0] o_trk_sealed,
    output logic [WB_ENTRIES-1:0] o_wb_free,
    output logic                  o_evt_trk_close,
    output logic                  o_evt_wb_free,

    // MEMORY ISSUE
    output logic                 o_ar_valid,
    input  logic                 i_ar_ready,
    output logic [TRK_IDX_W-1:0] o_ar_trk,
    output logic [   LINE_W-1:0] o_ar_line,
    output logic                 o_aw_valid,
    input  logic                 i_aw_ready,
    output logic [ WB_IDX_W-1:0] o_aw_wb,
    output logic [   LINE_W-1:0] o_aw_line,
    input  logic                 i_fill_done_valid,
    input  logic [TRK_IDX_W-1:0] i_fill_done_trk,
    input  logic [ AXI_ID_W-1:0] i_fill_done_buf,
    input  logic                 i_fill_done_err,
    input  logic                 i_b_valid,
    input  logic [ WB_IDX_W-1:0] i_b_wb,
    input  logic                 i_b_err,

    // FILLS AND LINE STORE
    output logic                      o_fill_valid,
    input  logic                      i_fill_ready,
    output fill_cmd_t                 o_fill,
    input  logic                      i_fill_closed_valid,
    input  logic      [TRK_IDX_W-1:0] i_fill_closed_trk,
    input  logic                      i_wb_ready_valid,
    input  logic      [ WB_IDX_W-1:0] i_wb_ready_idx,
    input  logic                      i_fwd_done_valid,
    input  logic      [ WB_IDX_W-1:0] i_fwd_done_idx,

    // INTERNAL OPERATIONS
    output logic     o_in_valid,
    input  logic     i_in_ready,
    output pipe_op_t o_in_op,

    // ERRORS
    output logic              o_rd_err,
    output logic [LINE_W-1:0] o_rd_err_line,
    output logic              o_wr_err,
    output logic [LINE_W-1:0] o_wr_err_line
);

  logic [MAX_WB-1:0]             wb_busy;
  logic [MAX_WB-1:0][LINE_W-1:0] wb_line;
  logic [MAX_WB-1:0]             wb_release;

  // TRACKERS
  awl_mshr_trk #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_trk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_commit           (i_commit),
      .i_lk_valid         (i_lk_valid),
      .i_lk_line          (i_lk_line),
      .i_lk_set           (i_lk_set),
      .o_lk_hit           (o_lk_trk_hit),
      .o_lk_idx           (o_lk_trk_idx),
      .o_lk_mergeable     (o_lk_trk_mergeable),
      .o_lk_held_ways     (o_lk_held_ways),
      .o_free             (o_trk_free),
      .o_sealed           (o_trk_sealed),
      .o_evt_close        (o_evt_trk_close),
      .i_wb_busy          (wb_busy),
      .i_wb_line          (wb_line),
      .i_wb_release       (wb_release),
      .o_ar_valid         (o_ar_valid),
      .i_ar_ready         (i_ar_ready),
      .o_ar_trk           (o_ar_trk),
      .o_ar_line          (o_ar_line),
      .i_fill_done_valid  (i_fill_done_valid),
      .i_fill_done_trk    (i_fill_done_trk),
      .i_fill_done_buf    (i_fill_done_buf),
      .i_fill_done_err    (i_fill_done_err),
      .o_fill_valid       (o_fill_valid),
      .i_fill_ready       (i_fill_ready),
      .o_fill             (o_fill),
      .i_fill_closed_valid(i_fill_closed_valid),
      .i_fill_closed_trk  (i_fill_closed_trk),
      .o_in_valid         (o_in_valid),
      .i_in_ready         (i_in_ready),
      .o_in_op            (o_in_op),
      .o_rd_err           (o_rd_err),
      .o_rd_err_line      (o_rd_err_line)
  );

  // WRITE-BACK ENTRIES
  awl_mshr_wb #(
      .WB_ENTRIES(WB_ENTRIES)
  ) u_wb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (i_commit),
      .i_lk_valid      (i_lk_valid),
      .i_lk_line       (i_lk_line),
      .o_lk_hit        (o_lk_wb_hit),
      .o_lk_idx        (o_lk_wb_idx),
      .o_lk_fwd_ok     (o_lk_wb_fwd_ok),
      .o_free          (o_wb_free),
      .o_evt_free      (o_evt_wb_free),
      .o_busy          (wb_busy),
      .o_line          (wb_line),
      .o_release       (wb_release),
      .o_aw_valid      (o_aw_valid),
      .i_aw_ready      (i_aw_ready),
      .o_aw_wb         (o_aw_wb),
      .o_aw_line       (o_aw_line),
      .i_b_valid       (i_b_valid),
      .i_b_wb          (i_b_wb),
      .i_b_err         (i_b_err),
      .i_ready_valid   (i_wb_ready_valid),
      .i_ready_idx     (i_wb_ready_idx),
      .i_fwd_done_valid(i_fwd_done_valid),
      .i_fwd_done_idx  (i_fwd_done_idx),
      .o_wr_err        (o_wr_err),
      .o_wr_err_line   (o_wr_err_line)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [MAX_WB-1:0] ar_line_entry;

  always_comb begin
    for (int e = 0; e < MAX_WB; e++) begin
      ar_line_entry[e] = wb_busy[e] && (wb_line[e] == o_ar_line);
    end
  end

  property p_no_read_behind_write;
    @(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> (ar_line_entry == '0);
  endproperty
  assert property (p_no_read_behind_write)
  else $error("awl_mshr: AR for line %h while a write-back entry holds it", o_ar_line);
`endif

endmodule
