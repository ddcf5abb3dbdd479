// Tag pipeline: tag banks, lookup, victim choice and the commit of every operation.
module awl_tagpipe
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int TRACKERS = 64,
    parameter int WB_ENTRIES = 16
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    output logic                                           o_init_done,
    input  logic                                           i_issue_valid,
    input  pipe_op_t                                       i_issue_op,
    input  resv_hold_t                                     i_issue_resv,
    input  resv_rank_t                                     i_p3_rank,
    output logic        [ TAG_BANKS-1:0]                   o_tag_bank_busy,
    output logic        [ TAG_BANKS-1:0]                   o_tag_bank_stall,
    output logic        [     PID_W-1:0]                   o_part_pid,
    // Minimum and maximum reach the pipeline as flags from the counters.
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_entry_t                                    i_part_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     PARTS-1:0]                   i_part_over_max,
    input  logic        [     PARTS-1:0]                   i_part_above_min,
    input  logic        [     PARTS-1:0]                   i_part_at_max,
    output logic        [     PID_W-1:0]                   o_stash_pid,
    input  logic                                           i_stash_over_quota,
    output logic                                           o_lk_valid,
    output logic        [    LINE_W-1:0]                   o_lk_line,
    output logic        [ SET_IDX_W-1:0]                   o_lk_set,
    input  logic                                           i_lk_trk_hit,
    input  logic        [ TRK_IDX_W-1:0]                   i_lk_trk_idx,
    input  logic                                           i_lk_trk_mergeable,
    input  logic                                           i_lk_wb_hit,
    input  logic        [  WB_IDX_W-1:0]                   i_lk_wb_idx,
    input  logic                                           i_lk_wb_fwd_ok,
    // Ways past WAYS are zero at reduced sizes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  MAX_WAYS-1:0]                   i_lk_held_ways,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  TRACKERS-1:0]                   i_trk_free,
    input  logic        [  TRACKERS-1:0]                   i_trk_sealed,
    input  logic        [WB_ENTRIES-1:0]                   i_wb_free,
    input  logic        [RESV_CNT_W-1:0]                   i_resv_trk_count,
    input  logic        [RESV_CNT_W-1:0]                   i_resv_wb_count,
    input  logic        [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] i_bank_q_free,
    input  logic        [    LINE_W-1:0]                   i_maint_lo,
    input  logic        [    LINE_W-1:0]                   i_maint_hi,
    input  logic                                           i_inj_parity,
    output logic                                           o_inj_parity_done,
    output logic                                           o_par_err,
    output logic        [ SET_IDX_W-1:0]                   o_par_err_set,
    output logic        [ WAY_IDX_W-1:0]                   o_par_err_way,
    output logic                                           o_par_lost_dirty,
    output logic                                           o_par_inexact,
    output commit_t                                        o_commit
);

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = tag_w(SET_W);
  localparam int ENTRY_W = tag_entry_w(SET_W);
  localparam int ROW_W = tag_row_w(WAYS, SET_W);
  localparam int ROWS = SETS / TAG_BANKS;
  localparam int RAM_DEPTH = (ROWS > 1) ? ROWS : 2;
  localparam int ROW_AW = $clog2(RAM_DEPTH);
  localparam int WBUF_DEPTH = 1;  // row writes held per bank
  localparam int WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int WBUF_SLOT_W = (WBUF_DEPTH > 1) ? $clog2(WBUF_DEPTH) : 1;
  localparam int WBUF_SUM_W = $clog2(WBUF_DEPTH + 2);  // buffered rows plus the write in P4
  localparam int HIST = 3;  // P4 and the two commits behind it

  typedef logic [WAYS-1:0][TAG_STATE_W-1:0] row_state_t;  // state bits of every way

  // An invalid way is stored as tag 0, owner 0 and RRPV 3, so both parity bits are 0.
  localparam logic [ENTRY_W-1:0] WAY_INVALID = ENTRY_W'(12'b0000_0000_1100);
  localparam logic [ROW_W-1:0] ROW_INVALID = {WAYS{WAY_INVALID}};

  function automatic logic [ROW_AW-1:0] row_of(input logic [SET_IDX_W-1:0] set);
    return ROW_AW'(set >> TAG_BANK_W);
  endfunction

  // INITIALIZATION WALK
  logic              init_busy_r;
  logic [ROW_AW-1:0] init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_row_r  <= '0;
    end else if (init_busy_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == ROW_AW'(ROWS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // P0
  logic [ SET_IDX_W-1:0] p0_set;
  logic [TAG_BANK_W-1:0] p0_bank;

  assign p0_set = SET_IDX_W'(i_issue_op.line[SET_W-1:0]);
  assign p0_bank = tag_bank_of(p0_set, SET_W);
  assign o_part_pid = i_issue_op.pid;

  // P1
  logic                        p1_valid_r;
  pipe_op_t                    p1_op_r;
  logic       [ SET_IDX_W-1:0] p1_set_r;
  logic       [TAG_BANK_W-1:0] p1_bank_r;
  logic       [      WAYS-1:0] p1_way_mask_r;  // mask bits at or above WAYS are dropped
  enf_mode_e                   p1_mode_r;
  logic                        p1_no_alloc_r;
  resv_hold_t                  p1_resv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_op_r    <= i_issue_op;
    p1_set_r   <= p0_set;
    p1_bank_r  <= p0_bank;
    p1_way_mask_r <= i_part_entry.way_mask[WAYS-1:0];
    p1_mode_r <= i_part_entry.mode;
    p1_no_alloc_r <= i_part_entry.no_alloc;
    p1_resv_r <= i_issue_resv;
  end

  assign o_lk_valid = p1_valid_r;
  assign o_lk_line  = p1_op_r.line;
  assign o_lk_set   = p1_set_r;

  // TAG BANKS
  logic                                    p4_valid_r;
  logic                                    p4_changed_r;
  logic [ TAG_BANK_W-1:0]                  p4_bank_r;
  logic [  SET_IDX_W-1:0]                  p4_set_r;
  logic [  TAG_BANKS-1:0]                  find_hit;
  logic [  TAG_BANKS-1:0][WBUF_SLOT_W-1:0] find_slot;
  logic [  TAG_BANKS-1:0][      ROW_W-1:0] peek_row;
  logic [WBUF_SLOT_W-1:0]                  p2_byp_slot_r;
  logic [  TAG_BANKS-1:0][      ROW_W-1:0] ram_rdata;
  logic [  TAG_BANKS-1:0][ WBUF_CNT_W-1:0] wbuf_count;
  logic [      ROW_W-1:0]                  p4_row_r;

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    logic              ram_en;
    logic              ram_we;
    logic [ROW_AW-1:0] ram_addr;
    logic [ ROW_W-1:0] ram_wdata;
    logic              row_write;

    assign row_write = p4_valid_r && p4_changed_r && (p4_bank_r == TAG_BANK_W'(bank));

    awl_tagpipe_wbuf #(
        .ROW_W (ROW_W),
        .ADDR_W(ROW_AW),
        .DEPTH (WBUF_DEPTH)
    ) u_wbuf (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_init     (init_busy_r),
        .i_init_addr(init_row_r),
        .i_rd       (i_issue_valid && (p0_bank == TAG_BANK_W'(bank))),
        .i_rd_addr  (row_of(p0_set)),
        .i_wr       (row_write),
        .i_wr_addr  (row_of(p4_set_r)),
        .i_wr_row   (p4_row_r),
        .i_find_addr(row_of(p1_set_r)),
        .o_find_hit (find_hit[bank]),
        .o_find_slot(find_slot[bank]),
        .i_peek_slot(p2_byp_slot_r),
        .o_peek_row (peek_row[bank]),
        .o_busy     (o_tag_bank_busy[bank]),
        .o_count    (wbuf_count[bank]),
        .o_ram_en   (ram_en),
        .o_ram_we   (ram_we),
        .o_ram_addr (ram_addr),
        .o_ram_wdata(ram_wdata)
    );

    awl_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[bank])
    );

    // A read of this bank now would push the row write in P4 into the buffer.
    assign o_tag_bank_stall[bank] = (WBUF_SUM_W'(wbuf_count[bank]) + WBUF_SUM_W'(row_write)) >
        WBUF_SUM_W'(WBUF_DEPTH);
  end

  // P2
  logic                        p2_valid_r;
  pipe_op_t                    p2_op_r;
  logic       [ SET_IDX_W-1:0] p2_set_r;
  logic       [TAG_BANK_W-1:0] p2_bank_r;
  logic       [      WAYS-1:0] p2_way_mask_r;
  enf_mode_e                   p2_mode_r;
  logic                        p2_no_alloc_r;
  resv_hold_t                  p2_resv_r;
  logic                        p2_byp_hit_r;
  logic       [     ROW_W-1:0] p2_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_op_r       <= p1_op_r;
    p2_set_r      <= p1_set_r;
    p2_bank_r     <= p1_bank_r;
    p2_way_mask_r <= p1_way_mask_r;
    p2_mode_r     <= p1_mode_r;
    p2_no_alloc_r <= p1_no_alloc_r;
    p2_resv_r     <= p1_resv_r;
    p2_byp_hit_r  <= find_hit[p1_bank_r];
    p2_byp_slot_r <= find_slot[p1_bank_r];
  end

  // The buffered row is taken in P2 from the slot found in P1. A valid slot can meanwhile only be
  // overwritten by a newer copy of the same row, and that commit is in the window anyway.
  assign p2_row = p2_byp_hit_r ? peek_row[p2_bank_r] : ram_rdata[p2_bank_r];
  assign o_stash_pid = p2_op_r.pid;

  logic [WAYS-1:0]      key_match;
  logic [WAYS-1:0]      key_perr_tag;
  logic [WAYS-1:0]      key_perr_state;
  logic [WAYS-1:0][1:0] key_tier;
  logic                 key_way_in_range;
  logic                 key_line_in_range;
  logic [     1:0]      key_own_tier;
  logic                 key_tag_parity;

  awl_tagpipe_keys #(
      .WAYS (WAYS),
      .SET_W(SET_W)
  ) u_keys (
      .i_row          (p2_row),
      .i_line         (p2_op_r.line),
      .i_pid          (p2_op_r.pid),
      .i_way          (p2_op_r.way),
      .i_over_max     (i_part_over_max),
      .i_above_min    (i_part_above_min),
      .i_maint_lo     (i_maint_lo),
      .i_maint_hi     (i_maint_hi),
      .o_match        (key_match),
      .o_perr_tag     (key_perr_tag),
      .o_perr_state   (key_perr_state),
      .o_tier         (key_tier),
      .o_way_in_range (key_way_in_range),
      .o_line_in_range(key_line_in_range),
      .o_own_tier     (key_own_tier),
      .o_tag_parity   (key_tag_parity)
  );

  // Entries allocated as write-arounds hold partial lines, so a read miss waits for their B.
  logic       [WB_ENTRIES-1:0]                              wb_partial_r;

  // P3
  logic                                                     p3_valid_r;
  pipe_op_t                                                 p3_op_r;
  logic       [ SET_IDX_W-1:0]                              p3_set_r;
  logic       [TAG_BANK_W-1:0]                              p3_bank_r;
  logic       [      WAYS-1:0]                              p3_way_mask_r;
  enf_mode_e                                                p3_mode_r;
  logic                                                     p3_no_alloc_r;
  resv_hold_t                                               p3_resv_r;
  logic       [     ROW_W-1:0]                              p3_row_r;
  logic       [      WAYS-1:0]                              p3_match_r;
  logic       [      WAYS-1:0]                              p3_perr_tag_r;
  logic       [      WAYS-1:0]                              p3_perr_state_r;
  logic       [      WAYS-1:0][                   1:0]      p3_tier_r;
  logic                                                     p3_way_in_range_r;
  logic                                                     p3_line_in_range_r;
  logic       [           1:0]                              p3_own_tier_r;
  logic                                                     p3_tag_parity_r;
  logic                                                     p3_trk_hit_r;
  logic       [ TRK_IDX_W-1:0]                              p3_trk_idx_r;
  logic                                                     p3_trk_mergeable_r;
  logic                                                     p3_wb_hit_r;
  logic       [  WB_IDX_W-1:0]                              p3_wb_idx_r;
  logic                                                     p3_wb_fwd_ok_r;
  logic                                                     p3_wb_partial_r;
  logic       [      WAYS-1:0]                              p3_held_r;
  logic                                                     p3_at_max_r;
  logic                                                     p3_over_quota_r;
  logic       [      HIST-1:0]                              p3_eq_r;
  logic       [      HIST-1:0]                              p3_newest_r;  // newest same-set entry
  logic                                                     p3_none_r;  // no same-set entry
  logic       [      HIST-1:0]                              p2_eq;
  logic       [      HIST-1:0]                              p2_newest;

  // FORWARDING WINDOW, INDEX 0 IS P4
  logic       [      HIST-2:0]                              win_valid_r;
  logic       [      HIST-2:0][         SET_IDX_W-1:0]      win_set_r;
  row_state_t [      HIST-1:0]                              win_state;
  row_state_t [      HIST-2:0]                              win_state_r;
  logic       [      HIST-1:0]                              win_tag_set_r;
  logic       [      HIST-1:0][         WAY_IDX_W-1:0]      win_tag_way_r;
  logic       [      HIST-1:0][             TAG_W-1:0]      win_tag_r;
  logic       [      HIST-1:0][              WAYS-1:0][1:0] win_tier_r;
  logic       [      HIST-1:0][              WAYS-1:0]      win_perr_tag_r;
  logic       [      HIST-1:0][              WAYS-1:0]      win_perr_state_r;
  logic       [      HIST-1:0][              WAYS-1:0]      win_kill_r;
  logic       [      HIST-1:0]                              win_alloc_r;
  logic       [      HIST-1:0][         WAY_IDX_W-1:0]      win_alloc_way_r;
  logic       [      HIST-1:0]                              win_held_r;
  logic       [      HIST-1:0]                              win_in_range_r;
  logic       [      HIST-1:0]                              win_trk_take_r;
  logic       [      HIST-1:0][  $clog2(TRACKERS)-1:0]      win_trk_r;
  logic       [      HIST-1:0]                              win_wb_take_r;
  logic       [      HIST-1:0][$clog2(WB_ENTRIES)-1:0]      win_wb_r;
  logic       [      HIST-1:0][            LINE_W-1:0]      win_wb_line_r;

  // The window keeps the state bits of every way and the one tag that changed, and P4 keeps its
  // whole row for the row write.
  for (genvar way = 0; way < WAYS; way++) begin : g_win_state
    assign win_state[0][way] = p4_row_r[way*ENTRY_W+:TAG_STATE_W];
  end
  assign win_state[HIST-1:1] = win_state_r;

  // Set compares for the window are made a cycle early, against the operations that will be in
  // P4 to P6 when this one reaches P3.
  assign p2_eq[0] = p3_valid_r && (p3_set_r == p2_set_r);
  for (genvar k = 1; k < HIST; k++) begin : g_eq
    assign p2_eq[k] = win_valid_r[k-1] && (win_set_r[k-1] == p2_set_r);
  end

  always_comb begin
    p2_newest = '0;
    for (int k = HIST - 1; k >= 0; k--) begin
      if (p2_eq[k]) begin
        p2_newest = HIST'(1) << k;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r  <= 1'b0;
      p3_eq_r     <= '0;
      p3_newest_r <= '0;
      p3_none_r   <= 1'b1;
    end else begin
      p3_valid_r  <= p2_valid_r;
      p3_eq_r     <= p2_valid_r ? p2_eq : '0;
      p3_newest_r <= p2_valid_r ? p2_newest : '0;
      p3_none_r   <= !p2_valid_r || (p2_eq == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    p3_op_r            <= p2_op_r;
    p3_set_r           <= p2_set_r;
    p3_bank_r          <= p2_bank_r;
    p3_way_mask_r      <= p2_way_mask_r;
    p3_mode_r          <= p2_mode_r;
    p3_no_alloc_r      <= p2_no_alloc_r;
    p3_resv_r          <= p2_resv_r;
    p3_row_r           <= p2_row;
    p3_match_r         <= key_match;
    p3_perr_tag_r      <= key_perr_tag;
    p3_perr_state_r    <= key_perr_state;
    p3_tier_r          <= key_tier;
    p3_way_in_range_r  <= key_way_in_range;
    p3_line_in_range_r <= key_line_in_range;
    p3_own_tier_r      <= key_own_tier;
    p3_tag_parity_r    <= key_tag_parity;
    p3_trk_hit_r       <= i_lk_trk_hit;
    p3_trk_idx_r       <= i_lk_trk_idx;
    p3_trk_mergeable_r <= i_lk_trk_mergeable;
    p3_wb_hit_r        <= i_lk_wb_hit;
    p3_wb_idx_r        <= i_lk_wb_idx;
    p3_wb_fwd_ok_r     <= i_lk_wb_fwd_ok;
    p3_wb_partial_r    <= wb_partial_r[i_lk_wb_idx[$clog2(WB_ENTRIES)-1:0]];
    p3_held_r          <= i_lk_held_ways[WAYS-1:0];
    p3_at_max_r        <= i_part_at_max[p2_op_r.pid];
    p3_over_quota_r    <= i_stash_over_quota;
  end

  // DECISION
  commit_t                               p4_commit_r;
  logic    [                   1:0]      p4_bank_cmds_r;
  logic                                  inj_block_r;
  commit_t                               dec_commit;
  logic    [             ROW_W-1:0]      dec_row;
  logic                                  dec_row_changed;
  logic    [              WAYS-1:0]      dec_way_changed;
  logic    [              WAYS-1:0][1:0] dec_tier;
  logic    [              WAYS-1:0]      dec_perr_tag;
  logic    [              WAYS-1:0]      dec_perr_state;
  logic    [              WAYS-1:0]      dec_kill;
  logic                                  dec_tag_set;
  logic    [         WAY_IDX_W-1:0]      dec_tag_way;
  logic    [             TAG_W-1:0]      dec_tag;
  logic                                  dec_alloc;
  logic    [         WAY_IDX_W-1:0]      dec_alloc_way;
  logic                                  dec_alloc_held;
  logic                                  dec_alloc_in_range;
  logic    [                   1:0]      dec_bank_cmds;
  logic                                  dec_par_err;
  logic    [         WAY_IDX_W-1:0]      dec_par_way;
  logic                                  dec_par_lost_dirty;
  logic                                  dec_par_inexact;
  logic                                  dec_inj_done;
  logic    [              WAYS-1:0]      dec_cand;
  logic    [             ROW_W-1:0]      dec_fwd_row;
  logic                                  same_data_bank;
  logic                                  pool_trk_ok;
  logic    [  $clog2(TRACKERS)-1:0]      pool_trk_new;
  logic                                  pool_wb_ok;
  logic    [$clog2(WB_ENTRIES)-1:0]      pool_wb_new;

  assign same_data_bank = (p4_set_r[DATA_BANK_W-1:0] == p3_set_r[DATA_BANK_W-1:0]);

  awl_tagpipe_resv #(
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_resv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_trk_free      (i_trk_free),
      .i_wb_free       (i_wb_free),
      .i_p4_trk_take   (p4_valid_r && p4_commit_r.trk_alloc),
      .i_p4_trk        (p4_commit_r.trk[$clog2(TRACKERS)-1:0]),
      .i_p4_wb_take    (p4_valid_r && p4_commit_r.wb_alloc),
      .i_p4_wb         (p4_commit_r.wb[$clog2(WB_ENTRIES)-1:0]),
      .i_resv_trk_count(i_resv_trk_count),
      .i_resv_wb_count (i_resv_wb_count),
      .i_hold_trk      (p3_resv_r.trk),
      .i_hold_wb       (p3_resv_r.wb),
      .i_rank          (i_p3_rank),
      .o_trk_ok        (pool_trk_ok),
      .o_trk_new       (pool_trk_new),
      .o_wb_ok         (pool_wb_ok),
      .o_wb_new        (pool_wb_new)
  );

  awl_tagpipe_decide #(
      .WAYS      (WAYS),
      .SET_W     (SET_W),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .HIST      (HIST)
  ) u_decide (
      .i_valid         (p3_valid_r),
      .i_op            (p3_op_r),
      .i_set           (p3_set_r),
      .i_way_mask      (p3_way_mask_r),
      .i_mode          (p3_mode_r),
      .i_no_alloc      (p3_no_alloc_r),
      .i_at_max        (p3_at_max_r),
      .i_over_quota    (p3_over_quota_r),
      .i_row           (p3_row_r),
      .i_match         (p3_match_r),
      .i_perr_tag      (p3_perr_tag_r),
      .i_perr_state    (p3_perr_state_r),
      .i_tier          (p3_tier_r),
      .i_way_in_range  (p3_way_in_range_r),
      .i_line_in_range (p3_line_in_range_r),
      .i_own_tier      (p3_own_tier_r),
      .i_tag_parity    (p3_tag_parity_r),
      .i_trk_hit       (p3_trk_hit_r),
      .i_trk_idx       (p3_trk_idx_r),
      .i_trk_mergeable (p3_trk_mergeable_r),
      .i_wb_hit        (p3_wb_hit_r),
      .i_wb_idx        (p3_wb_idx_r),
      .i_wb_fwd_ok     (p3_wb_fwd_ok_r),
      .i_wb_partial    (p3_wb_partial_r),
      .i_held          (p3_held_r),
      .i_win_sel       (p3_eq_r),
      .i_win_newest    (p3_newest_r),
      .i_win_none      (p3_none_r),
      .i_win_state     (win_state),
      .i_win_tag_set   (win_tag_set_r),
      .i_win_tag_way   (win_tag_way_r),
      .i_win_tag       (win_tag_r),
      .i_win_tier      (win_tier_r),
      .i_win_perr_tag  (win_perr_tag_r),
      .i_win_perr_state(win_perr_state_r),
      .i_win_kill      (win_kill_r),
      .i_win_alloc     (win_alloc_r),
      .i_win_alloc_way (win_alloc_way_r),
      .i_win_held      (win_held_r),
      .i_win_in_range  (win_in_range_r),
      .i_win_trk_take  (win_trk_take_r),
      .i_win_trk       (win_trk_r),
      .i_win_wb_take   (win_wb_take_r),
      .i_win_wb        (win_wb_r),
      .i_win_wb_line   (win_wb_line_r),
      .i_trk_ok        (pool_trk_ok),
      .i_trk_new       (pool_trk_new),
      .i_wb_ok         (pool_wb_ok),
      .i_wb_new        (pool_wb_new),
      .i_p4_bank_cmds  ((p4_valid_r && same_data_bank) ? p4_bank_cmds_r : 2'd0),
      .i_bank_free     (i_bank_q_free[p3_set_r[DATA_BANK_W-1:0]]),
      .i_inj           (i_inj_parity && !inj_block_r),
      .o_commit        (dec_commit),
      .o_row           (dec_row),
      .o_row_changed   (dec_row_changed),
      .o_way_changed   (dec_way_changed),
      .o_tier          (dec_tier),
      .o_perr_tag      (dec_perr_tag),
      .o_perr_state    (dec_perr_state),
      .o_kill          (dec_kill),
      .o_tag_set       (dec_tag_set),
      .o_tag_way       (dec_tag_way),
      .o_tag           (dec_tag),
      .o_alloc         (dec_alloc),
      .o_alloc_way     (dec_alloc_way),
      .o_alloc_held    (dec_alloc_held),
      .o_alloc_in_range(dec_alloc_in_range),
      .o_bank_cmds     (dec_bank_cmds),
      .o_par_err       (dec_par_err),
      .o_par_way       (dec_par_way),
      .o_par_lost_dirty(dec_par_lost_dirty),
      .o_par_inexact   (dec_par_inexact),
      .o_inj_done      (dec_inj_done),
      .o_cand          (dec_cand),
      .o_fwd_row       (dec_fwd_row)
  );

  // Injection stays armed until the register bit falls, so the next operation cannot take a
  // second error while the done pulse is on its way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_block_r <= 1'b0;
    end else if (dec_inj_done) begin
      inj_block_r <= 1'b1;
    end else if (!i_inj_parity) begin
      inj_block_r <= 1'b0;
    end
  end

  // P4 AND THE WINDOW
  logic p4_par_err_r;
  logic [WAY_IDX_W-1:0] p4_par_way_r;
  logic p4_par_lost_dirty_r;
  logic p4_par_inexact_r;
  logic p4_inj_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid_r          <= 1'b0;
      p4_changed_r        <= 1'b0;
      p4_par_err_r        <= 1'b0;
      p4_par_lost_dirty_r <= 1'b0;
      p4_par_inexact_r    <= 1'b0;
      p4_inj_done_r       <= 1'b0;
      win_valid_r         <= '0;
      win_alloc_r         <= '0;
      win_held_r          <= '0;
      win_trk_take_r      <= '0;
      win_wb_take_r       <= '0;
    end else begin
      p4_valid_r          <= p3_valid_r;
      p4_changed_r        <= dec_row_changed;
      p4_par_err_r        <= dec_par_err;
      p4_par_lost_dirty_r <= dec_par_lost_dirty;
      p4_par_inexact_r    <= dec_par_inexact;
      p4_inj_done_r       <= dec_inj_done;
      win_valid_r         <= {win_valid_r[HIST-3:0], p3_valid_r};
      win_alloc_r         <= {win_alloc_r[HIST-2:0], dec_alloc};
      win_held_r          <= {win_held_r[HIST-2:0], dec_alloc_held};
      win_trk_take_r      <= {win_trk_take_r[HIST-2:0], dec_commit.trk_alloc};
      win_wb_take_r       <= {win_wb_take_r[HIST-2:0], dec_commit.wb_alloc};
    end
  end

  always_ff @(posedge i_clk) begin
    p4_commit_r      <= dec_commit;
    p4_bank_cmds_r   <= dec_bank_cmds;
    p4_bank_r        <= p3_bank_r;
    p4_set_r         <= p3_set_r;
    p4_par_way_r     <= dec_par_way;
    win_set_r        <= {win_set_r[HIST-3:0], p3_set_r};
    // The initialization walk writes this row, so it is held invalid until the walk ends.
    p4_row_r         <= (!i_rst_n || init_busy_r) ? ROW_INVALID : dec_row;
    win_state_r      <= {win_state_r[HIST-3:0], win_state[0]};
    win_tag_set_r    <= {win_tag_set_r[HIST-2:0], dec_tag_set};
    win_tag_way_r    <= {win_tag_way_r[HIST-2:0], dec_tag_way};
    win_tag_r        <= {win_tag_r[HIST-2:0], dec_tag};
    win_tier_r       <= {win_tier_r[HIST-2:0], dec_tier};
    win_perr_tag_r   <= {win_perr_tag_r[HIST-2:0], dec_perr_tag};
    win_perr_state_r <= {win_perr_state_r[HIST-2:0], dec_perr_state};
    win_kill_r       <= {win_kill_r[HIST-2:0], dec_kill};
    win_alloc_way_r  <= {win_alloc_way_r[HIST-2:0], dec_alloc_way};
    win_in_range_r   <= {win_in_range_r[HIST-2:0], dec_alloc_in_range};
    win_trk_r        <= {win_trk_r[HIST-2:0], dec_commit.trk[$clog2(TRACKERS)-1:0]};
    win_wb_r         <= {win_wb_r[HIST-2:0], dec_commit.wb[$clog2(WB_ENTRIES)-1:0]};
    win_wb_line_r    <= {win_wb_line_r[HIST-2:0], dec_commit.wb_line};
  end

  // COMMIT
  // A merge or forward found sealed or freed in P4 goes back for an immediate replay. Such an
  // operation never changes its row, so the operations behind it forwarded nothing from it.
  // The tracker and entry of the search are decoded in P3, because the free and sealed vectors
  // arrive late in the cycle and reach every bit of the commit output.
  logic [  TRACKERS-1:0] p4_merge_trk_r;  // one-hot of the tracker found by the search
  logic [WB_ENTRIES-1:0] p4_fwd_wb_r;  // one-hot of the write-back entry found by the search
  logic                  replay_p4;

  always_ff @(posedge i_clk) begin
    p4_merge_trk_r <= TRACKERS'(1) << p3_trk_idx_r[$clog2(TRACKERS)-1:0];
    p4_fwd_wb_r    <= WB_ENTRIES'(1) << p3_wb_idx_r[$clog2(WB_ENTRIES)-1:0];
  end

  assign replay_p4 = p4_valid_r &&
      ((p4_commit_r.trk_merge && ((p4_merge_trk_r & (i_trk_sealed | i_trk_free)) != '0)) ||
       (p4_commit_r.wb_fwd && ((p4_fwd_wb_r & i_wb_free) != '0)));

  // A merge or forward commit sets no fields but these, so clearing them leaves the record of a
  // replay with its operation alone. The late replay decision then reaches fewer output bits.
  always_comb begin
    o_commit = '0;
    if (p4_valid_r) begin
      o_commit = p4_commit_r;
      if (replay_p4) begin
        o_commit.ret         = 1'b1;
        o_commit.reason      = RET_REPLAY;
        o_commit.set         = '0;
        o_commit.way         = '0;
        o_commit.trk_merge   = 1'b0;
        o_commit.trk         = '0;
        o_commit.wb_kind     = wb_kind_e'(0);
        o_commit.wb          = '0;
        o_commit.wb_line     = '0;
        o_commit.wb_fwd      = 1'b0;
        o_commit.wb_ref      = '0;
        o_commit.occ_dec_pid = '0;
      end
    end
  end

  assign o_par_err         = p4_valid_r && p4_par_err_r;
  assign o_par_err_set     = p4_set_r;
  assign o_par_err_way     = p4_par_way_r;
  assign o_par_lost_dirty  = p4_valid_r && p4_par_lost_dirty_r;
  assign o_par_inexact     = p4_valid_r && p4_par_inexact_r;
  assign o_inj_parity_done = p4_valid_r && p4_inj_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_partial_r <= '0;
    end else if (o_commit.valid && !o_commit.ret && o_commit.wb_alloc) begin
      wb_partial_r[o_commit.wb[$clog2(WB_ENTRIES)-1:0]] <= (o_commit.wb_kind == WB_AROUND);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ROW_W-1:0] p4_fwd_row_r;
  logic [ WAYS-1:0] p4_way_changed_r;
  logic [ WAYS-1:0] p4_cand_r;

  always_ff @(posedge i_clk) begin
    p4_fwd_row_r     <= dec_fwd_row;
    p4_way_changed_r <= dec_way_changed;
    p4_cand_r        <= dec_cand;
  end

  // Carry the whole mask as issued from P1 to P4, so that the mask checks do not rely on the
  // truncated copy of the pipeline.
  logic      [3:0][MAX_WAYS-1:0] entry_mask_r;
  enf_mode_e [3:0]               entry_mode_r;
  logic                          alloc_allowed;
  logic                          mask_has_way;

  always_ff @(posedge i_clk) begin
    entry_mask_r <= {entry_mask_r[2:0], i_part_entry.way_mask};
    entry_mode_r <= {entry_mode_r[2:0], i_part_entry.mode};
  end

  assign mask_has_way = (entry_mode_r[3] == ENF_OFF) || (entry_mask_r[3][WAYS-1:0] != '0);
  assign alloc_allowed = (int'(o_commit.way) < WAYS) &&
      ((entry_mode_r[3] == ENF_OFF) || entry_mask_r[3][o_commit.way]);

  // Own view of the ways held by trackers, from allocations until the tracker is seen free.
  logic [TRACKERS-1:0]                view_valid_r;
  logic [TRACKERS-1:0][SET_IDX_W-1:0] view_set_r;
  logic [TRACKERS-1:0][WAY_IDX_W-1:0] view_way_r;
  logic [TRACKERS-1:0]                view_open_r;
  logic [TRACKERS-1:0][   LINE_W-1:0] view_line_r;
  logic                               view_clash;
  logic                               commit_live;
  logic                               search_need_hit;
  logic [    WAYS-1:0]                search_need_ways;

  assign commit_live = o_commit.valid && !o_commit.ret;

  always_comb begin
    view_clash = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (commit_live && o_commit.trk_alloc && o_commit.trk_has_way && view_valid_r[t] &&
          !i_trk_free[t] && (view_set_r[t] == o_commit.set) && (view_way_r[t] == o_commit.way)) begin
        view_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_valid_r <= '0;
      view_open_r  <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (commit_live && o_commit.trk_alloc && (o_commit.trk == TRK_IDX_W'(t))) begin
          view_valid_r[t] <= o_commit.trk_has_way;
          view_open_r[t]  <= 1'b1;
          view_set_r[t]   <= o_commit.set;
          view_way_r[t]   <= o_commit.way;
          view_line_r[t]  <= o_commit.op.line;
        end else if (i_trk_free[t]) begin
          view_valid_r[t] <= 1'b0;
          view_open_r[t]  <= 1'b0;
        end
      end
    end
  end

  // A search must find every open tracker of its line and every way held in its set.
  always_comb begin
    search_need_hit  = 1'b0;
    search_need_ways = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (view_open_r[t] && !i_trk_free[t] && (view_line_r[t] == o_lk_line)) begin
        search_need_hit = 1'b1;
      end
      if (view_valid_r[t] && !i_trk_free[t] && (view_set_r[t] == o_lk_set)) begin
        search_need_ways[view_way_r[t][$clog2(WAYS)-1:0]] = 1'b1;
      end
    end
  end

  logic row_matches_forward;

  always_comb begin
    row_matches_forward = 1'b1;
    for (int way = 0; way < WAYS; way++) begin
      if (!p4_way_changed_r[way] && !(p4_inj_done_r && o_commit.way == WAY_IDX_W'(way)) &&
          (p4_row_r[way*ENTRY_W+:ENTRY_W] != p4_fwd_row_r[way*ENTRY_W+:ENTRY_W])) begin
        row_matches_forward = 1'b0;
      end
    end
  end

  property p_newest_is_first_same_set;
    @(posedge i_clk) disable iff (!i_rst_n)
    (p3_newest_r == (p3_eq_r & ~(p3_eq_r - 1'b1))) && (p3_none_r == (p3_eq_r == '0));
  endproperty
  assert property (p_newest_is_first_same_set)
  else $error("awl_tagpipe: newest window select disagrees with the set compares");

  commit_t replayed;

  always_comb begin
    replayed        = '0;
    replayed.valid  = 1'b1;
    replayed.ret    = 1'b1;
    replayed.reason = RET_REPLAY;
    replayed.op     = p4_commit_r.op;
  end

  property p_replay_keeps_only_op;
    @(posedge i_clk) disable iff (!i_rst_n) replay_p4 |-> (o_commit == replayed);
  endproperty
  assert property (p_replay_keeps_only_op)
  else $error("awl_tagpipe: replayed commit keeps a field other than its operation");

  property p_replay_select_is_search;
    @(posedge i_clk) disable iff (!i_rst_n)
    p4_valid_r |->
        (!p4_commit_r.trk_merge ||
         (p4_merge_trk_r == (TRACKERS'(1) << p4_commit_r.trk[$clog2(
        TRACKERS
    )-1:0]))) &&
        (!p4_commit_r.wb_fwd || (p4_fwd_wb_r == (WB_ENTRIES'(1) << p4_commit_r.wb_ref[$clog2(
        WB_ENTRIES
    )-1:0])));
  endproperty
  assert property (p_replay_select_is_search)
  else $error("awl_tagpipe: replay select differs from the tracker or entry of the commit");

  property p_issue_after_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> o_init_done;
  endproperty
  assert property (p_issue_after_init)
  else $error("awl_tagpipe: operation issued during the initialization walk");

  property p_one_commit_per_issue;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> ##4 o_commit.valid;
  endproperty
  assert property (p_one_commit_per_issue)
  else $error("awl_tagpipe: issued operation did not commit four cycles later");

  property p_no_commit_without_issue;
    @(posedge i_clk) disable iff (!i_rst_n) !i_issue_valid |-> ##4 !o_commit.valid;
  endproperty
  assert property (p_no_commit_without_issue)
  else $error("awl_tagpipe: commit without an issued operation");

  property p_return_has_no_effect;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_commit.valid && o_commit.ret) |->
        !(o_commit.trk_alloc || o_commit.trk_merge || o_commit.wb_alloc || o_commit.wb_fwd ||
          o_commit.bank_rd_wb || o_commit.bank_rd_rsp || o_commit.bank_wr_full ||
          o_commit.bank_wr_part || o_commit.store_from_slot || o_commit.occ_inc ||
          o_commit.complete || o_commit.llc_written || o_inj_parity_done) &&
        (o_commit.par_repair || !(o_commit.occ_dec || o_commit.evict || p4_changed_r || o_par_err));
  endproperty
  assert property (p_return_has_no_effect)
  else $error("awl_tagpipe: returned operation has an effect");

  property p_alloc_in_candidates;
    @(posedge i_clk) disable iff (!i_rst_n)
    (commit_live && o_commit.occ_inc) |-> p4_cand_r[o_commit.way[$clog2(
        WAYS
    )-1:0]];
  endproperty
  assert property (p_alloc_in_candidates)
  else $error("awl_tagpipe: allocation outside the candidate ways");

  property p_alloc_in_mask;
    @(posedge i_clk) disable iff (!i_rst_n) (commit_live && o_commit.occ_inc) |-> alloc_allowed;
  endproperty
  assert property (p_alloc_in_mask)
  else $error("awl_tagpipe: allocation into way %0d, outside the way mask", o_commit.way);

  property p_set_full_has_way;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_commit.valid && o_commit.ret && (o_commit.reason == RET_SET_FULL)) |-> mask_has_way;
  endproperty
  assert property (p_set_full_has_way)
  else $error("awl_tagpipe: set full returned for a mask with no way below WAYS");

  property p_one_tracker_per_way;
    @(posedge i_clk) disable iff (!i_rst_n) !view_clash;
  endproperty
  assert property (p_one_tracker_per_way)
  else $error("awl_tagpipe: two open trackers hold one set and way");

  property p_row_is_forward_plus_change;
    @(posedge i_clk) disable iff (!i_rst_n) p4_valid_r |-> row_matches_forward;
  endproperty
  assert property (p_row_is_forward_plus_change)
  else $error("awl_tagpipe: row write differs from the forwarded row outside its changes");

  property p_repair_drops_one_way;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_commit.valid && o_commit.par_repair) |->
        (o_commit.ret && (o_commit.reason == RET_REPLAY) && o_par_err &&
         (o_par_err_way == o_commit.way) && ($countones(
        p4_way_changed_r
    ) == 1) && p4_way_changed_r[o_commit.way[$clog2(
        WAYS
    )-1:0]]);
  endproperty
  assert property (p_repair_drops_one_way)
  else $error("awl_tagpipe: parity repair does not drop exactly its way");

  property p_way_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_issue_valid && (i_issue_op.op inside {OP_CLEAN, OP_INVALIDATE, OP_FILL_ERR})) |->
        (int'(i_issue_op.way) < WAYS);
  endproperty
  assert property (p_way_in_range)
  else $error("awl_tagpipe: maintenance way outside the set");

  property p_search_finds_line;
    @(posedge i_clk) disable iff (!i_rst_n) (o_lk_valid && search_need_hit) |=> i_lk_trk_hit;
  endproperty
  assert property (p_search_finds_line)
  else $error("awl_tagpipe: search missed an open tracker of its line");

  property p_search_finds_ways;
    @(posedge i_clk) disable iff (!i_rst_n) o_lk_valid |=> (($past(
        search_need_ways
    ) & ~i_lk_held_ways[WAYS-1:0]) == '0);
  endproperty
  assert property (p_search_finds_ways)
  else $error("awl_tagpipe: search missed a way held by an open tracker");

  property p_issue_op_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |->
        ((i_issue_op.op inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_CLEAN, OP_INVALIDATE,
                                OP_FILL_ERR}) &&
         ((i_issue_op.cls == CLS_MT) == (i_issue_op.op inside {OP_CLEAN, OP_INVALIDATE})) &&
         ((i_issue_op.cls == CLS_IN) == (i_issue_op.op == OP_FILL_ERR)));
  endproperty
  assert property (p_issue_op_legal)
  else $error("awl_tagpipe: operation %0d issued in class %0d", i_issue_op.op, i_issue_op.cls);
`endif

endmodule
