// Tracker and write-back reservations of the entries returned for want of one.
module awl_ingress_resv
  import awl_pkg::*;
#(
    parameter int ENTRIES = 40,
    parameter int ENTRY_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input logic [ENTRIES-1:0]              i_hold_trk,
    input logic [ENTRIES-1:0]              i_hold_wb,
    input logic [ENTRIES-1:0]              i_free,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,

    // COMMIT
    input logic [ENTRIES-1:0] i_commit_ret,
    input logic [ENTRIES-1:0] i_commit_done,
    input ret_e               i_commit_reason,
    input logic               i_commit_trk_take,
    input logic               i_commit_wb_take,

    // ISSUE REGISTER
    input logic [ENTRY_W-1:0] i_issue_idx,

    // TO THE TAG PIPELINE
    output logic       [RESV_CNT_W-1:0] o_resv_trk_count,
    output logic       [RESV_CNT_W-1:0] o_resv_wb_count,
    output resv_hold_t                  o_issue_resv,

    // TO THE SLEEPERS
    output logic o_trk_unheld,
    output logic o_wb_unheld
);

  function automatic logic [RESV_CNT_W-1:0] count_ones(input logic [ENTRIES-1:0] vector);
    logic [RESV_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < ENTRIES; i++) count += RESV_CNT_W'(vector[i]);
    return count;
  endfunction

  // TAKE AND DROP
  logic trk_take;
  logic trk_drop;
  logic wb_take;
  logic wb_drop;

  assign trk_take = ((i_commit_ret & ~i_hold_trk) != '0) && (i_commit_reason == RET_TRK_FULL);
  assign wb_take = ((i_commit_ret & ~i_hold_wb) != '0) && (i_commit_reason == RET_WB_FULL);
  assign trk_drop = ((i_commit_done & i_hold_trk) != '0);
  assign wb_drop = ((i_commit_done & i_hold_wb) != '0);

  // A holder that commits without taking a member leaves the pool as it was, so no free event
  // follows. Its sleepers are woken here instead, because a younger holder may have been refused
  // only for the reservation that has now gone.
  assign o_trk_unheld = trk_drop && !i_commit_trk_take;
  assign o_wb_unheld = wb_drop && !i_commit_wb_take;

  // RESERVED COUNTS
  logic [RESV_CNT_W-1:0] trk_count_r;
  logic [RESV_CNT_W-1:0] wb_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_count_r <= '0;
      wb_count_r  <= '0;
    end else begin
      trk_count_r <= trk_count_r + RESV_CNT_W'(trk_take) - RESV_CNT_W'(trk_drop);
      wb_count_r  <= wb_count_r + RESV_CNT_W'(wb_take) - RESV_CNT_W'(wb_drop);
    end
  end

  assign o_resv_trk_count = trk_count_r;
  assign o_resv_wb_count  = wb_count_r;

  // ISSUED OPERATION
  // The rank counts the holders accepted before the issued entry, so the oldest holder needs one
  // free member, the next one two, and so on.
  logic [ENTRIES-1:0] issue_older;

  assign issue_older = i_older[i_issue_idx];
  assign o_issue_resv.trk = i_hold_trk[i_issue_idx];
  assign o_issue_resv.wb = i_hold_wb[i_issue_idx];
  assign o_issue_resv.trk_rank = count_ones(issue_older & i_hold_trk);
  assign o_issue_resv.wb_rank = count_ones(issue_older & i_hold_wb);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_resv_trk_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_hold_trk & i_free) == '0;
  endproperty
  assert property (p_resv_trk_held)
  else $error("awl_ingress_resv: tracker reservation held by a free entry");

  property p_resv_wb_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_hold_wb & i_free) == '0;
  endproperty
  assert property (p_resv_wb_held)
  else $error("awl_ingress_resv: write-back reservation held by a free entry");

  property p_resv_trk_count;
    @(posedge i_clk) disable iff (!i_rst_n) trk_count_r == count_ones(
        i_hold_trk
    );
  endproperty
  assert property (p_resv_trk_count)
  else $error("awl_ingress_resv: tracker reservation count differs from its holders");

  property p_resv_wb_count;
    @(posedge i_clk) disable iff (!i_rst_n) wb_count_r == count_ones(
        i_hold_wb
    );
  endproperty
  assert property (p_resv_wb_count)
  else $error("awl_ingress_resv: write-back reservation count differs from its holders");

  cover property (@(posedge i_clk) disable iff (!i_rst_n) trk_count_r > RESV_CNT_W'(1));
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r > RESV_CNT_W'(1));
`endif

endmodule
