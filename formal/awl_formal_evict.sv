// Formal harness: the tag pipeline alone, with the trackers stood in for by a record of their lines.
module awl_formal_evict
  import awl_pkg::*;
#(
    parameter int SETS       = 4,
    parameter int WAYS       = 4,
    parameter int TRACKERS   = 4,
    parameter int WB_ENTRIES = 4,
    // Read by the proof and reach tasks only.
    /* verilator lint_off UNUSEDPARAM */
    parameter int GROUP      = 0,  // invariant group asserted, 0 for all
    parameter int LINE_SPAN  = 4   // low line address bits that operations may set
    /* verilator lint_on UNUSEDPARAM */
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
    input logic                  i_lk_wb_hit,
    input logic [  WB_IDX_W-1:0] i_lk_wb_idx,
    input logic                  i_lk_wb_fwd_ok,
    input logic [WB_ENTRIES-1:0] i_wb_free,

    // TRACKER CHOICES: SEARCH RESULTS, CLOSES AND FAILED FILLS
    input logic                 i_lk_trk_hit,
    input logic [TRK_IDX_W-1:0] i_lk_trk_idx,
    input logic                 i_lk_trk_mergeable,
    input logic [ MAX_WAYS-1:0] i_lk_held_ways,
    input logic [ TRACKERS-1:0] i_trk_sealed,
    input logic [ TRACKERS-1:0] i_trk_close,
    input logic [ TRACKERS-1:0] i_trk_fail
);

  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int PICK_W = $clog2(TRACKERS);
  localparam int TAG_W = tag_w(SET_W);
  localparam int ENTRY_W = tag_entry_w(SET_W);
  localparam int ROW_W = tag_row_w(WAYS, SET_W);
  localparam int ROWS = SETS / TAG_BANKS;
  localparam int ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WBUF_DEPTH = 1;  // slots of a row write buffer
  localparam int VALID_BIT = ENTRY_W - TAG_W - 1;  // below the tag
  localparam int DIRTY_BIT = ENTRY_W - TAG_W - 2;
  localparam int HIST = 3;  // window entries, P4 to P6
  localparam int STAGES = 4;  // P1 to P4, as the issue rule of the ingress counts them
  localparam int HISTORY = 6;  // P1 to P6

  // TAG PIPELINE
  logic                    init_done;
  logic    [TAG_BANKS-1:0] tag_bank_stall;
  logic                    lk_valid;
  logic    [   LINE_W-1:0] lk_line;
  logic    [SET_IDX_W-1:0] lk_set;
  logic    [ TRACKERS-1:0] trk_free;
  commit_t                 commit;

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
      .i_lk_trk_hit      (i_lk_trk_hit),
      .i_lk_trk_idx      (i_lk_trk_idx),
      .i_lk_trk_mergeable(i_lk_trk_mergeable),
      .i_lk_wb_hit       (i_lk_wb_hit),
      .i_lk_wb_idx       (i_lk_wb_idx),
      .i_lk_wb_fwd_ok    (i_lk_wb_fwd_ok),
      .i_lk_held_ways    (i_lk_held_ways),
      .i_trk_free        (trk_free),
      .i_trk_sealed      (i_trk_sealed),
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
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  logic [HISTORY-1:0]                history_valid;
  logic [HISTORY-1:0]                history_mt;
  logic [HISTORY-1:0][   LINE_W-1:0] history_line;
  logic [HISTORY-1:0][SET_IDX_W-1:0] history_set;

  awl_formal_env #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .HISTORY   (HISTORY)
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
      .o_history_set   (history_set),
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

  // TRACKER RECORD
  // A tracker opens with the commit that allocates it and may close in any later cycle, unless
  // its fill failed with a way. Such a tracker waits for the live commit of its invalidate.
  logic                 commit_live;
  logic                 trk_alloc;
  logic                 err_commit;
  logic [   PICK_W-1:0] commit_trk;
  logic [   PICK_W-1:0] err_trk;
  logic [ TRACKERS-1:0] trk_open_r;
  logic [ TRACKERS-1:0] trk_err_r;
  logic [ TRACKERS-1:0] trk_has_way_r;
  logic [   LINE_W-1:0] trk_line_r    [TRACKERS];
  logic [SET_IDX_W-1:0] trk_set_r     [TRACKERS];
  logic [WAY_IDX_W-1:0] trk_way_r     [TRACKERS];

  assign commit_live = commit.valid && !commit.ret;
  assign trk_alloc   = commit_live && commit.trk_alloc;
  assign err_commit  = commit_live && (commit.op.op == OP_FILL_ERR);
  assign commit_trk  = commit.trk[PICK_W-1:0];
  assign err_trk     = commit.op.trk[PICK_W-1:0];
  assign trk_free    = ~trk_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_open_r <= '0;
      trk_err_r  <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_alloc && (commit_trk == PICK_W'(t))) begin
          trk_open_r[t] <= 1'b1;
          trk_err_r[t]  <= 1'b0;
        end else if (err_commit && (err_trk == PICK_W'(t))) begin
          trk_open_r[t] <= 1'b0;
          trk_err_r[t]  <= 1'b0;
        end else if (!trk_err_r[t]) begin
          if (i_trk_close[t]) begin
            trk_open_r[t] <= 1'b0;
          end else if (trk_open_r[t] && trk_has_way_r[t] && i_trk_fail[t]) begin
            trk_err_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_alloc && (commit_trk == PICK_W'(t))) begin
        trk_has_way_r[t] <= commit.trk_has_way;
        trk_line_r[t]    <= commit.op.line;
        trk_set_r[t]     <= commit.set;
        trk_way_r[t]     <= commit.way;
      end
    end
  end

  // SEARCH RULES OF THE TRACKERS
  // A search hits every open tracker of its line and reports every way that an open tracker
  // holds in its set, one cycle later. awl_tagpipe asserts both (p_search_finds_line,
  // p_search_finds_ways). Extra hits and held ways are left free, because they only return or
  // narrow a decision.
  logic                lk_need_hit;
  logic [MAX_WAYS-1:0] lk_need_held;
  logic                lk_need_hit_r;
  logic [MAX_WAYS-1:0] lk_need_held_r;

  always_comb begin
    lk_need_hit  = 1'b0;
    lk_need_held = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open_r[t] && (trk_line_r[t] == lk_line)) begin
        lk_need_hit = 1'b1;
      end
      if (trk_open_r[t] && trk_has_way_r[t] && (trk_set_r[t] == lk_set)) begin
        lk_need_held[trk_way_r[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_need_hit_r  <= 1'b0;
      lk_need_held_r <= '0;
    end else begin
      lk_need_hit_r  <= lk_valid && lk_need_hit;
      lk_need_held_r <= lk_valid ? lk_need_held : '0;
    end
  end

  always_comb begin
    assume (!lk_need_hit_r || i_lk_trk_hit);
    assume ((lk_need_held_r & ~i_lk_held_ways) == '0);
  end

  // INVALIDATE OF A FAILED FILL
  // It names a tracker whose fill failed, with that tracker's line and way. awl_mshr_trk asserts
  // this at the commit (p_invalidate_expected, p_invalidate_matches).
  logic [PICK_W-1:0] issue_trk;

  assign issue_trk = i_issue_op.trk[PICK_W-1:0];

  always_comb begin
    if (i_issue_valid && (i_issue_op.op == OP_FILL_ERR)) begin
      assume (32'(i_issue_op.trk) < TRACKERS);
      assume (trk_err_r[issue_trk]);
      assume (i_issue_op.line == trk_line_r[issue_trk]);
      assume (i_issue_op.way == trk_way_r[issue_trk]);
    end
  end

  // HISTORY INVARIANTS
  // The history agrees with the pipeline in P1 to P5, and the issue rule holds between every two
  // operations in it that were issued at most three cycles apart.
  logic                                  history_kept;
  logic                                  history_distinct;
  pipe_op_t [STAGES-1:0]                 stage_op;
  logic     [STAGES-1:0]                 stage_valid;
  logic     [STAGES-1:0][ SET_IDX_W-1:0] stage_set;
  logic     [STAGES-1:0][TAG_BANK_W-1:0] stage_bank;

  assign stage_op = {
    u_tagpipe.p4_commit_r.op, u_tagpipe.p3_op_r, u_tagpipe.p2_op_r, u_tagpipe.p1_op_r
  };
  assign stage_valid = {
    u_tagpipe.p4_valid_r, u_tagpipe.p3_valid_r, u_tagpipe.p2_valid_r, u_tagpipe.p1_valid_r
  };
  assign stage_set = {
    u_tagpipe.p4_set_r, u_tagpipe.p3_set_r, u_tagpipe.p2_set_r, u_tagpipe.p1_set_r
  };
  assign stage_bank = {
    u_tagpipe.p4_bank_r, u_tagpipe.p3_bank_r, u_tagpipe.p2_bank_r, u_tagpipe.p1_bank_r
  };

  always_comb begin
    history_kept = (history_valid[STAGES-1:0] == stage_valid) &&
        (history_valid[STAGES] == u_tagpipe.win_valid_r[1]) &&
        (u_tagpipe.win_valid_r[0] == u_tagpipe.p4_valid_r);
    for (int h = 0; h < HISTORY; h++) begin
      if (history_valid[h] && (history_set[h] != SET_IDX_W'(history_line[h][SET_W-1:0]))) begin
        history_kept = 1'b0;
      end
    end
    for (int h = 0; h < STAGES; h++) begin
      if (history_valid[h] && ((history_line[h] != stage_op[h].line) ||
                                 (history_mt[h] != (stage_op[h].cls == CLS_MT)) ||
                                 (history_set[h] != stage_set[h]) ||
                                 ((stage_op[h].cls == CLS_MT) !=
                                  (stage_op[h].op inside {OP_CLEAN, OP_INVALIDATE})) ||
                                 ((stage_op[h].cls == CLS_IN) != (stage_op[h].op == OP_FILL_ERR)) ||
                                 !(stage_op[h].op inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART,
                                                          OP_CLEAN, OP_INVALIDATE, OP_FILL_ERR}) ||
                                 (stage_bank[h] != tag_bank_of(
              stage_set[h], SET_W
          )))) begin
        history_kept = 1'b0;
      end
    end
    if (history_valid[STAGES-1] && (u_tagpipe.win_set_r[0] != history_set[STAGES-1])) begin
      history_kept = 1'b0;
    end
    if (history_valid[STAGES] && (u_tagpipe.win_set_r[1] != history_set[STAGES])) begin
      history_kept = 1'b0;
    end
    if (commit.valid && (!commit.ret || commit.par_repair) &&
        (commit.set != history_set[STAGES-1])) begin
      history_kept = 1'b0;
    end
    if (commit_live && ((commit.trk_alloc && (commit.op.op != OP_READ)) ||
                        (commit.hit && !(commit.op.op inside {OP_READ, OP_WRITE_FULL,
                                                              OP_WRITE_PART})) ||
                        (u_env.u_check.write_op && !(commit.op.op inside {OP_WRITE_FULL,
                                                                    OP_WRITE_PART})))) begin
      history_kept = 1'b0;
    end
  end

  always_comb begin
    history_distinct = 1'b1;
    for (int a = 0; a < HISTORY; a++) begin
      for (int b = a + 1; b < HISTORY; b++) begin
        if ((b - a < STAGES) && history_valid[a] && !history_mt[a] && history_valid[b] &&
            !history_mt[b] && (history_line[a] == history_line[b])) begin
          history_distinct = 1'b0;
        end
      end
    end
  end

  // The set compares of P3 name the window entries of its set.
  logic eq_kept;

  assign eq_kept = u_tagpipe.p3_eq_r == (u_tagpipe.p3_valid_r ? {
      history_valid[5] && (history_set[5] == u_tagpipe.p3_set_r),
      history_valid[4] && (history_set[4] == u_tagpipe.p3_set_r),
      history_valid[3] && (history_set[3] == u_tagpipe.p3_set_r)
  } : 3'b000);

  // WHERE THE TAG ROWS LIVE
  // A set's row is in its bank's row write buffer if the buffer holds it, else in the tag RAM.
  // Rows committed since then are in the forwarding window.
  logic [     SETS-1:0][ROW_W-1:0] stored_row;
  logic [TAG_BANKS-1:0][ROW_W-1:0] p1_bank_row;

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    logic [WBUF_DEPTH-1:0]             buf_valid;
    logic [WBUF_DEPTH-1:0][ROW_AW-1:0] buf_addr;
    logic [WBUF_DEPTH-1:0][ ROW_W-1:0] buf_row;

    assign buf_valid = u_tagpipe.g_bank[bank].u_wbuf.valid_r;
    for (genvar slot = 0; slot < WBUF_DEPTH; slot++) begin : g_slot
      assign buf_addr[slot] = ROW_AW'(u_tagpipe.g_bank[bank].u_wbuf.addr_r[slot]);
      assign buf_row[slot]  = u_tagpipe.g_bank[bank].u_wbuf.row_r[slot];
    end

    // The row that an operation in P1 will see in P2. P2 reads the buffer slot that P1 found, and
    // nothing is pushed into a buffer that holds a row, because the bank is then stalled.
    always_comb begin
      p1_bank_row[bank] = u_tagpipe.g_bank[bank].u_ram.macro_rdata_r;
      for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
        if (u_tagpipe.find_hit[bank] && (32'(u_tagpipe.find_slot[bank]) == slot)) begin
          p1_bank_row[bank] = buf_row[slot];
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int SET = (row << TAG_BANK_W) | bank;
      always_comb begin
        stored_row[SET] = u_tagpipe.g_bank[bank].u_ram.mem[row];
        for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
          if (buf_valid[slot] && (buf_addr[slot] == ROW_AW'(row))) begin
            stored_row[SET] = buf_row[slot];
          end
        end
      end
    end
  end

  // SHADOW ROWS
  // The checker's shadow of the tag array, before and after the commit in P4
  logic [ SETS-1:0][WAYS-1:0]             shadow_valid;
  logic [ SETS-1:0][WAYS-1:0]             shadow_dirty;
  logic [ SETS-1:0][WAYS-1:0][LINE_W-1:0] shadow_line;
  logic [ SETS-1:0][WAYS-1:0]             after_valid;
  logic [ SETS-1:0][WAYS-1:0]             after_dirty;
  logic [ SETS-1:0][WAYS-1:0][LINE_W-1:0] after_line;
  logic [SET_W-1:0]                       cell_set;
  logic [WAY_W-1:0]                       cell_way;

  assign cell_set = commit.set[SET_W-1:0];
  assign cell_way = commit.way[WAY_W-1:0];

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        shadow_valid[s][w] = u_env.u_check.cell_valid_r[s*WAYS+w];
        shadow_dirty[s][w] = u_env.u_check.cell_dirty_r[s*WAYS+w];
        shadow_line[s][w]  = u_env.u_check.cell_line_r[s*WAYS+w];
      end
    end
  end

  // The cells of the commits in P5 and P6 as they were before those commits. The shadow before
  // P5 is the one after P6, and the shadow before P6 takes back the cell of P6 as well.
  logic [ SET_W-1:0]                       p5_cell_set_r;
  logic [ WAY_W-1:0]                       p5_cell_way_r;
  logic                                    p5_old_valid_r;
  logic                                    p5_old_dirty_r;
  logic [LINE_W-1:0]                       p5_old_line_r;
  logic [ SET_W-1:0]                       p6_cell_set_r;
  logic [ WAY_W-1:0]                       p6_cell_way_r;
  logic                                    p6_old_valid_r;
  logic [LINE_W-1:0]                       p6_old_line_r;
  logic [  SETS-1:0][WAYS-1:0]             before_valid;
  logic [  SETS-1:0][WAYS-1:0]             before_dirty;
  logic [  SETS-1:0][WAYS-1:0][LINE_W-1:0] before_line;
  logic [  SETS-1:0][WAYS-1:0]             older_valid;
  logic [  SETS-1:0][WAYS-1:0][LINE_W-1:0] older_line;

  always_ff @(posedge i_clk) begin
    p5_cell_set_r  <= cell_set;
    p5_cell_way_r  <= cell_way;
    p5_old_valid_r <= u_env.u_check.old_valid;
    p5_old_dirty_r <= u_env.u_check.old_dirty;
    p5_old_line_r  <= u_env.u_check.old_line;
    p6_cell_set_r  <= p5_cell_set_r;
    p6_cell_way_r  <= p5_cell_way_r;
    p6_old_valid_r <= p5_old_valid_r;
    p6_old_line_r  <= p5_old_line_r;
  end

  always_comb begin
    before_valid = shadow_valid;
    before_dirty = shadow_dirty;
    before_line = shadow_line;
    before_valid[p5_cell_set_r][p5_cell_way_r] = p5_old_valid_r;
    before_dirty[p5_cell_set_r][p5_cell_way_r] = p5_old_dirty_r;
    before_line[p5_cell_set_r][p5_cell_way_r] = p5_old_line_r;
  end

  always_comb begin
    older_valid = before_valid;
    older_line = before_line;
    older_valid[p6_cell_set_r][p6_cell_way_r] = p6_old_valid_r;
    older_line[p6_cell_set_r][p6_cell_way_r] = p6_old_line_r;
  end

  always_comb begin
    after_valid = shadow_valid;
    after_dirty = shadow_dirty;
    after_line  = shadow_line;
    if (commit.valid) begin
      if ((commit.ret && commit.par_repair) || (commit_live && commit.evict)) begin
        after_valid[cell_set][cell_way] = 1'b0;
        after_dirty[cell_set][cell_way] = 1'b0;
      end
      if (u_env.u_check.clean_only) begin
        after_dirty[cell_set][cell_way] = 1'b0;
      end
      if (commit_live && commit.hit && u_env.u_check.write_op) begin
        after_dirty[cell_set][cell_way] = 1'b1;
      end
      if (u_env.u_check.install) begin
        after_valid[cell_set][cell_way] = 1'b1;
        after_dirty[cell_set][cell_way] = commit.bank_wr_full;
        after_line[cell_set][cell_way]  = commit.op.line;
      end
    end
  end

  // A row agrees with the shadow when every way has the shadow's valid bit and, if valid, its
  // dirty bit and line.
  function automatic logic row_agrees(input logic [ROW_W-1:0] row, input logic [SET_W-1:0] set,
                                      input logic [WAYS-1:0] valid, input logic [WAYS-1:0] dirty,
                                      input logic [WAYS-1:0][LINE_W-1:0] line);
    logic agrees;
    logic [ENTRY_W-1:0] entry;
    agrees = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      entry = row[w*ENTRY_W+:ENTRY_W];
      if (entry[VALID_BIT] != valid[w]) begin
        agrees = 1'b0;
      end
      if (valid[w] && ((entry[DIRTY_BIT] != dirty[w]) ||
                       ({entry[ENTRY_W-1-:TAG_W], set} != line[w]))) begin
        agrees = 1'b0;
      end
    end
    return agrees;
  endfunction

  // A window entry agrees with the shadow when the state bits of every way have the shadow's
  // valid bit and, if valid, its dirty bit, and the tag that it changed, if valid, gives the
  // shadow's line.
  function automatic logic entry_agrees(input logic [WAYS-1:0][TAG_STATE_W-1:0] state,
                                        input logic tag_set, input logic [WAY_W-1:0] tag_way,
                                        input logic [TAG_W-1:0] tag, input logic [SET_W-1:0] set,
                                        input logic [WAYS-1:0] valid, input logic [WAYS-1:0] dirty,
                                        input logic [WAYS-1:0][LINE_W-1:0] line);
    logic agrees;
    agrees = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (state[w][VALID_BIT] != valid[w]) begin
        agrees = 1'b0;
      end
      if (valid[w] && (state[w][DIRTY_BIT] != dirty[w])) begin
        agrees = 1'b0;
      end
    end
    if (tag_set && valid[tag_way] && ({tag, set} != line[tag_way])) begin
      agrees = 1'b0;
    end
    return agrees;
  endfunction

  // The ways of a set whose valid bit or line differ between two shadows
  function automatic logic [WAYS-1:0] ways_replaced(
      input logic [WAYS-1:0] old_valid, input logic [WAYS-1:0][LINE_W-1:0] old_line,
      input logic [WAYS-1:0] new_valid, input logic [WAYS-1:0][LINE_W-1:0] new_line);
    logic [WAYS-1:0] replaced;
    for (int w = 0; w < WAYS; w++) begin
      replaced[w] = (old_valid[w] != new_valid[w]) ||
          (new_valid[w] && (old_line[w] != new_line[w]));
    end
    return replaced;
  endfunction

  // ROW INVARIANTS
  // The initialization walk writes the rows in address order, and nothing is issued or committed
  // before it ends.
  logic             init_busy;
  logic             init_quiet;
  logic [ SETS-1:0] stored_kept;
  logic             p1_kept;
  logic             p2_kept;
  logic             p3_kept;
  logic             p4_kept;
  logic             p4_same_kept;
  logic             p4_tag_kept;
  logic             p5_kept;
  logic             p6_kept;
  logic             init_row_kept;
  logic [SET_W-1:0] p1_set;
  logic [SET_W-1:0] p2_set;
  logic [SET_W-1:0] p3_set;
  logic [SET_W-1:0] p4_set;
  logic [SET_W-1:0] p5_set;
  logic [SET_W-1:0] p6_set;
  logic [ROW_W-1:0] p3_row;

  assign init_busy = u_tagpipe.init_busy_r;
  assign init_quiet = !init_busy || ((shadow_valid == '0) && (history_valid == '0) &&
                                     (u_tagpipe.o_tag_bank_busy == '0));

  // The walk writes the row held in P4, which stays invalid until the walk ends.
  assign init_row_kept = !init_busy || row_agrees(u_tagpipe.p4_row_r, '0, '0, '0, '0);

  assign p1_set = history_set[0][SET_W-1:0];
  assign p2_set = history_set[1][SET_W-1:0];
  assign p3_set = history_set[2][SET_W-1:0];
  assign p4_set = history_set[3][SET_W-1:0];
  assign p5_set = history_set[4][SET_W-1:0];
  assign p6_set = history_set[5][SET_W-1:0];
  assign p3_row = u_tagpipe.u_decide.fwd_row;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      stored_kept[s] = (init_busy && (32'(u_tagpipe.init_row_r) <= (s >> TAG_BANK_W))) ||
          row_agrees(stored_row[s], SET_W'(s), shadow_valid[s], shadow_dirty[s], shadow_line[s]);
    end
  end

  // P1 sees every commit so far. P2 sees every commit before the one in P5. P3 forwards the
  // newest row and P4 holds the row after its own commit. The entries of P5 and P6 hold the state
  // and the changed tag of the row after their own commits.
  assign p1_kept = !history_valid[0] || row_agrees(
      p1_bank_row[u_tagpipe.p1_bank_r],
      p1_set,
      shadow_valid[p1_set],
      shadow_dirty[p1_set],
      shadow_line[p1_set]
  );
  assign p2_kept = !history_valid[1] || row_agrees(
      u_tagpipe.p2_row, p2_set, before_valid[p2_set], before_dirty[p2_set], before_line[p2_set]
  );
  assign p3_kept = !history_valid[2] || row_agrees(
      p3_row, p3_set, after_valid[p3_set], after_dirty[p3_set], after_line[p3_set]
  );
  assign p4_kept = !history_valid[3] || row_agrees(
      u_tagpipe.p4_row_r, p4_set, after_valid[p4_set], after_dirty[p4_set], after_line[p4_set]
  );
  // A row that is not written leaves the shadow as it was.
  assign p4_same_kept = !history_valid[3] || u_tagpipe.p4_changed_r || row_agrees(
      u_tagpipe.p4_row_r, p4_set, shadow_valid[p4_set], shadow_dirty[p4_set], shadow_line[p4_set]
  );
  assign p4_tag_kept = !history_valid[3] || entry_agrees(
      u_tagpipe.win_state[0],
      u_tagpipe.win_tag_set_r[0],
      u_tagpipe.win_tag_way_r[0][WAY_W-1:0],
      u_tagpipe.win_tag_r[0],
      p4_set,
      after_valid[p4_set],
      after_dirty[p4_set],
      after_line[p4_set]
  );
  assign p5_kept = !history_valid[4] || entry_agrees(
      u_tagpipe.win_state[1],
      u_tagpipe.win_tag_set_r[1],
      u_tagpipe.win_tag_way_r[1][WAY_W-1:0],
      u_tagpipe.win_tag_r[1],
      p5_set,
      shadow_valid[p5_set],
      shadow_dirty[p5_set],
      shadow_line[p5_set]
  );
  assign p6_kept = !history_valid[5] || entry_agrees(
      u_tagpipe.win_state[2],
      u_tagpipe.win_tag_set_r[2],
      u_tagpipe.win_tag_way_r[2][WAY_W-1:0],
      u_tagpipe.win_tag_r[2],
      p6_set,
      before_valid[p6_set],
      before_dirty[p6_set],
      before_line[p6_set]
  );

  // A tag match in P3 that no window entry killed is a match on the forwarded row, because every
  // entry kills exactly the way whose tag it changed, and that is the only way whose line its
  // commit replaced or dropped.
  logic [WAYS-1:0] p3_match_kept;
  logic [WAYS-1:0] p4_kill_kept;
  logic            p5_kill_kept;
  logic            p6_kill_kept;
  logic [HIST-1:0] tag_kill_kept;

  always_comb begin
    for (int k = 0; k < HIST; k++) begin
      tag_kill_kept[k] = !history_valid[STAGES-1+k] ||
          (u_tagpipe.win_kill_r[k] == (u_tagpipe.win_tag_set_r[k] ?
                                       WAYS'(1) << u_tagpipe.win_tag_way_r[k][WAY_W-1:0] : WAYS'(0)));
    end
  end

  assign p5_kill_kept = !history_valid[4] || ((ways_replaced(
      before_valid[p5_set], before_line[p5_set], shadow_valid[p5_set], shadow_line[p5_set]
  ) & ~u_tagpipe.win_kill_r[1]) == '0);
  assign p6_kill_kept = !history_valid[5] || ((ways_replaced(
      older_valid[p6_set], older_line[p6_set], before_valid[p6_set], before_line[p6_set]
  ) & ~u_tagpipe.win_kill_r[2]) == '0);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      p4_kill_kept[w] = !history_valid[3] || u_tagpipe.win_kill_r[0][w] ||
          ((after_valid[p4_set][w] == shadow_valid[p4_set][w]) &&
           (!after_valid[p4_set][w] || (after_line[p4_set][w] == shadow_line[p4_set][w])));
      p3_match_kept[w] = !history_valid[2] || !u_tagpipe.p3_match_r[w] ||
          u_tagpipe.u_decide.kill[w] || !p3_row[w*ENTRY_W+VALID_BIT] ||
          (p3_row[w*ENTRY_W+ENTRY_W-1-:TAG_W] == u_tagpipe.p3_op_r.line[LINE_W-1:SET_W]);
    end
  end

  // TRACKER INVARIANTS
  // The way of an open tracker holds its line, clean, or has been dropped. The searches of the
  // operations in P2 and P3 saw every open tracker of their line and every way held in their set,
  // but for an allocation in P5 that the window shows.
  logic [TRACKERS-1:0] trk_way_kept;
  logic [TRACKERS-1:0] trk_err_kept;
  logic [TRACKERS-1:0] trk_p2_line_seen;
  logic [TRACKERS-1:0] trk_p2_way_seen;
  logic [TRACKERS-1:0] trk_p3_line_seen;
  logic [TRACKERS-1:0] trk_p3_way_seen;
  logic                alloc_free;
  logic [    WAYS-1:0] p3_held;
  logic [   WAY_W-1:0] trk_cell_way     [TRACKERS];
  logic [   SET_W-1:0] trk_cell_set     [TRACKERS];

  assign p3_held = u_tagpipe.u_decide.held;
  assign alloc_free = !trk_alloc || !trk_open_r[commit_trk];

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      trk_cell_set[t] = trk_set_r[t][SET_W-1:0];
      trk_cell_way[t] = trk_way_r[t][WAY_W-1:0];
      trk_way_kept[t] = !trk_open_r[t] ||
          ((trk_set_r[t] == SET_IDX_W'(trk_line_r[t][SET_W-1:0])) &&
           (!trk_has_way_r[t] || ((32'(trk_way_r[t]) < WAYS) &&
                                  (!shadow_valid[trk_cell_set[t]][trk_cell_way[t]] ||
                                   (!shadow_dirty[trk_cell_set[t]][trk_cell_way[t]] &&
                                    (shadow_line[trk_cell_set[t]][trk_cell_way[t]] ==
                                     trk_line_r[t]))))));
      trk_err_kept[t] = !trk_err_r[t] || (trk_open_r[t] && trk_has_way_r[t]);
      trk_p2_line_seen[t] = !(history_valid[1] && !history_mt[1] && trk_open_r[t] &&
                              (trk_line_r[t] == history_line[1])) || lk_need_hit_r;
      trk_p2_way_seen[t] = !(history_valid[1] && trk_open_r[t] && trk_has_way_r[t] &&
                             (trk_set_r[t] == history_set[1])) ||
          lk_need_held_r[trk_way_r[t]] ||
          (history_valid[4] && (history_set[4] == history_set[1]) &&
           u_tagpipe.win_held_r[1] && (u_tagpipe.win_alloc_way_r[1] == trk_way_r[t]));
      trk_p3_line_seen[t] = !(history_valid[2] && !history_mt[2] && trk_open_r[t] &&
                              (trk_line_r[t] == history_line[2])) || u_tagpipe.p3_trk_hit_r;
      trk_p3_way_seen[t] = !(history_valid[2] && trk_open_r[t] && trk_has_way_r[t] &&
                             (trk_set_r[t] == history_set[2])) || p3_held[trk_cell_way[t]];
    end
  end

  // The window entry of P4 matches its commit.
  logic window_p4_kept;

  assign window_p4_kept = !history_valid[3] ||
      ((u_tagpipe.win_held_r[0] == (commit_live && commit.trk_alloc && commit.trk_has_way)) &&
       (!u_tagpipe.win_held_r[0] || (u_tagpipe.win_alloc_way_r[0] == commit.way)));

  // Every invalidate of a failed fill in P1 to P4 names a tracker that waits for it.
  logic [STAGES-1:0] in_kept;

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      in_kept[s] = !history_valid[s] || (stage_op[s].op != OP_FILL_ERR) ||
          ((32'(stage_op[s].trk) < TRACKERS) && trk_err_r[stage_op[s].trk[PICK_W-1:0]] &&
           (stage_op[s].line == trk_line_r[stage_op[s].trk[PICK_W-1:0]]) &&
           (stage_op[s].way == trk_way_r[stage_op[s].trk[PICK_W-1:0]]));
    end
  end

  // INVARIANT GROUPS
  // The proof tasks assert one group each, or every group with GROUP = 0. Every task assumes that
  // all groups held in the cycles before, which is sound because together the tasks prove each
  // group in every cycle from the groups in the cycles before it. The groups are asserted in the
  // proof tasks only, so that a reach task fails only on its own assertion.
  localparam int GROUPS = 11;

  logic [GROUPS:1] group_kept;

  assign group_kept[1] = history_kept && history_distinct && eq_kept && init_quiet &&
      window_p4_kept && (in_kept == '1) && alloc_free &&
      (trk_err_kept == '1) && init_row_kept && (tag_kill_kept == '1);
  assign group_kept[2] = (stored_kept == '1);
  assign group_kept[3] = p1_kept;
  assign group_kept[4] = p2_kept;
  assign group_kept[5] = p3_kept;
  assign group_kept[6] = p4_kept && p4_same_kept && p4_tag_kept;
  assign group_kept[7] = p5_kept && p6_kept;
  assign group_kept[8] = (p3_match_kept == '1);
  assign group_kept[9] = (p4_kill_kept == '1) && p5_kill_kept && p6_kill_kept;
  assign group_kept[10] = (trk_way_kept == '1);
  assign group_kept[11] = ((trk_p2_line_seen & trk_p2_way_seen) == '1) &&
      ((trk_p3_line_seen & trk_p3_way_seen) == '1);

`ifdef AWL_FORMAL_EVICT_PROOF
  logic kept_before_r;

  always_ff @(posedge i_clk) begin
    kept_before_r <= !i_rst_n || (group_kept == '1);
  end

  always_comb begin
    assume (kept_before_r);
    if (i_rst_n) begin
      if ((GROUP == 0) || (GROUP == 1)) begin
        a_evict_history_kept : assert (history_kept);
        a_evict_history_distinct : assert (history_distinct);
        a_evict_eq_kept : assert (eq_kept);
        a_evict_init_quiet : assert (init_quiet);
        a_evict_window_p4_kept : assert (window_p4_kept);
        a_evict_in_kept : assert (in_kept == '1);
        a_evict_alloc_free : assert (alloc_free);
        a_evict_trk_err_kept : assert (trk_err_kept == '1);
        a_evict_init_row_kept : assert (init_row_kept);
        a_evict_tag_kill_kept : assert (tag_kill_kept == '1);
      end
      if ((GROUP == 0) || (GROUP == 2)) begin
        a_evict_stored_kept : assert (stored_kept == '1);
      end
      if ((GROUP == 0) || (GROUP == 3)) begin
        a_evict_p1_kept : assert (p1_kept);
      end
      if ((GROUP == 0) || (GROUP == 4)) begin
        a_evict_p2_kept : assert (p2_kept);
      end
      if ((GROUP == 0) || (GROUP == 5)) begin
        a_evict_p3_kept : assert (p3_kept);
      end
      if ((GROUP == 0) || (GROUP == 6)) begin
        a_evict_p4_kept : assert (p4_kept);
        a_evict_p4_same_kept : assert (p4_same_kept);
        a_evict_p4_tag_kept : assert (p4_tag_kept);
      end
      if ((GROUP == 0) || (GROUP == 7)) begin
        a_evict_p5_kept : assert (p5_kept);
        a_evict_p6_kept : assert (p6_kept);
      end
      if ((GROUP == 0) || (GROUP == 8)) begin
        a_evict_p3_match_kept : assert (p3_match_kept == '1);
      end
      if ((GROUP == 0) || (GROUP == 9)) begin
        a_evict_p4_kill_kept : assert (p4_kill_kept == '1);
        a_evict_p5_kill_kept : assert (p5_kill_kept);
        a_evict_p6_kill_kept : assert (p6_kill_kept);
      end
      if ((GROUP == 0) || (GROUP == 10)) begin
        a_evict_trk_way_kept : assert (trk_way_kept == '1);
      end
      if ((GROUP == 0) || (GROUP == 11)) begin
        a_evict_trk_p2_seen : assert ((trk_p2_line_seen & trk_p2_way_seen) == '1);
        a_evict_trk_p3_seen : assert ((trk_p3_line_seen & trk_p3_way_seen) == '1);
      end
    end
  end
`else
  logic unused_invariants;
  assign unused_invariants = ^group_kept;
`endif

  // REACH ENVIRONMENT
  // The reach task draws lines from the low LINE_SPAN bits, so that operations meet on sets and
  // lines within the depth.
`ifdef AWL_FORMAL_EVICT_REACH
  always_comb begin
    assume (i_issue_op.line[LINE_W-1:LINE_SPAN] == '0);
  end

  // Expected to fail: a dirty line is evicted into a write-back entry.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_reach_dirty_evict : assert (!(u_env.u_check.evict_dirty && u_env.u_check.evict_written));
    end
  end
`endif

endmodule
