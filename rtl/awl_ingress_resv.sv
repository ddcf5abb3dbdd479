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

    // ISSUE REGISTER AND PIPELINE
    input logic [    ENTRY_W-1:0]              i_issue_idx,
    input logic [PIPE_STAGES-1:0]              i_stage_valid,
    input logic [PIPE_STAGES-1:0][ENTRY_W-1:0] i_stage_idx,

    // TO THE TAG PIPELINE
    output logic       [RESV_CNT_W-1:0] o_resv_trk_count,
    output logic       [RESV_CNT_W-1:0] o_resv_wb_count,
    output resv_hold_t                  o_issue_resv,
    output resv_rank_t                  o_p3_rank,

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
  assign o_issue_resv.trk = i_hold_trk[i_issue_idx];
  assign o_issue_resv.wb  = i_hold_wb[i_issue_idx];

  // RANK, COUNTED IN P2 FOR P3
  // The rank counts the holders older than the operation that are still waiting in its P3 cycle,
  // so the oldest holder needs one free member, the next one two, and so on. The operation then in
  // P4 is left out and flagged, because P3 counts its take apart. The operation now in P4 has taken
  // its member by then, unless it is returned, and a return that keeps or sets its reservation is
  // added as one late bit after the population count.
  localparam int P2 = 1;
  localparam int P3 = 2;
  localparam int P4 = 3;

  logic       [   ENTRIES-1:0] p2_older;
  logic       [   ENTRIES-1:0] p3_entry;
  logic       [   ENTRIES-1:0] p4_entry;
  logic       [   ENTRIES-1:0] waiting_trk;
  logic       [   ENTRIES-1:0] waiting_wb;
  logic       [RESV_CNT_W-1:0] waiting_trk_count;
  logic       [RESV_CNT_W-1:0] waiting_wb_count;
  logic                        kept_trk;
  logic                        kept_wb;
  logic                        trk_take_older;
  logic                        wb_take_older;
  resv_rank_t                  rank_r;

  assign p2_older = i_stage_valid[P2] ? i_older[i_stage_idx[P2]] : '0;
  assign p3_entry = ENTRIES'(i_stage_valid[P3]) << i_stage_idx[P3];
  assign p4_entry = ENTRIES'(i_stage_valid[P4]) << i_stage_idx[P4];
  assign waiting_trk = p2_older & i_hold_trk & ~p3_entry & ~p4_entry;
  assign waiting_wb = p2_older & i_hold_wb & ~p3_entry & ~p4_entry;
  assign trk_take_older = ((p2_older & i_commit_ret) != '0) && (i_commit_reason == RET_TRK_FULL);
  assign wb_take_older = ((p2_older & i_commit_ret) != '0) && (i_commit_reason == RET_WB_FULL);
  assign kept_trk = ((p2_older & i_commit_ret & i_hold_trk) != '0) || trk_take_older;
  assign kept_wb = ((p2_older & i_commit_ret & i_hold_wb) != '0) || wb_take_older;

  assign waiting_trk_count = count_ones(waiting_trk);
  assign waiting_wb_count = count_ones(waiting_wb);

  // The late bit chooses between the count and the count plus one, so that the commit passes a
  // mux rather than the carry chain of the population count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_r <= '0;
    end else begin
      rank_r.trk    <= kept_trk ? waiting_trk_count + RESV_CNT_W'(1) : waiting_trk_count;
      rank_r.wb     <= kept_wb ? waiting_wb_count + RESV_CNT_W'(1) : waiting_wb_count;
      rank_r.trk_p4 <= ((p2_older & p3_entry & i_hold_trk) != '0);
      rank_r.wb_p4  <= ((p2_older & p3_entry & i_hold_wb) != '0);
    end
  end

  assign o_p3_rank = rank_r;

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

  // The rank counted in P2 equals the count over the holders of the P3 cycle.
  logic [ENTRIES-1:0] check_p3_older;

  assign check_p3_older = i_older[i_stage_idx[P3]] & ~p4_entry;

  property p_rank_trk;
    @(posedge i_clk) disable iff (!i_rst_n) i_stage_valid[P3] |-> (rank_r.trk == count_ones(
        check_p3_older & i_hold_trk
    )) && (rank_r.trk_p4 == ((i_older[i_stage_idx[P3]] & p4_entry & i_hold_trk) != '0));
  endproperty
  assert property (p_rank_trk)
  else $error("awl_ingress_resv: tracker rank differs from the older holders in P3");

  property p_rank_wb;
    @(posedge i_clk) disable iff (!i_rst_n) i_stage_valid[P3] |-> (rank_r.wb == count_ones(
        check_p3_older & i_hold_wb
    )) && (rank_r.wb_p4 == ((i_older[i_stage_idx[P3]] & p4_entry & i_hold_wb) != '0));
  endproperty
  assert property (p_rank_wb)
  else $error("awl_ingress_resv: write-back rank differs from the older holders in P3");

  cover property (@(posedge i_clk) disable iff (!i_rst_n) trk_count_r > RESV_CNT_W'(1));
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r > RESV_CNT_W'(1));
`endif

endmodule
