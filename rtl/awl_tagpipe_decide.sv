// P3 of the tag pipeline: forwarding, outcome, victim, reservation and the new row.
module awl_tagpipe_decide
  import awl_pkg::*;
#(
    parameter int WAYS = 16,
    parameter int SET_W = 11,
    parameter int TRACKERS = 64,
    parameter int WB_ENTRIES = 16,
    parameter int HIST = 3
) (
    // OPERATION
    input logic                      i_valid,
    input pipe_op_t                  i_op,
    input logic      [SET_IDX_W-1:0] i_set,
    input logic      [     WAYS-1:0] i_way_mask,
    input enf_mode_e                 i_mode,
    input logic                      i_no_alloc,
    input logic                      i_at_max,
    input logic                      i_over_quota,

    // RAW ROW AND ITS KEYS
    input logic [tag_row_w(WAYS, SET_W)-1:0]      i_row,
    input logic [                  WAYS-1:0]      i_match,
    input logic [                  WAYS-1:0]      i_perr_tag,
    input logic [                  WAYS-1:0]      i_perr_state,
    input logic [                  WAYS-1:0][1:0] i_tier,
    input logic                                   i_way_in_range,
    input logic                                   i_line_in_range,
    input logic [                       1:0]      i_own_tier,
    input logic                                   i_tag_parity,

    // SEARCH RESULTS
    input logic                 i_trk_hit,
    input logic [TRK_IDX_W-1:0] i_trk_idx,
    input logic                 i_trk_mergeable,
    input logic                 i_wb_hit,
    input logic [ WB_IDX_W-1:0] i_wb_idx,
    input logic                 i_wb_fwd_ok,
    input logic                 i_wb_partial,
    input logic [     WAYS-1:0] i_held,

    // FORWARDING WINDOW, NEWEST FIRST
    input logic [HIST-1:0]                                          i_win_sel,
    input logic [HIST-1:0]                                          i_win_newest,
    input logic                                                     i_win_none,
    input logic [HIST-1:0][              WAYS-1:0][TAG_STATE_W-1:0] i_win_state,
    input logic [HIST-1:0]                                          i_win_tag_set,
    input logic [HIST-1:0][         WAY_IDX_W-1:0]                  i_win_tag_way,
    input logic [HIST-1:0][      tag_w(SET_W)-1:0]                  i_win_tag,
    input logic [HIST-1:0][              WAYS-1:0][            1:0] i_win_tier,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_perr_tag,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_perr_state,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_kill,
    input logic [HIST-1:0]                                          i_win_alloc,
    input logic [HIST-1:0][         WAY_IDX_W-1:0]                  i_win_alloc_way,
    input logic [HIST-1:0]                                          i_win_held,
    input logic [HIST-1:0]                                          i_win_in_range,
    input logic [HIST-1:0]                                          i_win_trk_take,
    input logic [HIST-1:0][  $clog2(TRACKERS)-1:0]                  i_win_trk,
    input logic [HIST-1:0]                                          i_win_wb_take,
    input logic [HIST-1:0][$clog2(WB_ENTRIES)-1:0]                  i_win_wb,
    input logic [HIST-1:0][            LINE_W-1:0]                  i_win_wb_line,

    // RESOURCES, LESS WHAT P4 TAKES
    input logic                          i_trk_ok,
    input logic [  $clog2(TRACKERS)-1:0] i_trk_new,
    input logic                          i_wb_ok,
    input logic [$clog2(WB_ENTRIES)-1:0] i_wb_new,
    input logic [                   1:0] i_p4_bank_cmds,
    input logic [      BANK_Q_CNT_W-1:0] i_bank_free,
    input logic                          i_inj,

    // DECISION
    output commit_t                                   o_commit,
    output logic    [tag_row_w(WAYS, SET_W)-1:0]      o_row,
    output logic                                      o_row_changed,
    output logic    [                  WAYS-1:0]      o_way_changed,
    output logic    [                  WAYS-1:0][1:0] o_tier,
    output logic    [                  WAYS-1:0]      o_perr_tag,
    output logic    [                  WAYS-1:0]      o_perr_state,
    output logic    [                  WAYS-1:0]      o_kill,
    output logic                                      o_tag_set,
    output logic    [             WAY_IDX_W-1:0]      o_tag_way,
    output logic    [          tag_w(SET_W)-1:0]      o_tag,
    output logic                                      o_alloc,
    output logic    [             WAY_IDX_W-1:0]      o_alloc_way,
    output logic                                      o_alloc_held,
    output logic                                      o_alloc_in_range,
    output logic    [                       1:0]      o_bank_cmds,
    output logic                                      o_par_err,
    output logic    [             WAY_IDX_W-1:0]      o_par_way,
    output logic                                      o_par_lost_dirty,
    output logic                                      o_par_inexact,
    output logic                                      o_inj_done,
    output logic    [                  WAYS-1:0]      o_cand,
    output logic    [tag_row_w(WAYS, SET_W)-1:0]      o_fwd_row
);

  localparam int TAG_W = tag_w(SET_W);
  localparam int WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             valid;
    logic             dirty;
    logic [PID_W-1:0] pid;
    logic [1:0]       rrpv;
    logic             tag_parity;
    logic             state_parity;
  } way_entry_t;

  localparam way_entry_t WAY_INVALID = '{
      tag: '0,
      valid: 1'b0,
      dirty: 1'b0,
      pid: '0,
      rrpv: 2'd3,
      tag_parity: 1'b0,
      state_parity: 1'b0
  };

  // FORWARDING
  way_entry_t [WAYS-1:0]      fwd_row;
  logic       [WAYS-1:0][1:0] fwd_tier;
  logic       [WAYS-1:0]      fwd_perr_tag;
  logic       [WAYS-1:0]      fwd_perr_state;
  logic       [WAYS-1:0]      kill;
  logic       [WAYS-1:0]      held;
  logic                       way_in_range;
  logic                       trk_taken;
  logic                       wb_taken;
  logic                       line_in_wb;

  awl_tagpipe_fwd #(
      .WAYS      (WAYS),
      .SET_W     (SET_W),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .HIST      (HIST)
  ) u_fwd (
      .i_op            (i_op),
      .i_row           (i_row),
      .i_tier          (i_tier),
      .i_perr_tag      (i_perr_tag),
      .i_perr_state    (i_perr_state),
      .i_held          (i_held),
      .i_way_in_range  (i_way_in_range),
      .i_trk_idx       (i_trk_idx[$clog2(TRACKERS)-1:0]),
      .i_wb_idx        (i_wb_idx[$clog2(WB_ENTRIES)-1:0]),
      .i_win_sel       (i_win_sel),
      .i_win_newest    (i_win_newest),
      .i_win_none      (i_win_none),
      .i_win_state     (i_win_state),
      .i_win_tag_set   (i_win_tag_set),
      .i_win_tag_way   (i_win_tag_way),
      .i_win_tag       (i_win_tag),
      .i_win_tier      (i_win_tier),
      .i_win_perr_tag  (i_win_perr_tag),
      .i_win_perr_state(i_win_perr_state),
      .i_win_kill      (i_win_kill),
      .i_win_alloc     (i_win_alloc),
      .i_win_alloc_way (i_win_alloc_way),
      .i_win_held      (i_win_held),
      .i_win_in_range  (i_win_in_range),
      .i_win_trk_take  (i_win_trk_take),
      .i_win_trk       (i_win_trk),
      .i_win_wb_take   (i_win_wb_take),
      .i_win_wb        (i_win_wb),
      .i_win_wb_line   (i_win_wb_line),
      .o_row           (fwd_row),
      .o_tier          (fwd_tier),
      .o_perr_tag      (fwd_perr_tag),
      .o_perr_state    (fwd_perr_state),
      .o_kill          (kill),
      .o_held          (held),
      .o_way_in_range  (way_in_range),
      .o_trk_taken     (trk_taken),
      .o_wb_taken      (wb_taken),
      .o_line_in_wb    (line_in_wb)
  );

  // PER-WAY STATE
  logic [WAYS-1:0]      bad;
  logic [WAYS-1:0]      good;
  logic [WAYS-1:0]      hit_vec;
  logic [WAYS-1:0]      own;
  logic [WAYS-1:0]      allow;
  logic [WAYS-1:0]      base;
  logic [WAYS-1:0]      cand;
  logic [WAYS-1:0][3:0] score;
  logic [WAYS-1:0]      valid_vec;
  logic [WAYS-1:0]      dirty_vec;
  logic [WAYS-1:0]      target_vec;
  logic [     1:0]      mode_bits;
  logic                 quota;

  // Mode 3 is not defined and is enforced as quota.
  assign mode_bits = i_mode;
  assign quota = mode_bits[1];

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [1:0] tier;
    assign bad[way] = fwd_perr_tag[way] || fwd_perr_state[way];
    assign good[way] = fwd_row[way].valid && !bad[way];
    assign hit_vec[way] = i_match[way] && !kill[way] && good[way];
    assign own[way] = good[way] && (fwd_row[way].pid == i_op.pid);
    assign allow[way] = (mode_bits == 2'd0) || i_way_mask[way];
    assign tier = bad[way] ? 2'd0 : fwd_tier[way];
    assign score[way] = {~tier, (tier == 2'd0) ? 2'd3 : fwd_row[way].rrpv};
    assign valid_vec[way] = fwd_row[way].valid;
    assign dirty_vec[way] = good[way] && fwd_row[way].dirty;
    assign target_vec[way] = (i_op.way[WAY_W-1:0] == WAY_W'(way));
  end

  assign base = allow & ((quota && i_at_max) ? own : '1);
  assign cand = base & ~held;

  // VICTIM AND HIT WAY
  logic             victim_valid;
  logic [ WAYS-1:0] victim_vec;
  logic [WAY_W-1:0] victim;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      3:0] victim_score;  // only the RRPV bits set the aging step
  /* verilator lint_on UNUSEDSIGNAL */
  logic             hit_any;
  logic [WAY_W-1:0] hit_way;
  logic             bad_any;
  logic [WAY_W-1:0] bad_way;

  awl_tagpipe_pick #(
      .WAYS   (WAYS),
      .SCORE_W(4)
  ) u_pick (
      .i_cand  (cand),
      .i_score (score),
      .o_valid (victim_valid),
      .o_onehot(victim_vec),
      .o_way   (victim),
      .o_score (victim_score)
  );

  // The two-or-more flag is not needed for way vectors.
  /* verilator lint_off PINCONNECTEMPTY */
  awl_tagpipe_first #(
      .N(WAYS)
  ) u_hit_way (
      .i_vector(hit_vec),
      .o_any   (hit_any),
      .o_two   (),
      .o_index (hit_way)
  );

  awl_tagpipe_first #(
      .N(WAYS)
  ) u_bad_way (
      .i_vector(bad),
      .o_any   (bad_any),
      .o_two   (),
      .o_index (bad_way)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The row change is built from one-hot way selects, so that no way compares an index.
  logic [WAYS-1:0] hit_vec_first;
  logic [WAYS-1:0] bad_vec_first;

  always_comb begin
    logic hit_below;
    logic bad_below;
    hit_below = 1'b0;
    bad_below = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      hit_vec_first[way] = hit_vec[way] && !hit_below;
      bad_vec_first[way] = bad[way] && !bad_below;
      hit_below = hit_below || hit_vec[way];
      bad_below = bad_below || bad[way];
    end
  end

  // FREE TRACKER AND WRITE-BACK ENTRY
  logic                          trk_ok;
  logic                          wb_ok;
  logic [  $clog2(TRACKERS)-1:0] trk_new;
  logic [$clog2(WB_ENTRIES)-1:0] wb_new;

  assign trk_ok  = i_trk_ok;
  assign wb_ok   = i_wb_ok;
  assign trk_new = i_trk_new;
  assign wb_new  = i_wb_new;

  // OUTCOME
  logic             is_read;
  logic             is_full;
  logic             is_part;
  logic             is_write;
  logic             is_clean;
  logic             is_inval;
  logic             is_maint;
  logic             is_fill_err;
  logic             repair;
  logic             rd_trk;
  logic             rd_hit;
  logic             rd_fwd;
  logic             rd_wb_busy;
  logic             rd_miss;
  logic             rd_alloc;
  logic             wr_busy;
  logic             wr_hit;
  logic             wr_miss;
  logic             wr_alloc;
  logic             wr_around;
  logic             alloc;
  logic             base_any;
  logic             set_full;
  logic             victim_dirty;
  logic [WAY_W-1:0] target;
  logic             mt_held;
  logic             mt_match;
  logic             mt_wb;
  logic             mt_busy;
  logic             drop_target;
  logic             need_trk;
  logic             need_wb;
  logic             line_busy;
  logic             replay;
  ret_e [      1:0] reason_if;  // for a clean and for a dirty victim
  ret_e             reason;
  logic             ret;
  logic             live;

  assign is_read = (i_op.op == OP_READ);
  assign is_full = (i_op.op == OP_WRITE_FULL);
  assign is_part = (i_op.op == OP_WRITE_PART);
  assign is_write = is_full || is_part;
  assign is_clean = (i_op.op == OP_CLEAN);
  assign is_inval = (i_op.op == OP_INVALIDATE);
  assign is_maint = is_clean || is_inval;
  assign is_fill_err = (i_op.op == OP_FILL_ERR);

  // A tag hit on a line that has an open tracker is a pending miss, so the tracker is checked first.
  assign rd_trk = is_read && i_trk_hit;
  assign rd_hit = is_read && !i_trk_hit && hit_any;
  assign rd_fwd = is_read && !i_trk_hit && !hit_any && i_wb_hit && i_wb_fwd_ok;
  assign rd_wb_busy = is_read && !i_trk_hit && !hit_any && i_wb_hit && !i_wb_fwd_ok &&
      !i_wb_partial;
  assign rd_miss = is_read && !i_trk_hit && !hit_any && !(i_wb_hit && (i_wb_fwd_ok ||
                                                                        !i_wb_partial));

  assign wr_busy = is_write && (i_trk_hit || i_wb_hit);
  assign wr_hit = is_write && !wr_busy && hit_any;
  assign wr_miss = is_write && !wr_busy && !hit_any;

  assign base_any = |base;
  assign rd_alloc = rd_miss && base_any && !i_no_alloc;
  assign wr_alloc = is_full && wr_miss && base_any &&
      ((i_op.cls == CLS_ST) ? (i_op.stash && !i_over_quota) : !i_no_alloc);
  assign wr_around = wr_miss && !wr_alloc;
  assign alloc = rd_alloc || wr_alloc;
  assign set_full = alloc && !victim_valid;

  assign victim_dirty = alloc && |(victim_vec & dirty_vec);

  assign target = i_op.way[WAY_W-1:0];
  assign mt_held = held[target];
  assign mt_match = good[target] && (i_op.by_pid ? (fwd_row[target].pid == i_op.pid) : way_in_range);
  assign mt_busy = is_maint && mt_held;
  assign mt_wb = is_maint && !mt_held && mt_match && fwd_row[target].dirty;
  assign drop_target = (is_inval && !mt_held && mt_match) || (is_fill_err && good[target]);

  assign need_trk = rd_miss;
  assign need_wb = victim_dirty || wr_around || mt_wb;

  assign line_busy = (rd_trk && !i_trk_mergeable) || rd_wb_busy || wr_busy || mt_busy ||
      ((is_read || is_write) && line_in_wb);
  assign replay = (rd_trk && i_trk_mergeable && trk_taken) || (rd_fwd && wb_taken);

  // A row with a bad way is repaired before anything else: the lowest such way is dropped and the
  // operation goes back for a replay.
  assign repair = bad_any;

  // The dirty bit of the victim is known only after the pick, so the outcome is formed for a clean
  // and for a dirty victim, and the victim selects one of the two.
  for (genvar dirty = 0; dirty < 2; dirty++) begin : g_reason
    logic       wb_need;
    logic [2:0] bank_need;
    logic       bank_short;

    assign wb_need = (dirty == 1) || wr_around || mt_wb;
    assign bank_need = 3'(rd_hit) + 3'(wr_hit) + 3'(rd_fwd) + 3'(wr_alloc) + 3'(dirty) + 3'(mt_wb);
    assign bank_short = ({1'b0, bank_need} + 4'(i_p4_bank_cmds)) > 4'(i_bank_free);

    always_comb begin
      if (repair) reason_if[dirty] = RET_REPLAY;
      else if (line_busy) reason_if[dirty] = RET_LINE_BUSY;
      else if (replay) reason_if[dirty] = RET_REPLAY;
      else if (set_full) reason_if[dirty] = RET_SET_FULL;
      else if (need_trk && !trk_ok) reason_if[dirty] = RET_TRK_FULL;
      else if (wb_need && !wb_ok) reason_if[dirty] = RET_WB_FULL;
      else if (bank_short) reason_if[dirty] = RET_BANK_FULL;
      else reason_if[dirty] = RET_NONE;
    end
  end

  assign reason = victim_dirty ? reason_if[1] : reason_if[0];
  assign ret = i_valid && (victim_dirty ? (reason_if[1] != RET_NONE) : (reason_if[0] != RET_NONE));
  assign live = i_valid && (victim_dirty ? (reason_if[1] == RET_NONE) : (reason_if[0] == RET_NONE));

  // PARITY REPAIR
  logic repair_dec;
  logic occ_dec;
  logic [WAY_W-1:0] dec_way;

  assign repair_dec = fwd_row[bad_way].valid && !fwd_perr_state[bad_way];
  assign occ_dec = repair ? repair_dec : ((alloc && |(victim_vec & valid_vec)) || drop_target);
  assign dec_way = repair ? bad_way : alloc ? victim : target;

  // NEW ROW
  way_entry_t [WAYS-1:0] new_row;
  way_entry_t [WAYS-1:0] built_row;
  logic       [WAYS-1:0] changed;
  logic       [WAYS-1:0] dropped;
  logic       [     1:0] delta;
  logic                  do_hit;
  logic                  row_changed;
  logic                  row_live;
  logic                  inj_apply;
  logic       [WAYS-1:0] inj_vec;
  logic                  alloc_parity;

  assign do_hit = rd_hit || wr_hit;
  assign delta = 2'd3 - victim_score[1:0];
  assign alloc_parity = ^{1'b1, is_full, i_op.pid, 2'd2};

  for (genvar way = 0; way < WAYS; way++) begin : g_row
    logic [2:0] aged;
    logic       keep_parity;
    assign aged = 3'(fwd_row[way].rrpv) + 3'(delta);
    assign keep_parity = ^{fwd_row[way].valid, fwd_row[way].pid};

    always_comb begin
      built_row[way] = fwd_row[way];
      changed[way]   = 1'b0;
      dropped[way]   = 1'b0;

      // parity repair
      if (repair) begin
        if (bad_vec_first[way]) begin
          built_row[way] = WAY_INVALID;
          changed[way]   = 1'b1;
          dropped[way]   = 1'b1;
        end
      end else begin
        // aging and promotion
        if (alloc && cand[way] && !victim_vec[way] && good[way] &&
          (fwd_row[way].rrpv != 2'd3) && (delta != 2'd0)) begin
          built_row[way].rrpv = aged[2] ? 2'd3 : aged[1:0];
          changed[way] = 1'b1;
        end
        if (do_hit && hit_vec_first[way]) begin
          built_row[way].rrpv = 2'd0;
          changed[way] = (fwd_row[way].rrpv != 2'd0);
          if (is_write) begin
            built_row[way].dirty = 1'b1;
            changed[way] = changed[way] || !fwd_row[way].dirty;
          end
        end

        // maintenance and fill errors
        if (mt_wb && target_vec[way]) begin
          built_row[way].dirty = 1'b0;
          changed[way] = 1'b1;
        end
        if (drop_target && target_vec[way]) begin
          built_row[way] = WAY_INVALID;
          changed[way]   = 1'b1;
          dropped[way]   = 1'b1;
        end

        // allocation
        if (alloc && victim_vec[way]) begin
          built_row[way].tag = i_op.line[LINE_W-1:SET_W];
          built_row[way].valid = 1'b1;
          built_row[way].dirty = is_full;
          built_row[way].pid = i_op.pid;
          built_row[way].rrpv = 2'd2;
          built_row[way].tag_parity = i_tag_parity;
          changed[way] = 1'b1;
        end
      end

      // Only an allocation changes valid and owner, so the parity of any other way waits only for
      // its dirty bit and RRPV.
      if (changed[way] && !dropped[way]) begin
        built_row[way].state_parity = (alloc && victim_vec[way]) ? alloc_parity :
            ^{keep_parity, built_row[way].dirty, built_row[way].rrpv};
      end
    end
  end

  assign row_live = live || (i_valid && repair);
  assign row_changed = row_live && (|changed);

  // Injection flips the stored tag parity of the way that this operation hits or allocates.
  assign inj_apply = i_inj && live && row_changed && (do_hit || alloc);
  assign inj_vec = do_hit ? hit_vec_first : victim_vec;

  always_comb begin
    new_row = built_row;
    for (int way = 0; way < WAYS; way++) begin
      if (inj_apply && inj_vec[way]) begin
        new_row[way].tag_parity = ~built_row[way].tag_parity;
      end
    end
  end

  // WINDOW ENTRY OF THIS OPERATION
  always_comb begin
    o_tier = fwd_tier;
    o_perr_tag = fwd_perr_tag;
    o_perr_state = fwd_perr_state;
    o_kill = '0;
    if (row_live) begin
      for (int way = 0; way < WAYS; way++) begin
        if (changed[way]) begin
          o_perr_tag[way]   = 1'b0;
          o_perr_state[way] = 1'b0;
        end
        if (dropped[way]) begin
          o_tier[way] = 2'd0;
          o_kill[way] = 1'b1;
        end
        if (live && alloc && victim_vec[way]) begin
          o_tier[way] = i_own_tier;
          o_kill[way] = 1'b1;
        end
      end
      if (inj_apply) begin
        o_perr_tag = o_perr_tag | inj_vec;
      end
    end
  end

  assign o_row = row_live ? new_row : fwd_row;

  // At most one tag changes: the dropped way or the victim, whose new tag is the line's.
  assign o_tag_set = row_live && (repair || drop_target || alloc);
  assign o_tag_way = WAY_IDX_W'(dec_way);
  assign o_tag = (!repair && alloc) ? i_op.line[LINE_W-1:SET_W] : '0;

  assign o_row_changed = row_changed;
  assign o_way_changed = row_live ? changed : '0;
  assign o_alloc = live && alloc;
  assign o_alloc_way = WAY_IDX_W'(victim);
  assign o_alloc_held = live && rd_alloc;
  assign o_alloc_in_range = i_line_in_range;
  assign o_cand = cand;
  assign o_fwd_row = fwd_row;
  assign o_inj_done = live && inj_apply;

  assign o_par_err = i_valid && repair;
  assign o_par_way = WAY_IDX_W'(bad_way);
  assign o_par_lost_dirty = i_valid && repair && repair_dec && fwd_row[bad_way].dirty;
  assign o_par_inexact = i_valid && repair && fwd_perr_state[bad_way];

  // COMMIT RECORD
  commit_t commit;

  always_comb begin
    commit = '0;
    commit.valid = i_valid;
    commit.op = i_op;
    if (ret) begin
      commit.ret = 1'b1;
      commit.reason = reason;
      if (repair) begin
        commit.par_repair = 1'b1;
        commit.set = i_set;
        commit.way = WAY_IDX_W'(bad_way);
        commit.occ_dec = occ_dec;
        commit.occ_dec_pid = fwd_row[dec_way].pid;
        commit.evict = occ_dec;
      end
    end else if (live) begin
      commit.set = i_set;
      commit.way = do_hit ? WAY_IDX_W'(hit_way) : alloc ? WAY_IDX_W'(victim) : i_op.way;
      commit.hit = do_hit;
      commit.trk_alloc = rd_miss;
      commit.trk_merge = rd_trk;
      commit.trk = rd_miss ? TRK_IDX_W'(trk_new) : is_fill_err ? i_op.trk : i_trk_idx;
      commit.trk_has_way = rd_alloc;
      // An entry taken again after the search, by the window or by this operation for its victim,
      // was freed by its B, so there is nothing to wait for.
      commit.trk_wait_wb = rd_miss && i_wb_hit && !wb_taken &&
          !(need_wb && (WB_IDX_W'(wb_new) == i_wb_idx));
      commit.wb_alloc = need_wb;
      commit.wb = WB_IDX_W'(wb_new);
      if (mt_wb) begin
        commit.wb_kind = WB_CLEAN;
        commit.wb_line = {fwd_row[target].tag, i_set[SET_W-1:0]};
      end else if (victim_dirty) begin
        commit.wb_kind = WB_VICTIM;
        commit.wb_line = {fwd_row[victim].tag, i_set[SET_W-1:0]};
      end else begin
        commit.wb_kind = is_full ? WB_THROUGH : WB_AROUND;
        commit.wb_line = i_op.line;
      end
      commit.wb_fwd = rd_fwd;
      commit.wb_ref = i_wb_idx;
      commit.bank_rd_wb = victim_dirty || mt_wb;
      commit.bank_rd_rsp = rd_hit;
      commit.bank_wr_full = (wr_hit && is_full) || wr_alloc;
      commit.bank_wr_part = wr_hit && is_part;
      commit.store_from_slot = wr_around;
      commit.occ_inc = alloc;
      commit.occ_dec = occ_dec;
      commit.occ_dec_pid = fwd_row[dec_way].pid;
      commit.complete = is_write;
      commit.status = STATUS_OK;
      commit.llc_written = wr_hit || wr_alloc;
      commit.evict = occ_dec;
    end
  end

  assign o_commit = commit;
  assign o_bank_cmds = live ? 2'(3'(commit.bank_rd_wb) + 3'(commit.bank_rd_rsp) +
                                 3'(commit.bank_wr_full) + 3'(commit.bank_wr_part) +
                                 3'(commit.wb_fwd)) : 2'd0;

endmodule
