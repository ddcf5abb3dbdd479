// Formal harness: the tag pipeline and the line trackers, with every other neighbour free.
module awl_formal_trk
  import awl_pkg::*;
  import awl_mshr_pkg::*;
#(
    parameter int SETS       = 4,
    parameter int WAYS       = 4,
    parameter int TRACKERS   = 4,
    parameter int WB_ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE PORT
    input logic     i_issue_valid,
    input pipe_op_t i_issue_op,

    // FREE CHOICES OF THE PARTITION TABLE, DATA BANKS AND CONFIGURATION
    input part_entry_t                                    i_part_entry,
    input logic        [     PARTS-1:0]                   i_part_over_max,
    input logic        [     PARTS-1:0]                   i_part_above_min,
    input logic        [     PARTS-1:0]                   i_part_at_max,
    input logic                                           i_stash_over_quota,
    input resv_hold_t                                     i_issue_resv,
    input resv_rank_t                                     i_p3_rank,
    input logic        [RESV_CNT_W-1:0]                   i_resv_trk_count,
    input logic        [RESV_CNT_W-1:0]                   i_resv_wb_count,
    input logic        [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] i_bank_q_free,
    input logic        [    LINE_W-1:0]                   i_maint_lo,
    input logic        [    LINE_W-1:0]                   i_maint_hi,
    input logic                                           i_inj_parity,

    // FREE CHOICES OF THE WRITE-BACK ENTRIES
    input logic                              i_lk_wb_hit,
    input logic [  WB_IDX_W-1:0]             i_lk_wb_idx,
    input logic                              i_lk_wb_fwd_ok,
    input logic [WB_ENTRIES-1:0]             i_wb_free,
    input logic [    MAX_WB-1:0]             i_wb_busy,
    input logic [    MAX_WB-1:0][LINE_W-1:0] i_wb_line,
    input logic [    MAX_WB-1:0]             i_wb_release,

    // FREE CHOICES OF THE MEMORY PORT AND DATA BANKS
    input logic                 i_ar_ready,
    input logic                 i_fill_done_valid,
    input logic [TRK_IDX_W-1:0] i_fill_done_trk,
    input logic [ AXI_ID_W-1:0] i_fill_done_buf,
    input logic                 i_fill_done_err,
    input logic                 i_fill_ready,
    input logic                 i_fill_closed_valid,
    input logic [TRK_IDX_W-1:0] i_fill_closed_trk,
    input logic                 i_in_ready
);

  localparam int STAGES = 4;  // P1 to P4, as the issue rule of the ingress counts them

  // TAG PIPELINE
  logic                     init_done;
  logic     [TAG_BANKS-1:0] tag_bank_stall;
  logic                     lk_valid;
  logic     [   LINE_W-1:0] lk_line;
  logic     [SET_IDX_W-1:0] lk_set;
  logic                     lk_trk_hit;
  logic     [TRK_IDX_W-1:0] lk_trk_idx;
  logic                     lk_trk_mergeable;
  logic     [ MAX_WAYS-1:0] lk_held_ways;
  logic     [ TRACKERS-1:0] trk_free;
  logic     [ TRACKERS-1:0] trk_sealed;
  commit_t                  commit;
  logic                     in_valid;
  pipe_op_t                 in_op;

  /* verilator lint_off PINCONNECTEMPTY */
  awl_tagpipe #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_tagpipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (init_done),
      .i_issue_valid     (i_issue_valid),
      .i_issue_op        (i_issue_op),
      .o_tag_bank_busy   (),
      .o_tag_bank_stall  (tag_bank_stall),
      .o_part_pid        (),
      .i_part_entry      (i_part_entry),
      .i_part_over_max   (i_part_over_max),
      .i_part_above_min  (i_part_above_min),
      .i_part_at_max     (i_part_at_max),
      .o_stash_pid       (),
      .i_stash_over_quota(i_stash_over_quota),
      .o_lk_valid        (lk_valid),
      .o_lk_line         (lk_line),
      .o_lk_set          (lk_set),
      .i_lk_trk_hit      (lk_trk_hit),
      .i_lk_trk_idx      (lk_trk_idx),
      .i_lk_trk_mergeable(lk_trk_mergeable),
      .i_lk_wb_hit       (i_lk_wb_hit),
      .i_lk_wb_idx       (i_lk_wb_idx),
      .i_lk_wb_fwd_ok    (i_lk_wb_fwd_ok),
      .i_lk_held_ways    (lk_held_ways),
      .i_trk_free        (trk_free),
      .i_trk_sealed      (trk_sealed),
      .i_wb_free         (i_wb_free),
      .i_issue_resv      (i_issue_resv),
      .i_p3_rank         (i_p3_rank),
      .i_resv_trk_count  (i_resv_trk_count),
      .i_resv_wb_count   (i_resv_wb_count),
      .i_bank_q_free     (i_bank_q_free),
      .i_maint_lo        (i_maint_lo),
      .i_maint_hi        (i_maint_hi),
      .i_inj_parity      (i_inj_parity),
      .o_inj_parity_done (),
      .o_par_err         (),
      .o_par_err_set     (),
      .o_par_err_way     (),
      .o_par_lost_dirty  (),
      .o_par_inexact     (),
      .o_commit          (commit)
  );

  // TRACKERS
  awl_mshr_trk #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .TRACKERS(TRACKERS)
  ) u_trk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_commit           (commit),
      .i_lk_valid         (lk_valid),
      .i_lk_line          (lk_line),
      .i_lk_set           (lk_set),
      .o_lk_hit           (lk_trk_hit),
      .o_lk_idx           (lk_trk_idx),
      .o_lk_mergeable     (lk_trk_mergeable),
      .o_lk_held_ways     (lk_held_ways),
      .o_free             (trk_free),
      .o_sealed           (trk_sealed),
      .o_evt_close        (),
      .i_wb_busy          (i_wb_busy),
      .i_wb_line          (i_wb_line),
      .i_wb_release       (i_wb_release),
      .o_ar_valid         (),
      .i_ar_ready         (i_ar_ready),
      .o_ar_trk           (),
      .o_ar_line          (),
      .i_fill_done_valid  (i_fill_done_valid),
      .i_fill_done_trk    (i_fill_done_trk),
      .i_fill_done_buf    (i_fill_done_buf),
      .i_fill_done_err    (i_fill_done_err),
      .o_fill_valid       (),
      .i_fill_ready       (i_fill_ready),
      .o_fill             (),
      .i_fill_closed_valid(i_fill_closed_valid),
      .i_fill_closed_trk  (i_fill_closed_trk),
      .o_in_valid         (in_valid),
      .i_in_ready         (i_in_ready),
      .o_in_op            (in_op),
      .o_rd_err           (),
      .o_rd_err_line      ()
  );

  // ENVIRONMENT
  logic [STAGES-1:0]             history_valid;
  logic [STAGES-1:0]             history_mt;
  logic [STAGES-1:0][LINE_W-1:0] history_line;

  awl_formal_env #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .HISTORY   (STAGES)
  ) u_env (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_valid   (i_issue_valid),
      .i_issue_op      (i_issue_op),
      .i_init_done     (init_done),
      .i_tag_bank_stall(tag_bank_stall),
      .o_history_valid (history_valid),
      .o_history_mt    (history_mt),
      .o_history_line  (history_line),
      .o_history_set   (),
      .i_commit        (commit),
      .i_trk_free      (trk_free),
      .i_wb_free       ('1),
      .i_awvalid       (1'b0),
      .i_awready       (1'b0),
      .i_awid          ('0),
      .i_awaddr        ('0),
      .i_wvalid        (1'b0),
      .i_wready        (1'b0),
      .i_wlast         (1'b0),
      .i_bvalid        (1'b0),
      .i_bready        (1'b0),
      .i_bid           ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // INTERNAL OPERATIONS
  // The ingress keeps the invalidate of a failed fill from the tracker's request until it commits,
  // and may issue it again after a return. awl_mshr_trk checks the commit of it
  // (p_invalidate_expected, p_invalidate_matches).
  logic     [        TRACKERS-1:0] in_held_r;
  pipe_op_t                        in_op_r    [TRACKERS];
  logic     [$clog2(TRACKERS)-1:0] in_trk;
  logic     [$clog2(TRACKERS)-1:0] issue_trk;
  logic     [$clog2(TRACKERS)-1:0] commit_trk;
  logic                            in_done;

  assign in_trk     = in_op.trk[$clog2(TRACKERS)-1:0];
  assign issue_trk  = i_issue_op.trk[$clog2(TRACKERS)-1:0];
  assign commit_trk = commit.op.trk[$clog2(TRACKERS)-1:0];
  assign in_done    = commit.valid && !commit.ret && (commit.op.op == OP_FILL_ERR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_held_r <= '0;
    end else begin
      if (in_done && (32'(commit.op.trk) < TRACKERS)) begin
        in_held_r[commit_trk] <= 1'b0;
      end
      if (in_valid && i_in_ready) begin
        in_held_r[in_trk] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid && i_in_ready) begin
      in_op_r[in_trk] <= in_op;
    end
  end

  always_comb begin
    if (i_issue_valid && (i_issue_op.op == OP_FILL_ERR)) begin
      assume (32'(i_issue_op.trk) < TRACKERS);
      assume (in_held_r[issue_trk] && (i_issue_op == in_op_r[issue_trk]));
    end
  end

  // FILL EVENTS
  // The same rules are asserted by awl_mshr_trk (p_fill_expected, p_close_expected).
  logic [$clog2(TRACKERS)-1:0] done_trk;
  logic [$clog2(TRACKERS)-1:0] closed_trk;

  assign done_trk   = i_fill_done_trk[$clog2(TRACKERS)-1:0];
  assign closed_trk = i_fill_closed_trk[$clog2(TRACKERS)-1:0];

  always_comb begin
    if (i_fill_done_valid) begin
      assume (32'(i_fill_done_trk) < TRACKERS);
      assume (u_trk.state_r[done_trk] == TRK_AR_SENT);
    end
    if (i_fill_closed_valid) begin
      assume (32'(i_fill_closed_trk) < TRACKERS);
      assume (u_trk.state_r[closed_trk] inside {TRK_FILLING, TRK_ERR_PEND, TRK_ERR_OUT,
                                                TRK_ERR_WAIT});
    end
  end

  // INDUCTION INVARIANTS
  // The issue history agrees with the search port in P1 and the commit port in P4, and the
  // checker's record of a tracker's line is the tracker's own line while it is open.
  logic                history_kept;
  logic                search_kept;
  logic                history_distinct;
  logic [TRACKERS-1:0] line_kept;
  logic [TRACKERS-1:0] in_kept;
  logic                in_out_kept;

  // An operation in P2 that shares its line with an open tracker found that tracker in its search,
  // because the operations ahead of it never share its line.
  always_comb begin
    search_kept = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (history_valid[1] && !history_mt[1] && !trk_free[t] &&
          (u_env.u_check.trk_line_r[t] == history_line[1]) && !lk_trk_hit) begin
        search_kept = 1'b0;
      end
    end
  end

  // The issue rule holds between every two operations in the pipeline.
  always_comb begin
    history_distinct = 1'b1;
    for (int a = 0; a < STAGES; a++) begin
      for (int b = a + 1; b < STAGES; b++) begin
        if (history_valid[a] && !history_mt[a] && history_valid[b] && !history_mt[b] &&
            (history_line[a] == history_line[b])) begin
          history_distinct = 1'b0;
        end
      end
    end
  end

  assign history_kept = (history_valid[0] == lk_valid) &&
      (!lk_valid || (history_line[0] == lk_line)) &&
      (history_valid[STAGES-1] == commit.valid) &&
      (!commit.valid || ((history_line[STAGES-1] == commit.op.line) &&
                         (history_mt[STAGES-1] == (commit.op.cls == CLS_MT)) &&
                         ((commit.op.cls == CLS_MT) == (commit.op.op inside {OP_CLEAN, OP_INVALIDATE}))));

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      line_kept[t] = trk_free[t] || (u_env.u_check.trk_line_r[t] == u_trk.line_r[t]);
      in_kept[t] = (in_held_r[t] == (u_trk.state_r[t] == TRK_ERR_WAIT)) &&
          (!in_held_r[t] || ((in_op_r[t].op == OP_FILL_ERR) && (in_op_r[t].cls == CLS_IN) &&
                             (in_op_r[t].trk == TRK_IDX_W'(t)) &&
                             (in_op_r[t].line == u_trk.line_r[t]) &&
                             (in_op_r[t].way == u_trk.way_r[t]))) &&
          ((u_trk.state_r[t] == TRK_ERR_OUT) == (in_valid && (in_op.trk == TRK_IDX_W'(t))));
    end
  end

  assign in_out_kept = !in_valid || ((32'(in_op.trk) < TRACKERS) && (in_op.op == OP_FILL_ERR) &&
                                     (in_op.cls == CLS_IN) && (in_op.line == u_trk.line_r[in_trk]) &&
                                     (in_op.way == u_trk.way_r[in_trk]));

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_trk_history_kept : assert (history_kept);
      a_trk_search_kept : assert (search_kept);
      a_trk_history_distinct : assert (history_distinct);
      a_trk_line_kept : assert (line_kept == '1);
      a_trk_in_kept : assert (in_kept == '1);
      a_trk_in_out_kept : assert (in_out_kept);
    end
  end

  // COVER
  // Two trackers open at once on one set.
  logic same_set_open;

  assign same_set_open = !trk_free[0] && !trk_free[1] && (u_trk.line_r[0][$clog2(
      SETS
  )-1:0] == u_trk.line_r[1][$clog2(
      SETS
  )-1:0]);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_two_open_one_set : cover (same_set_open);
    end
  end

endmodule
