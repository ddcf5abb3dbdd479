// Tag pipeline against a reference model of the tag array, with tracker, partition and issue models.
module awl_tagpipe_tb
  import awl_pkg::*;
#(
    parameter int SETS = 16,
    parameter int WAYS = 4,
    parameter int TRACKERS = 8,
    parameter int WB_ENTRIES = 4,
    parameter bit PERF = 1'b0,
    parameter int RANDOM_OPS = 20000
);

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = tag_w(SET_W);
  localparam int ENTRY_W = tag_entry_w(SET_W);
  localparam int ISSUE_WINDOW = 16;  // ingress entries visible to the issue emulation
  localparam int MAX_ERRORS = 20;

  // DUT PORTS
  logic                                           i_clk;
  logic                                           i_rst_n;
  logic                                           o_init_done;
  logic                                           i_issue_valid;
  pipe_op_t                                       i_issue_op;
  logic        [ TAG_BANKS-1:0]                   o_tag_bank_busy;
  logic        [ TAG_BANKS-1:0]                   o_tag_bank_stall;
  logic        [     PID_W-1:0]                   o_part_pid;
  part_entry_t                                    i_part_entry;
  logic        [     PARTS-1:0]                   i_part_over_max;
  logic        [     PARTS-1:0]                   i_part_above_min;
  logic        [     PARTS-1:0]                   i_part_at_max;
  logic        [     PID_W-1:0]                   o_stash_pid;
  logic                                           i_stash_over_quota;
  logic                                           o_lk_valid;
  logic        [    LINE_W-1:0]                   o_lk_line;
  logic        [ SET_IDX_W-1:0]                   o_lk_set;
  logic                                           i_lk_trk_hit;
  logic        [ TRK_IDX_W-1:0]                   i_lk_trk_idx;
  logic                                           i_lk_trk_mergeable;
  logic                                           i_lk_wb_hit;
  logic        [  WB_IDX_W-1:0]                   i_lk_wb_idx;
  logic                                           i_lk_wb_fwd_ok;
  logic        [  MAX_WAYS-1:0]                   i_lk_held_ways;
  logic        [  TRACKERS-1:0]                   i_trk_free;
  logic        [  TRACKERS-1:0]                   i_trk_sealed;
  logic        [WB_ENTRIES-1:0]                   i_wb_free;
  resv_hold_t                                     i_issue_resv;
  resv_rank_t                                     i_p3_rank;
  logic        [RESV_CNT_W-1:0]                   i_resv_trk_count;
  logic        [RESV_CNT_W-1:0]                   i_resv_wb_count;
  logic        [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] i_bank_q_free;
  logic        [    LINE_W-1:0]                   i_maint_lo;
  logic        [    LINE_W-1:0]                   i_maint_hi;
  logic                                           i_inj_parity;
  logic                                           o_inj_parity_done;
  logic                                           o_par_err;
  logic        [ SET_IDX_W-1:0]                   o_par_err_set;
  logic        [ WAY_IDX_W-1:0]                   o_par_err_way;
  logic                                           o_par_lost_dirty;
  logic                                           o_par_inexact;
  commit_t                                        o_commit;

  awl_tagpipe #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_tagpipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (o_init_done),
      .i_issue_valid     (i_issue_valid),
      .i_issue_op        (i_issue_op),
      .i_issue_resv      (i_issue_resv),
      .i_p3_rank         (i_p3_rank),
      .o_tag_bank_busy   (o_tag_bank_busy),
      .o_tag_bank_stall  (o_tag_bank_stall),
      .o_part_pid        (o_part_pid),
      .i_part_entry      (i_part_entry),
      .i_part_over_max   (i_part_over_max),
      .i_part_above_min  (i_part_above_min),
      .i_part_at_max     (i_part_at_max),
      .o_stash_pid       (o_stash_pid),
      .i_stash_over_quota(i_stash_over_quota),
      .o_lk_valid        (o_lk_valid),
      .o_lk_line         (o_lk_line),
      .o_lk_set          (o_lk_set),
      .i_lk_trk_hit      (i_lk_trk_hit),
      .i_lk_trk_idx      (i_lk_trk_idx),
      .i_lk_trk_mergeable(i_lk_trk_mergeable),
      .i_lk_wb_hit       (i_lk_wb_hit),
      .i_lk_wb_idx       (i_lk_wb_idx),
      .i_lk_wb_fwd_ok    (i_lk_wb_fwd_ok),
      .i_lk_held_ways    (i_lk_held_ways),
      .i_trk_free        (i_trk_free),
      .i_trk_sealed      (i_trk_sealed),
      .i_wb_free         (i_wb_free),
      .i_resv_trk_count  (i_resv_trk_count),
      .i_resv_wb_count   (i_resv_wb_count),
      .i_bank_q_free     (i_bank_q_free),
      .i_maint_lo        (i_maint_lo),
      .i_maint_hi        (i_maint_hi),
      .i_inj_parity      (i_inj_parity),
      .o_inj_parity_done (o_inj_parity_done),
      .o_par_err         (o_par_err),
      .o_par_err_set     (o_par_err_set),
      .o_par_err_way     (o_par_err_way),
      .o_par_lost_dirty  (o_par_lost_dirty),
      .o_par_inexact     (o_par_inexact),
      .o_commit          (o_commit)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // REFERENCE MODEL OF THE TAG ARRAY
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             valid;
    logic             dirty;
    logic [PID_W-1:0] pid;
    logic [1:0]       rrpv;
    logic             tag_bad;  // stored tag parity is wrong
  } way_t;

  localparam way_t WAY_INVALID = '{
      tag: '0,
      valid: 1'b0,
      dirty: 1'b0,
      pid: '0,
      rrpv: 2'd3,
      tag_bad: 1'b0
  };

  way_t model_row[SETS][WAYS];
  int occ[PARTS];

  // OPERATION RECORDS, ONE PER STAGE
  typedef struct {
    logic                  valid;
    int                    id;
    pipe_op_t              op;
    part_entry_t           entry;
    int                    issue_cycle;
    logic                  trk_hit;
    logic [TRK_IDX_W-1:0]  trk_idx;
    logic                  trk_mergeable;
    logic                  wb_hit;
    logic [WB_IDX_W-1:0]   wb_idx;
    logic                  wb_fwd_ok;
    logic                  wb_partial;
    logic [MAX_WAYS-1:0]   held;
    logic                  over_quota;
    logic [TRACKERS-1:0]   trk_free3;
    logic [TRACKERS-1:0]   trk_sealed3;
    logic [TRACKERS-1:0]   trk_free4;
    logic [TRACKERS-1:0]   trk_sealed4;
    logic [WB_ENTRIES-1:0] wb_free3;
    logic [WB_ENTRIES-1:0] wb_free4;
    int                    bank_free3;
    resv_hold_t            resv;           // as issued
    logic [TRACKERS-1:0]   trk_free2;
    logic [WB_ENTRIES-1:0] wb_free2;
    int                    trk_count3;
    int                    wb_count3;
    resv_rank_t            rank3;
  } rec_t;

  rec_t stage[5];
  commit_t prev[1:3];  // commits of the last three cycles, newest first

  // SEARCH ANSWER FOR THE OPERATION IN P1, DRIVEN ONE CYCLE LATER
  typedef struct {
    logic                 trk_hit;
    logic [TRK_IDX_W-1:0] trk_idx;
    logic                 trk_mergeable;
    logic                 wb_hit;
    logic [WB_IDX_W-1:0]  wb_idx;
    logic                 wb_fwd_ok;
    logic                 wb_partial;
    logic [MAX_WAYS-1:0]  held;
  } search_t;

  search_t search_next;

  // TRACKER AND WRITE-BACK MODEL
  logic trk_open[TRACKERS];
  logic [LINE_W-1:0] trk_line[TRACKERS];
  int trk_set[TRACKERS];
  int trk_way[TRACKERS];
  logic trk_has_way[TRACKERS];
  int trk_readers[TRACKERS];
  logic trk_sealed_m[TRACKERS];
  int trk_seal_at[TRACKERS];
  int trk_close_at[TRACKERS];
  logic trk_fill_err[TRACKERS];
  logic trk_err_sent[TRACKERS];
  logic [PID_W-1:0] trk_pid[TRACKERS];

  logic wb_open[WB_ENTRIES];
  logic [LINE_W-1:0] wb_line_m[WB_ENTRIES];
  logic wb_partial_m[WB_ENTRIES];
  logic wb_b_done[WB_ENTRIES];
  int wb_b_at[WB_ENTRIES];
  int wb_fwds[WB_ENTRIES];
  logic wb_pinned[WB_ENTRIES];  // directed tests keep an entry busy

  int bank_free[DATA_BANKS];

  // TEST KNOBS
  logic trk_hold;  // trackers never seal or close
  logic trk_pinned[TRACKERS];
  int seal_min;
  int seal_span;
  int b_min;
  int b_span;
  int fill_err_percent;
  int bank_drain_percent;
  logic requeue_returns;
  logic resv_emulation;
  logic data_bank_rule;

  // PARTITION MODEL
  part_entry_t part_table[PARTS];
  logic [PARTS-1:0] flag_over_max;
  logic [PARTS-1:0] flag_above_min;
  logic [PARTS-1:0] flag_at_max;

  // RESERVATIONS HELD BY THE ISSUE EMULATION, BY OPERATION ID, DRIVEN FROM THE NEXT CYCLE
  // Ids are given in push order, so a lower id is an older request.
  logic trk_holders[int];
  logic wb_holders[int];

  // ISSUE EMULATION
  typedef struct {
    int       id;
    pipe_op_t op;
    int       not_before;
  } pend_t;

  pend_t pend[$];
  pend_t pend_in[$];  // internal class, served first
  int next_id;
  logic [15:0] slot_used[5];
  int issue_cycle_of[int];
  commit_t result_of[int];
  int inj_armed_cycle;
  logic inj_seen;
  logic inj_expected_done;

  // COUNTERS
  int cycle;
  int errors;
  int issues;
  int commits_live;
  int returns;
  int passed;
  int failed;
  int par_errs_seen;
  int stall_cycles;
  int busy_cycles;

  // HELPERS
  function automatic logic [LINE_W-1:0] make_line(input int tag, input int set);
    return {TAG_W'(tag), SET_W'(set)};
  endfunction

  function automatic int set_of(input logic [LINE_W-1:0] line);
    return int'(line[SET_W-1:0]);
  endfunction

  function automatic int popcount(input logic [63:0] vector);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(vector[i]);
    return count;
  endfunction

  function automatic int lowest(input logic [63:0] vector);
    for (int i = 0; i < 64; i++) if (vector[i]) return i;
    return -1;
  endfunction

  function automatic int bank_cmds(input commit_t c);
    return int'(c.bank_rd_wb) + int'(c.bank_rd_rsp) + int'(c.bank_wr_full) + int'(c.bank_wr_part) +
        int'(c.wb_fwd);
  endfunction

  function automatic int tier_of(input way_t way);
    if (!way.valid || way.tag_bad) return 0;
    if (flag_over_max[way.pid]) return 1;
    if (flag_above_min[way.pid]) return 2;
    return 3;
  endfunction

  function automatic int score_of(input way_t way);
    int rrpv;
    rrpv = (tier_of(way) == 0) ? 3 : int'(way.rrpv);
    return (3 - tier_of(way)) * 4 + rrpv;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // A merge or forward whose tracker or entry was taken by a commit after its search is replayed.
  function automatic logic taken_trk(input logic [TRK_IDX_W-1:0] trk);
    for (int k = 1; k <= 3; k++) begin
      if (prev[k].valid && !prev[k].ret && prev[k].trk_alloc && prev[k].trk == trk) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic taken_wb(input logic [WB_IDX_W-1:0] wb);
    for (int k = 1; k <= 3; k++) begin
      if (prev[k].valid && !prev[k].ret && prev[k].wb_alloc && prev[k].wb == wb) return 1'b1;
    end
    return 1'b0;
  endfunction

  // EXPECTED DECISION
  commit_t exp_c;
  way_t exp_row[WAYS];
  logic exp_changed;
  logic exp_par_err;
  int exp_par_way;
  logic exp_par_lost;
  logic exp_inj;

  task automatic model_decide(input rec_t r);
    int set;
    logic [TAG_W-1:0] tag;
    logic [MAX_WAYS-1:0] held;
    logic [MAX_WAYS-1:0] bad;
    logic [MAX_WAYS-1:0] own;
    logic [MAX_WAYS-1:0] base;
    logic [MAX_WAYS-1:0] cand;
    logic [63:0] trk_pool;
    logic [63:0] wb_pool;
    int hit_way;
    int victim;
    int fix_way;
    int bank_left;
    int trk_pick;
    int trk_avail;
    int wb_avail;
    int trk_need;
    int wb_need;
    int wb_pick;
    logic trk_ok;
    logic wb_ok;
    logic replayable;
    logic alloc_policy;
    logic set_full;
    logic need_trk;
    logic need_wb;
    int need_bank;
    ret_e reason;
    int best;
    int delta;
    int target;
    logic match;
    logic [LINE_W-1:0] way_line;
    way_t old_row[WAYS];
    commit_t c;

    set = set_of(r.op.line);
    tag = r.op.line[LINE_W-1:SET_W];
    for (int w = 0; w < WAYS; w++) begin
      exp_row[w] = model_row[set][w];
      old_row[w] = model_row[set][w];
    end
    c = '0;
    c.valid = 1'b1;
    c.op = r.op;
    c.set = SET_IDX_W'(set);
    exp_par_err = 1'b0;
    exp_par_way = 0;
    exp_par_lost = 1'b0;
    exp_inj = 1'b0;

    // held ways: the search plus allocations committed since it ran
    held = r.held;
    for (int k = 1; k <= 3; k++) begin
      if (prev[k].valid && !prev[k].ret && prev[k].trk_alloc && prev[k].trk_has_way && set_of(
              prev[k].op.line
          ) == set) begin
        held[prev[k].way] = 1'b1;
      end
    end

    hit_way = -1;
    bad = '0;
    own = '0;
    for (int w = 0; w < WAYS; w++) begin
      bad[w] = old_row[w].tag_bad;
      own[w] = old_row[w].valid && !bad[w] && old_row[w].pid == r.op.pid;
      if (old_row[w].valid && !bad[w] && old_row[w].tag == tag && hit_way < 0) hit_way = w;
    end

    // a row with a bad way drops the lowest one and goes back for a replay
    if (bad != '0) begin
      fix_way = lowest(64'(bad));
      exp_row[fix_way] = WAY_INVALID;
      c.ret = 1'b1;
      c.reason = RET_REPLAY;
      c.par_repair = 1'b1;
      c.way = WAY_IDX_W'(fix_way);
      exp_par_err = 1'b1;
      exp_par_way = fix_way;
      if (old_row[fix_way].valid) begin
        c.occ_dec = 1'b1;
        c.occ_dec_pid = old_row[fix_way].pid;
        c.evict = 1'b1;
        exp_par_lost = old_row[fix_way].dirty;
      end
      exp_c = c;
      exp_changed = 1'b1;
      return;
    end

    // resources seen in P3, less what the commit ahead takes
    trk_pool  = 64'(r.trk_free3);
    wb_pool   = 64'(r.wb_free3);
    bank_left = r.bank_free3;
    if (prev[1].valid && !prev[1].ret) begin
      if (prev[1].trk_alloc) trk_pool[int'(prev[1].trk)] = 1'b0;
      if (prev[1].wb_alloc) wb_pool[int'(prev[1].wb)] = 1'b0;
      if (prev[1].set[1:0] == c.set[1:0]) bank_left -= bank_cmds(prev[1]);
    end
    trk_pick  = lowest(trk_pool);
    wb_pick   = lowest(wb_pool);
    // Free counts are those of the cycle before P3, less the take of the commit then in P4. A
    // holder needs more than its older holders, any other operation more than every holder, both
    // counting the take of the commit ahead.
    trk_avail = popcount(64'(r.trk_free2));
    wb_avail  = popcount(64'(r.wb_free2));
    if (prev[2].valid && !prev[2].ret) begin
      if (prev[2].trk_alloc) trk_avail--;
      if (prev[2].wb_alloc) wb_avail--;
    end
    trk_need = r.resv.trk ? int'(r.rank3.trk) : r.trk_count3;
    wb_need  = r.resv.wb ? int'(r.rank3.wb) : r.wb_count3;
    if ((prev[1].valid && !prev[1].ret && prev[1].trk_alloc) || (r.resv.trk && r.rank3.trk_p4))
      trk_need++;
    if ((prev[1].valid && !prev[1].ret && prev[1].wb_alloc) || (r.resv.wb && r.rank3.wb_p4))
      wb_need++;
    trk_ok = (popcount(trk_pool) >= 1) && (trk_avail > trk_need);
    wb_ok = (popcount(wb_pool) >= 1) && (wb_avail > wb_need);

    reason = RET_NONE;
    replayable = 1'b0;
    victim = -1;
    set_full = 1'b0;
    need_trk = 1'b0;
    need_wb = 1'b0;
    need_bank = 0;
    alloc_policy = 1'b0;

    // candidate ways and victim, used by misses that allocate
    base = '0;
    for (int w = 0; w < WAYS; w++) begin
      base[w] = (r.entry.mode == ENF_OFF) ? 1'b1 : r.entry.way_mask[w];
    end
    if (r.entry.mode == ENF_QUOTA && flag_at_max[r.op.pid]) base &= own;
    cand = base & ~held;
    best = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (cand[w] && (victim < 0 || score_of(old_row[w]) > best)) begin
        victim = w;
        best   = score_of(old_row[w]);
      end
    end

    case (r.op.op)
      OP_READ: begin
        if (r.trk_hit) begin
          replayable = 1'b1;
          if (!r.trk_mergeable) reason = RET_LINE_BUSY;
          else if (taken_trk(
                  r.trk_idx
              ) || r.trk_sealed4[int'(r.trk_idx)] || r.trk_free4[int'(r.trk_idx)]) begin
            reason = RET_REPLAY;
          end else begin
            c.trk_merge = 1'b1;
            c.trk = r.trk_idx;
          end
        end else if (hit_way >= 0) begin
          need_bank = 1;
        end else if (r.wb_hit && r.wb_fwd_ok) begin
          replayable = 1'b1;
          if (taken_wb(r.wb_idx)) reason = RET_REPLAY;
          else begin
            need_bank = 1;
            c.wb_fwd  = 1'b1;
            c.wb_ref  = r.wb_idx;
          end
        end else if (r.wb_hit && !r.wb_partial) begin
          reason = RET_LINE_BUSY;
        end else begin
          need_trk = 1'b1;
          alloc_policy = !r.entry.no_alloc && base != '0;
        end
      end
      OP_WRITE_FULL, OP_WRITE_PART: begin
        if (r.trk_hit || r.wb_hit) reason = RET_LINE_BUSY;
        else if (hit_way >= 0) need_bank = 1;
        else if (r.op.op == OP_WRITE_FULL) begin
          alloc_policy = ((r.op.cls == CLS_ST) ? (r.op.stash && !r.over_quota) :
              !r.entry.no_alloc) && base != '0;
          if (!alloc_policy) need_wb = 1'b1;
          else need_bank = 1;
        end else begin
          need_wb = 1'b1;
        end
      end
      OP_CLEAN, OP_INVALIDATE: begin
        target = int'(r.op.way);
        way_line = {old_row[target].tag, SET_W'(set)};
        match = old_row[target].valid && !bad[target] &&
            (r.op.by_pid ? (old_row[target].pid == r.op.pid) :
                           (way_line >= i_maint_lo && way_line <= i_maint_hi));
        if (held[target]) reason = RET_LINE_BUSY;
        else if (match && old_row[target].dirty) begin
          need_wb   = 1'b1;
          need_bank = 1;
        end
      end
      default: ;
    endcase

    // a commit after the search wrote this line back, so the line is busy
    if (r.op.op inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART}) begin
      for (int k = 1; k <= 3; k++) begin
        if (prev[k].valid && !prev[k].ret && prev[k].wb_alloc && prev[k].wb_line == r.op.line) begin
          reason = RET_LINE_BUSY;
        end
      end
    end

    if (alloc_policy) begin
      if (cand == '0) set_full = 1'b1;
      else if (old_row[victim].valid && !bad[victim] && old_row[victim].dirty) begin
        need_wb = 1'b1;
        need_bank += 1;
      end
    end

    if (reason == RET_NONE) begin
      if (set_full) reason = RET_SET_FULL;
      else if (need_trk && !trk_ok) reason = RET_TRK_FULL;
      else if (need_wb && !wb_ok) reason = RET_WB_FULL;
      else if (need_bank > bank_left) reason = RET_BANK_FULL;
      else if (c.wb_fwd && r.wb_free4[int'(r.wb_idx)]) reason = RET_REPLAY;
    end

    if (reason != RET_NONE) begin
      c = '0;
      c.valid = 1'b1;
      c.ret = 1'b1;
      c.reason = reason;
      c.op = r.op;
      exp_c = c;
      exp_changed = 1'b0;
      return;
    end

    // EFFECTS
    case (r.op.op)
      OP_READ: begin
        if (!replayable && hit_way >= 0) begin
          c.hit = 1'b1;
          c.way = WAY_IDX_W'(hit_way);
          c.bank_rd_rsp = 1'b1;
          exp_row[hit_way].rrpv = 2'd0;
        end else if (!replayable) begin
          c.trk_alloc = 1'b1;
          c.trk = TRK_IDX_W'(trk_pick);
          // an entry taken again since the search, by the window or for this miss's own victim,
          // has had its B
          if (r.wb_hit && !taken_wb(r.wb_idx) && !(need_wb && wb_pick == int'(r.wb_idx))) begin
            c.trk_wait_wb = 1'b1;
            c.wb_ref = r.wb_idx;
          end
          c.trk_has_way = alloc_policy;
        end
      end
      OP_WRITE_FULL, OP_WRITE_PART: begin
        c.complete = 1'b1;
        c.status   = STATUS_OK;
        if (hit_way >= 0) begin
          c.hit = 1'b1;
          c.way = WAY_IDX_W'(hit_way);
          c.llc_written = 1'b1;
          c.bank_wr_full = (r.op.op == OP_WRITE_FULL);
          c.bank_wr_part = (r.op.op == OP_WRITE_PART);
          exp_row[hit_way].rrpv = 2'd0;
          exp_row[hit_way].dirty = 1'b1;
        end else if (alloc_policy) begin
          c.llc_written  = 1'b1;
          c.bank_wr_full = 1'b1;
        end else begin
          c.wb_alloc = 1'b1;
          c.wb = WB_IDX_W'(wb_pick);
          c.wb_kind = (r.op.op == OP_WRITE_FULL) ? WB_THROUGH : WB_AROUND;
          c.wb_line = r.op.line;
          c.store_from_slot = 1'b1;
        end
      end
      OP_CLEAN, OP_INVALIDATE: begin
        c.way = r.op.way;
        if (match) begin
          if (old_row[target].dirty) begin
            c.wb_alloc = 1'b1;
            c.wb = WB_IDX_W'(wb_pick);
            c.wb_kind = WB_CLEAN;
            c.wb_line = way_line;
            c.bank_rd_wb = 1'b1;
            exp_row[target].dirty = 1'b0;
          end
          if (r.op.op == OP_INVALIDATE) begin
            exp_row[target] = WAY_INVALID;
            c.occ_dec = 1'b1;
            c.occ_dec_pid = old_row[target].pid;
            c.evict = 1'b1;
          end
        end
      end
      OP_FILL_ERR: begin
        c.way  = r.op.way;
        c.trk  = r.op.trk;
        target = int'(r.op.way);
        if (old_row[target].valid && !bad[target]) begin
          exp_row[target] = WAY_INVALID;
          c.occ_dec = 1'b1;
          c.occ_dec_pid = old_row[target].pid;
          c.evict = 1'b1;
        end
      end
      default: ;
    endcase

    // allocation into the victim
    if (alloc_policy && !replayable) begin
      c.way = WAY_IDX_W'(victim);
      c.occ_inc = 1'b1;
      if (old_row[victim].valid && !bad[victim]) begin
        c.occ_dec = 1'b1;
        c.occ_dec_pid = old_row[victim].pid;
        c.evict = 1'b1;
        if (old_row[victim].dirty) begin
          c.wb_alloc = 1'b1;
          c.wb = WB_IDX_W'(wb_pick);
          c.wb_kind = WB_VICTIM;
          c.wb_line = {old_row[victim].tag, SET_W'(set)};
          c.bank_rd_wb = 1'b1;
        end
      end
      delta = 3 - ((tier_of(old_row[victim]) == 0) ? 3 : int'(old_row[victim].rrpv));
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w] && w != victim && old_row[w].valid && !bad[w]) begin
          exp_row[w].rrpv = 2'((int'(old_row[w].rrpv) + delta > 3) ? 3 :
                               int'(old_row[w].rrpv) + delta);
        end
      end
      exp_row[victim] = '{
          tag: tag,
          valid: 1'b1,
          dirty: (r.op.op == OP_WRITE_FULL),
          pid: r.op.pid,
          rrpv: 2'd2,
          tag_bad: 1'b0
      };
    end

    exp_changed = 1'b0;
    for (int w = 0; w < WAYS; w++) if (exp_row[w] != old_row[w]) exp_changed = 1'b1;

    // parity injection lands on the first row write that hits or allocates
    if (inj_armed_cycle >= 0 && !inj_seen && cycle - 1 > inj_armed_cycle && exp_changed &&
        (c.hit || c.occ_inc)) begin
      exp_inj = 1'b1;
      exp_row[int'(c.way)].tag_bad = 1'b1;
    end
    exp_c = c;
  endtask

  // COMMIT CHECK
  task automatic check_field(input string name, input logic [63:0] got, input logic [63:0] want);
    if (got !== want)
      fail($sformatf("op %0d %s: got %0h, expected %0h", stage[4].id, name, got, want));
  endtask

  task automatic compare_commit();
    commit_t g;
    commit_t e;
    logic way_used;
    g = o_commit;
    e = exp_c;
    check_field("valid", 64'(g.valid), 64'(1));
    check_field("ret", 64'(g.ret), 64'(e.ret));
    if (g.ret !== e.ret) begin
      fail($sformatf(
           "op %0d returned with reason %0d, par_repair %0b, expected reason %0d",
           stage[4].id,
           g.reason,
           g.par_repair,
           e.reason
           ));
      for (int k = 1; k <= 3; k++) begin
        $display("INFO commit -%0d: valid %0b ret %0b trk_alloc %0b trk %0d op %0d", k,
                 prev[k].valid, prev[k].ret, prev[k].trk_alloc, prev[k].trk, prev[k].op.op);
      end
      $display("INFO search trk %0d, sealed4 %b free4 %b, issued %0d", stage[4].trk_idx,
               stage[4].trk_sealed4, stage[4].trk_free4, stage[4].issue_cycle);
    end
    check_field("op", 64'(g.op.line), 64'(e.op.line));
    check_field("par_repair", 64'(g.par_repair), 64'(e.par_repair));
    if (e.ret) begin
      check_field("reason", 64'(g.reason), 64'(e.reason));
      if (e.par_repair) begin
        check_field("set", 64'(g.set), 64'(e.set));
        check_field("way", 64'(g.way), 64'(e.way));
        check_field("occ_dec", 64'(g.occ_dec), 64'(e.occ_dec));
        if (e.occ_dec) check_field("occ_dec_pid", 64'(g.occ_dec_pid), 64'(e.occ_dec_pid));
        check_field("evict", 64'(g.evict), 64'(e.evict));
      end
      return;
    end
    way_used = e.hit || e.trk_has_way || e.bank_rd_wb || e.bank_rd_rsp || e.bank_wr_full ||
        e.bank_wr_part || e.occ_inc || e.op.op inside {OP_CLEAN, OP_INVALIDATE, OP_FILL_ERR};
    check_field("set", 64'(g.set), 64'(e.set));
    if (way_used) check_field("way", 64'(g.way), 64'(e.way));
    check_field("hit", 64'(g.hit), 64'(e.hit));
    check_field("trk_alloc", 64'(g.trk_alloc), 64'(e.trk_alloc));
    check_field("trk_merge", 64'(g.trk_merge), 64'(e.trk_merge));
    if (e.trk_alloc || e.trk_merge || e.op.op == OP_FILL_ERR)
      check_field("trk", 64'(g.trk), 64'(e.trk));
    if (e.trk_alloc) begin
      check_field("trk_has_way", 64'(g.trk_has_way), 64'(e.trk_has_way));
      check_field("trk_wait_wb", 64'(g.trk_wait_wb), 64'(e.trk_wait_wb));
    end
    check_field("wb_alloc", 64'(g.wb_alloc), 64'(e.wb_alloc));
    if (e.wb_alloc) begin
      check_field("wb", 64'(g.wb), 64'(e.wb));
      check_field("wb_kind", 64'(g.wb_kind), 64'(e.wb_kind));
      check_field("wb_line", 64'(g.wb_line), 64'(e.wb_line));
    end
    check_field("wb_fwd", 64'(g.wb_fwd), 64'(e.wb_fwd));
    if (e.wb_fwd || e.trk_wait_wb) check_field("wb_ref", 64'(g.wb_ref), 64'(e.wb_ref));
    check_field("bank_rd_wb", 64'(g.bank_rd_wb), 64'(e.bank_rd_wb));
    check_field("bank_rd_rsp", 64'(g.bank_rd_rsp), 64'(e.bank_rd_rsp));
    check_field("bank_wr_full", 64'(g.bank_wr_full), 64'(e.bank_wr_full));
    check_field("bank_wr_part", 64'(g.bank_wr_part), 64'(e.bank_wr_part));
    check_field("store_from_slot", 64'(g.store_from_slot), 64'(e.store_from_slot));
    check_field("occ_inc", 64'(g.occ_inc), 64'(e.occ_inc));
    check_field("occ_dec", 64'(g.occ_dec), 64'(e.occ_dec));
    if (e.occ_dec) check_field("occ_dec_pid", 64'(g.occ_dec_pid), 64'(e.occ_dec_pid));
    check_field("complete", 64'(g.complete), 64'(e.complete));
    if (e.complete) check_field("status", 64'(g.status), 64'(e.status));
    check_field("llc_written", 64'(g.llc_written), 64'(e.llc_written));
    check_field("evict", 64'(g.evict), 64'(e.evict));
  endtask

  // UNIT MODEL UPDATES
  task automatic apply_commit(input commit_t c);
    int t;
    int e;
    if (c.valid && c.par_repair && c.occ_dec) occ[c.occ_dec_pid]--;
    if (!c.valid || c.ret) return;
    if (c.trk_alloc) begin
      t = int'(c.trk);
      if (trk_open[t]) fail($sformatf("tracker %0d allocated while open", t));
      trk_open[t] = 1'b1;
      trk_line[t] = c.op.line;
      trk_set[t] = int'(c.set);
      trk_way[t] = int'(c.way);
      trk_has_way[t] = c.trk_has_way;
      trk_readers[t] = 1;
      trk_sealed_m[t] = 1'b0;
      trk_pid[t] = c.op.pid;
      trk_seal_at[t] = cycle + seal_min + $urandom_range(seal_span);
      trk_close_at[t] = trk_seal_at[t] + 1 + $urandom_range(4);
      trk_fill_err[t] = c.trk_has_way && ($urandom_range(99) < fill_err_percent);
      trk_err_sent[t] = 1'b0;
      for (int u = 0; u < TRACKERS; u++) begin
        if (u != t && trk_open[u] && c.trk_has_way && trk_has_way[u] &&
            trk_set[u] == int'(c.set) && trk_way[u] == int'(c.way)) begin
          fail($sformatf("trackers %0d and %0d hold set %0d way %0d", u, t, c.set, c.way));
        end
      end
    end
    if (c.trk_merge) begin
      t = int'(c.trk);
      if (!trk_open[t] || trk_sealed_m[t] || trk_readers[t] >= MAX_READERS) begin
        fail($sformatf("merge into tracker %0d that cannot take it", t));
      end
      trk_readers[t]++;
    end
    if (c.op.op == OP_FILL_ERR) begin
      trk_open[int'(c.op.trk)] = 1'b0;
    end
    if (c.wb_alloc) begin
      e = int'(c.wb);
      if (wb_open[e]) fail($sformatf("write-back entry %0d allocated while open", e));
      wb_open[e] = 1'b1;
      wb_line_m[e] = c.wb_line;
      wb_partial_m[e] = (c.wb_kind == WB_AROUND);
      wb_b_done[e] = 1'b0;
      wb_b_at[e] = cycle + b_min + $urandom_range(b_span);
      wb_fwds[e] = 0;
    end
    if (c.wb_fwd) begin
      e = int'(c.wb_ref);
      if (!wb_open[e]) fail($sformatf("forward from free write-back entry %0d", e));
      wb_fwds[e]++;
    end
    bank_free[c.set[1:0]] -= bank_cmds(c);
    if (bank_free[c.set[1:0]] < 0) fail($sformatf("data bank %0d queue overrun", c.set[1:0]));
    if (c.occ_inc) occ[c.op.pid]++;
    if (c.occ_dec) occ[c.occ_dec_pid]--;
  endtask

  task automatic unit_events();
    pipe_op_t op;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open[t] && !trk_hold && !trk_pinned[t]) begin
        if (!trk_sealed_m[t] && cycle >= trk_seal_at[t]) trk_sealed_m[t] = 1'b1;
        if (trk_sealed_m[t] && trk_fill_err[t] && !trk_err_sent[t]) begin
          op = '0;
          op.cls = CLS_IN;
          op.op = OP_FILL_ERR;
          op.line = trk_line[t];
          op.pid = trk_pid[t];
          op.way = WAY_IDX_W'(trk_way[t]);
          op.trk = TRK_IDX_W'(t);
          pend_in.push_back('{id: next_id, op: op, not_before: cycle});
          next_id++;
          trk_err_sent[t] = 1'b1;
        end else if (trk_sealed_m[t] && !trk_fill_err[t] && cycle >= trk_close_at[t]) begin
          trk_open[t] = 1'b0;
        end
      end
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_open[e] && !wb_pinned[e]) begin
        if (!wb_b_done[e] && cycle >= wb_b_at[e]) wb_b_done[e] = 1'b1;
        if (wb_fwds[e] > 0 && $urandom_range(3) == 0) wb_fwds[e]--;
        if (wb_b_done[e] && wb_fwds[e] == 0) wb_open[e] = 1'b0;
      end
    end
    for (int b = 0; b < DATA_BANKS; b++) begin
      if (bank_free[b] < BANK_Q_DEPTH && $urandom_range(99) < bank_drain_percent) bank_free[b]++;
    end
  endtask

  function automatic search_t search(input logic [LINE_W-1:0] line, input int set);
    search_t s;
    s = '{default: '0};
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open[t]) begin
        if (trk_line[t] == line) begin
          s.trk_hit = 1'b1;
          s.trk_idx = TRK_IDX_W'(t);
          s.trk_mergeable = !trk_sealed_m[t] && trk_readers[t] < MAX_READERS;
        end
        if (trk_has_way[t] && trk_set[t] == set) s.held[trk_way[t]] = 1'b1;
      end
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_open[e] && wb_line_m[e] == line) begin
        s.wb_hit = 1'b1;
        s.wb_idx = WB_IDX_W'(e);
        s.wb_partial = wb_partial_m[e];
        s.wb_fwd_ok = !wb_partial_m[e] && !wb_b_done[e];
      end
    end
    return s;
  endfunction

  function automatic logic [TRACKERS-1:0] trk_free_vector();
    logic [TRACKERS-1:0] v;
    for (int t = 0; t < TRACKERS; t++) v[t] = !trk_open[t];
    return v;
  endfunction

  function automatic logic [TRACKERS-1:0] trk_sealed_vector();
    logic [TRACKERS-1:0] v;
    for (int t = 0; t < TRACKERS; t++) v[t] = trk_open[t] && trk_sealed_m[t];
    return v;
  endfunction

  function automatic logic [WB_ENTRIES-1:0] wb_free_vector();
    logic [WB_ENTRIES-1:0] v;
    for (int e = 0; e < WB_ENTRIES; e++) v[e] = !wb_open[e];
    return v;
  endfunction

  // ISSUE CHOICE
  function automatic logic line_in_flight(input logic [LINE_W-1:0] line);
    for (int k = 1; k <= 4; k++) if (stage[k].valid && stage[k].op.line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int data_bank_inflight(input int bank);
    int count = 0;
    for (int k = 1; k <= 4; k++) begin
      if (stage[k].valid && set_of(stage[k].op.line) % DATA_BANKS == bank) count++;
    end
    return count;
  endfunction

  function automatic logic eligible(input pend_t p);
    int set;
    int tag_bank;
    set = set_of(p.op.line);
    tag_bank = int'(tag_bank_of(SET_IDX_W'(set), SET_W));
    if (p.not_before > cycle) return 1'b0;
    if (line_in_flight(p.op.line)) return 1'b0;
    if (o_tag_bank_stall[tag_bank]) return 1'b0;
    if (data_bank_rule && bank_free[set%DATA_BANKS] - 2 * data_bank_inflight(
            set % DATA_BANKS
        ) < 2) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int choose_issue();
    int first = -1;
    int limit;
    limit = (pend.size() < ISSUE_WINDOW) ? pend.size() : ISSUE_WINDOW;
    for (int i = 0; i < limit; i++) begin
      if (eligible(pend[i])) begin
        if (!o_tag_bank_busy[tag_bank_of(SET_IDX_W'(set_of(pend[i].op.line)), SET_W)]) return i;
        if (first < 0) first = i;
      end
    end
    return first;
  endfunction

  // ONE CYCLE
  // Tests ask for cycles through step(), and one process runs the model for each. Verilator
  // inlines every timed task at each call, so calling the model body directly from the tests
  // multiplied the generated code by the number of call sites.
  int   steps_owed = 0;
  event step_done;

  always @(negedge i_clk) begin
    if (steps_owed > 0) begin
      step_body();
      steps_owed--;
      ->step_done;
    end
  end

  task automatic step();
    steps_owed++;
    @(step_done);
  endtask

  function automatic resv_hold_t issue_resv_of(input int id);
    resv_hold_t resv;
    resv.trk = trk_holders.exists(id);
    resv.wb  = wb_holders.exists(id);
    return resv;
  endfunction

  // Older holders of the operation in P3 as they stand in this cycle, the operation in P4 apart
  function automatic resv_rank_t p3_rank_of(input int id, input logic p4_valid, input int p4_id);
    resv_rank_t rank;
    rank = '0;
    foreach (trk_holders[h]) if (h < id && !(p4_valid && h == p4_id)) rank.trk++;
    foreach (wb_holders[h]) if (h < id && !(p4_valid && h == p4_id)) rank.wb++;
    rank.trk_p4 = p4_valid && (p4_id < id) && trk_holders.exists(p4_id);
    rank.wb_p4  = p4_valid && (p4_id < id) && wb_holders.exists(p4_id);
    return rank;
  endfunction

  task automatic step_body();
    int pick;
    pend_t p;
    logic from_in;
    cycle++;
    if (o_tag_bank_stall != '0) stall_cycles++;
    if (o_tag_bank_busy != '0) busy_cycles++;
    unit_events();

    for (int k = 4; k > 0; k--) stage[k] = stage[k-1];
    stage[0] = '{valid: 1'b0, op: '0, entry: '0, default: '0};

    // search answer and stash query for P2
    i_lk_trk_hit = search_next.trk_hit;
    i_lk_trk_idx = search_next.trk_idx;
    i_lk_trk_mergeable = search_next.trk_mergeable;
    i_lk_wb_hit = search_next.wb_hit;
    i_lk_wb_idx = search_next.wb_idx;
    i_lk_wb_fwd_ok = search_next.wb_fwd_ok;
    i_lk_held_ways = search_next.held;
    i_stash_over_quota = flag_at_max[o_stash_pid];
    i_resv_trk_count = RESV_CNT_W'(trk_holders.num());
    i_resv_wb_count = RESV_CNT_W'(wb_holders.num());
    i_part_over_max = flag_over_max;
    i_part_above_min = flag_above_min;
    i_part_at_max = flag_at_max;
    if (stage[2].valid) begin
      stage[2].trk_hit = search_next.trk_hit;
      stage[2].trk_idx = search_next.trk_idx;
      stage[2].trk_mergeable = search_next.trk_mergeable;
      stage[2].wb_hit = search_next.wb_hit;
      stage[2].wb_idx = search_next.wb_idx;
      stage[2].wb_fwd_ok = search_next.wb_fwd_ok;
      stage[2].wb_partial = search_next.wb_partial;
      stage[2].held = search_next.held;
      stage[2].over_quota = i_stash_over_quota;
    end

    // state vectors
    i_trk_free = trk_free_vector();
    i_trk_sealed = trk_sealed_vector();
    i_wb_free = wb_free_vector();
    for (int b = 0; b < DATA_BANKS; b++) i_bank_q_free[b] = BANK_Q_CNT_W'(bank_free[b]);
    if (stage[3].valid) begin
      stage[3].trk_free3 = i_trk_free;
      stage[3].trk_sealed3 = i_trk_sealed;
      stage[3].wb_free3 = i_wb_free;
      stage[3].bank_free3 = bank_free[set_of(stage[3].op.line)%DATA_BANKS];
      stage[3].trk_count3 = int'(i_resv_trk_count);
      stage[3].wb_count3 = int'(i_resv_wb_count);
    end
    i_p3_rank = stage[3].valid ? p3_rank_of(stage[3].id, stage[4].valid, stage[4].id) : '0;
    stage[3].rank3 = i_p3_rank;
    if (stage[2].valid) begin
      stage[2].trk_free2 = i_trk_free;
      stage[2].wb_free2  = i_wb_free;
    end
    if (stage[4].valid) begin
      stage[4].trk_free4 = i_trk_free;
      stage[4].trk_sealed4 = i_trk_sealed;
      stage[4].wb_free4 = i_wb_free;
    end
    i_inj_parity = (inj_armed_cycle >= 0) && !inj_seen;

    // issue
    i_issue_valid = 1'b0;
    i_issue_op = '0;
    i_issue_resv = '0;
    pick = -1;
    from_in = 1'b0;
    if (o_init_done) begin
      for (int i = 0; i < pend_in.size() && pick < 0; i++) begin
        if (eligible(pend_in[i])) begin
          pick = i;
          from_in = 1'b1;
        end
      end
      if (pick < 0) pick = choose_issue();
    end
    if (pick >= 0) begin
      if (from_in) begin
        p = pend_in[pick];
        pend_in.delete(pick);
      end else begin
        p = pend[pick];
        pend.delete(pick);
      end
      i_issue_valid = 1'b1;
      i_issue_op = p.op;
      i_issue_resv = issue_resv_of(p.id);
      stage[0].valid = 1'b1;
      stage[0].id = p.id;
      stage[0].op = p.op;
      stage[0].entry = part_table[p.op.pid];
      stage[0].issue_cycle = cycle;
      stage[0].resv = i_issue_resv;
      if (!issue_cycle_of.exists(p.id)) issue_cycle_of[p.id] = cycle;
      issues++;
    end
    i_part_entry = part_table[i_issue_op.pid];

    // answer the search launched by the operation in P1
    search_next  = search(o_lk_line, int'(o_lk_set));
    if (o_lk_valid !== stage[1].valid) fail("search valid does not follow P1");
    if (stage[1].valid && o_lk_line !== stage[1].op.line) fail("search line does not follow P1");

    #1;
    if (i_issue_valid && o_part_pid !== i_issue_op.pid) fail("partition query does not follow P0");
    handle_commit();
  endtask

  task automatic handle_commit();
    commit_t c;
    c = o_commit;
    if (stage[4].valid) begin
      if (!c.valid) fail($sformatf("op %0d did not commit", stage[4].id));
      model_decide(stage[4]);
      compare_commit();
      if (o_par_err !== exp_par_err) fail($sformatf("op %0d par_err %0b", stage[4].id, o_par_err));
      if (exp_par_err) begin
        if (int'(o_par_err_way) != exp_par_way || o_par_err_set != c.set) fail("par_err location");
        if (o_par_lost_dirty !== exp_par_lost) fail("par_lost_dirty");
        par_errs_seen++;
      end
      if (o_par_inexact !== 1'b0) fail("par_inexact without a state parity error");
      if (o_inj_parity_done !== exp_inj)
        fail($sformatf("op %0d injection %0b", stage[4].id, o_inj_parity_done));
      if (exp_inj) inj_seen = 1'b1;
      if (!exp_c.ret || exp_c.par_repair) begin
        for (int w = 0; w < WAYS; w++) model_row[set_of(stage[4].op.line)][w] = exp_row[w];
      end
      apply_commit(c);
      result_of[stage[4].id] = c;
      if (c.ret) begin
        returns++;
        if (requeue_returns) begin
          if (c.op.cls == CLS_IN)
            pend_in.push_back('{id: stage[4].id, op: c.op, not_before: cycle + 1});
          else pend.push_back('{id: stage[4].id, op: c.op, not_before: cycle + 1});
        end
        if (resv_emulation) begin
          if (c.reason == RET_TRK_FULL) trk_holders[stage[4].id] = 1'b1;
          if (c.reason == RET_WB_FULL) wb_holders[stage[4].id] = 1'b1;
        end
      end else begin
        commits_live++;
        if (trk_holders.exists(stage[4].id)) trk_holders.delete(stage[4].id);
        if (wb_holders.exists(stage[4].id)) wb_holders.delete(stage[4].id);
        if (c.op.cls != CLS_IN && c.op.cls != CLS_MT) slot_used[c.op.cls][c.op.slot] = 1'b0;
      end
    end else if (c.valid) begin
      fail("commit without an operation in P4");
    end
    prev[3] = prev[2];
    prev[2] = prev[1];
    prev[1] = stage[4].valid ? c : '0;
  endtask

  // TEST SUPPORT
  task automatic reset_all();
    i_rst_n = 1'b0;
    i_issue_valid = 1'b0;
    i_issue_op = '0;
    trk_holders.delete();
    wb_holders.delete();
    i_issue_resv = '0;
    i_p3_rank = '0;
    i_resv_trk_count = '0;
    i_resv_wb_count = '0;
    i_inj_parity = 1'b0;
    pend.delete();
    pend_in.delete();
    for (int k = 0; k < 5; k++) begin
      stage[k] = '{valid: 1'b0, op: '0, entry: '0, default: '0};
    end
    for (int k = 1; k <= 3; k++) prev[k] = '0;
    search_next = '{default: '0};
    for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) model_row[s][w] = WAY_INVALID;
    for (int p = 0; p < PARTS; p++) begin
      occ[p] = 0;
      part_table[p] = PART_ENTRY_RESET;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_open[t] = 1'b0;
      trk_pinned[t] = 1'b0;
      trk_sealed_m[t] = 1'b0;
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      wb_open[e]   = 1'b0;
      wb_pinned[e] = 1'b0;
      wb_fwds[e]   = 0;
    end
    for (int b = 0; b < DATA_BANKS; b++) bank_free[b] = BANK_Q_DEPTH;
    for (int c = 0; c < 5; c++) slot_used[c] = '0;
    flag_over_max = '0;
    flag_above_min = '0;
    flag_at_max = '0;
    trk_hold = 1'b0;
    seal_min = 6;
    seal_span = 20;
    b_min = 6;
    b_span = 20;
    fill_err_percent = 0;
    bank_drain_percent = 40;
    requeue_returns = 1'b1;
    resv_emulation = 1'b1;
    data_bank_rule = 1'b1;
    inj_armed_cycle = -1;
    inj_seen = 1'b0;
    i_maint_lo = '0;
    i_maint_hi = '1;
    repeat (3) step();
    i_rst_n = 1'b1;
  endtask

  task automatic wait_init(output logic ok);
    int limit;
    limit = SETS / TAG_BANKS + 8;
    ok = 1'b0;
    for (int i = 0; i < limit; i++) begin
      step();
      if (o_init_done) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  function automatic int free_slot(input cls_e cls);
    for (int s = 0; s < 16; s++) if (!slot_used[cls][s]) return s;
    return 0;
  endfunction

  function automatic pipe_op_t make_op(input op_e kind, input int tag, input int set,
                                       input int pid);
    pipe_op_t op;
    op = '0;
    op.op = kind;
    op.cls = (kind == OP_READ) ? CLS_RD : (kind inside {OP_CLEAN, OP_INVALIDATE}) ? CLS_MT : CLS_WB;
    op.line = make_line(tag, set);
    op.pid = PID_W'(pid);
    op.src = SRC_W'($urandom);
    op.rtag = RTAG_W'($urandom);
    return op;
  endfunction

  function automatic int push_op(input pipe_op_t op, input int not_before);
    pipe_op_t o;
    o = op;
    if (o.cls inside {CLS_RD, CLS_WB, CLS_ST}) begin
      o.slot = SLOT_W'(free_slot(o.cls));
      slot_used[o.cls][o.slot] = 1'b1;
    end
    pend.push_back('{id: next_id, op: o, not_before: not_before});
    next_id++;
    return next_id - 1;
  endfunction

  function automatic logic pipe_empty();
    for (int k = 0; k < 5; k++) if (stage[k].valid) return 1'b0;
    return pend.size() == 0 && pend_in.size() == 0;
  endfunction

  task automatic drain(input int limit);
    for (int i = 0; i < limit && !pipe_empty(); i++) step();
    if (!pipe_empty()) fail($sformatf("%0d operations still pending", pend.size()));
  endtask

  task automatic settle();
    trk_hold = 1'b0;
    for (int t = 0; t < TRACKERS; t++) trk_pinned[t] = 1'b0;
    for (int e = 0; e < WB_ENTRIES; e++) wb_pinned[e] = 1'b0;
    drain(200000);
    for (int i = 0; i < 200; i++) step();
  endtask

  // QUIESCENT CHECK OF THE TAG RAMS AND THE OCCUPANCY
  function automatic logic [ENTRY_W-1:0] encode(input way_t way);
    logic tag_parity;
    logic state_parity;
    tag_parity   = (^way.tag) ^ way.tag_bad;
    state_parity = ^{way.valid, way.dirty, way.pid, way.rrpv};
    return {way.tag, way.valid, way.dirty, way.pid, way.rrpv, tag_parity, state_parity};
  endfunction

  logic [WAYS*ENTRY_W-1:0] ram_row;

  task automatic read_ram(input int bank, input int row);
    case (bank)
      0: ram_row = u_tagpipe.g_bank[0].u_ram.mem[row];
      1: ram_row = u_tagpipe.g_bank[1].u_ram.mem[row];
      2: ram_row = u_tagpipe.g_bank[2].u_ram.mem[row];
      default: ram_row = u_tagpipe.g_bank[3].u_ram.mem[row];
    endcase
  endtask

  task automatic check_arrays();
    int count[PARTS];
    int bank;
    if (o_tag_bank_busy != '0) fail("row write buffers not empty at a quiescent point");
    for (int p = 0; p < PARTS; p++) count[p] = 0;
    for (int s = 0; s < SETS; s++) begin
      bank = int'(tag_bank_of(SET_IDX_W'(s), SET_W));
      read_ram(bank, s / TAG_BANKS);
      for (int w = 0; w < WAYS; w++) begin
        if (ram_row[w*ENTRY_W+:ENTRY_W] !== encode(model_row[s][w])) begin
          fail($sformatf(
               "set %0d way %0d holds %h, expected %h",
               s,
               w,
               ram_row[w*ENTRY_W+:ENTRY_W],
               encode(
                   model_row[s][w]
               )
               ));
        end
        if (model_row[s][w].valid && !model_row[s][w].tag_bad) count[model_row[s][w].pid]++;
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      if (count[p] != occ[p])
        fail($sformatf("partition %0d holds %0d lines, counter %0d", p, count[p], occ[p]));
    end
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
      failed++;
    end
    errors = 0;
  endtask

  task automatic start_test();
    logic ok;
    errors = 0;
    reset_all();
    wait_init(ok);
    if (!ok) fail("init walk did not finish");
  endtask

  // Fill one set with read misses and let their trackers close.
  task automatic fill_set(input int set, input int first_tag, input op_e kind);
    int id;
    for (int w = 0; w < WAYS; w++) id = push_op(make_op(kind, first_tag + w, set, 1), cycle);
    drain(2000);
    for (int i = 0; i < 60; i++) step();
  endtask

  // TESTS
  task automatic test_init();
    start_test();
    for (int i = 0; i < 8; i++) step();
    check_arrays();
    finish_test("init_walk");
  endtask

  // Same-set pairs at distances 1 to 5.
  task automatic test_distance();
    int set;
    int id_a;
    int id_b;
    int distance;
    int way_a;
    pipe_op_t a;
    pipe_op_t b;
    string pair;
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (distance = 1; distance <= 5; distance++) begin
        start_test();
        set = 3 % SETS;
        fill_set(set, 16, OP_READ);
        // dirty every line so that a wrong victim loses a write-back
        for (int w = 0; w < WAYS; w++) begin
          id_a = push_op(make_op(OP_WRITE_FULL, 16 + w, set, 1), cycle);
          drain(200);
        end
        trk_hold = 1'b1;
        case (pattern)
          0: begin
            // write hit on the coming victim, then a miss
            way_a = 0;
            for (int w = 0; w < WAYS; w++) begin
              if (score_of(model_row[set][w]) > score_of(model_row[set][way_a])) way_a = w;
            end
            a = make_op(OP_WRITE_FULL, int'(model_row[set][way_a].tag), set, 1);
            b = make_op(OP_READ, 200, set, 1);
          end
          1: begin
            a = make_op(OP_READ, 200, set, 1);
            b = make_op(OP_READ, 201, set, 1);
          end
          default: begin
            // miss, then a read of the line that the miss evicts
            way_a = 0;
            for (int w = 0; w < WAYS; w++) begin
              if (score_of(model_row[set][w]) > score_of(model_row[set][way_a])) way_a = w;
            end
            a = make_op(OP_READ, 200, set, 1);
            b = make_op(OP_READ, int'(model_row[set][way_a].tag), set, 1);
          end
        endcase
        id_a = push_op(a, cycle + 2);
        id_b = push_op(b, cycle + 2 + distance);
        drain(200);
        if (issue_cycle_of[id_b] - issue_cycle_of[id_a] != distance) begin
          fail($sformatf("pair issued %0d cycles apart", issue_cycle_of[id_b] - issue_cycle_of[id_a]
               ));
        end
        if (pattern == 1 && !result_of[id_a].ret && !result_of[id_b].ret &&
            result_of[id_a].way == result_of[id_b].way) begin
          fail("two misses took one way");
        end
        if (pattern == 2 && result_of[id_b].hit) fail("read hit a line evicted ahead of it");
        settle();
        check_arrays();
        case (pattern)
          0: pair = "write_hit_miss";
          1: pair = "miss_miss";
          default: pair = "miss_hit";
        endcase
        finish_test($sformatf("distance_%s_%0d", pair, distance));
      end
    end
  endtask

  // The operation ahead takes the last write-back entry or tracker.
  task automatic test_reservation();
    int set;
    int other;
    int id_a;
    int id_b;
    int id_c;
    int keep;
    int hit_tag;
    for (int variant = 0; variant < 2; variant++) begin
      start_test();
      set   = 5 % SETS;
      other = 6 % SETS;
      fill_set(set, 32, OP_WRITE_FULL);
      trk_hold = 1'b1;
      if (variant == 0) begin
        for (int e = 1; e < WB_ENTRIES; e++) begin
          wb_open[e] = 1'b1;
          wb_pinned[e] = 1'b1;
          wb_line_m[e] = make_line(900 + e, other);
          wb_partial_m[e] = 1'b0;
          wb_b_done[e] = 1'b0;
        end
      end else begin
        for (int t = 1; t < TRACKERS; t++) begin
          trk_open[t] = 1'b1;
          trk_pinned[t] = 1'b1;
          trk_line[t] = make_line(900 + t, other);
          trk_has_way[t] = 1'b0;
          trk_readers[t] = 1;
          trk_sealed_m[t] = 1'b0;
        end
      end
      requeue_returns = 1'b0;
      // the hit behind the miss reads the line that the miss would evict
      keep = 0;
      for (int w = 0; w < WAYS; w++) begin
        if (score_of(model_row[set][w]) > score_of(model_row[set][keep])) keep = w;
      end
      hit_tag = int'(model_row[set][keep].tag);
      id_a = push_op(make_op((variant == 0) ? OP_WRITE_PART : OP_READ, 700, other, 2), cycle + 2);
      id_b = push_op(make_op(OP_READ, 701, set, 1), cycle + 3);
      id_c = push_op(make_op(OP_READ, hit_tag, set, 1), cycle + 4);
      drain(200);
      if (!result_of[id_b].ret ||
          result_of[id_b].reason != ((variant == 0) ? RET_WB_FULL : RET_TRK_FULL)) begin
        fail("miss behind the last resource was not returned");
      end
      if (!result_of[id_c].hit) fail("hit behind the returned miss did not hit");
      settle();
      check_arrays();
      finish_test((variant == 0) ? "reservation_wb" : "reservation_trk");
    end
  endtask

  // Every way of a set held by a tracker.
  task automatic test_set_full();
    int set;
    int id;
    int id_r;
    int id_w;
    int id_m;
    pipe_op_t op;
    start_test();
    set = 7 % SETS;
    trk_hold = 1'b1;
    requeue_returns = 1'b0;
    for (int w = 0; w < WAYS; w++) id = push_op(make_op(OP_READ, 40 + w, set, 1), cycle);
    drain(200);
    id_r = push_op(make_op(OP_READ, 99, set, 1), cycle);
    id_w = push_op(make_op(OP_WRITE_FULL, 98, set, 1), cycle);
    op = make_op(OP_INVALIDATE, 0, set, 1);
    op.way = '0;
    id_m = push_op(op, cycle);
    drain(200);
    if (!(result_of[id_r].ret && result_of[id_r].reason == RET_SET_FULL)) fail("read not set full");
    if (!(result_of[id_w].ret && result_of[id_w].reason == RET_SET_FULL))
      fail("write not set full");
    if (!(result_of[id_m].ret && result_of[id_m].reason == RET_LINE_BUSY)) begin
      fail("maintenance on a held way was not returned");
    end
    settle();
    check_arrays();
    finish_test("set_full");
  endtask

  // Merges, the fifth reader and a tracker that seals under a merge.
  task automatic test_merge();
    int set;
    int id;
    int ids [6];
    int t;
    start_test();
    set = 9 % SETS;
    trk_hold = 1'b1;
    requeue_returns = 1'b0;
    id = push_op(make_op(OP_READ, 50, set, 1), cycle);
    drain(100);
    for (int i = 0; i < 5; i++) begin
      ids[i] = push_op(make_op(OP_READ, 50, set, 1), cycle);
      drain(100);
    end
    for (int i = 0; i < 3; i++) if (!result_of[ids[i]].trk_merge) fail("read did not merge");
    if (!(result_of[ids[3]].ret && result_of[ids[3]].reason == RET_LINE_BUSY)) begin
      fail("fifth reader was not returned busy");
    end
    // a second line, then seal its tracker while a merge is in P4
    id = push_op(make_op(OP_READ, 51, set, 1), cycle);
    drain(100);
    t = int'(result_of[id].trk);
    ids[5] = push_op(make_op(OP_READ, 51, set, 1), cycle + 1);
    for (int i = 0; i < 20; i++) begin
      step();
      if (stage[3].valid && stage[3].id == ids[5]) trk_sealed_m[t] = 1'b1;
    end
    if (!(result_of[ids[5]].ret && result_of[ids[5]].reason == RET_REPLAY)) begin
      fail("merge into a sealed tracker was not replayed");
    end
    settle();
    check_arrays();
    finish_test("merge_replay");
  endtask

  // Parity injection on a written way, then a read of it.
  task automatic test_parity();
    int set;
    int id;
    int id_r;
    start_test();
    set = 2 % SETS;
    fill_set(set, 60, OP_READ);
    id = push_op(make_op(OP_WRITE_FULL, 60, set, 3), cycle);
    drain(100);
    inj_armed_cycle = cycle;
    id = push_op(make_op(OP_WRITE_FULL, 61, set, 3), cycle);
    drain(100);
    if (!inj_seen) fail("parity injection was not applied");
    for (int i = 0; i < 10; i++) step();
    par_errs_seen = 0;
    id_r = push_op(make_op(OP_READ, 61, set, 3), cycle);
    drain(100);
    if (par_errs_seen != 1) fail("parity error not reported once");
    if (result_of[id_r].hit) fail("read hit a way with a parity error");
    settle();
    check_arrays();
    finish_test("parity");
  endtask

  // Way mask bits at or above WAYS, which only a reduced size can hold.
  task automatic test_mask_above_ways();
    logic     [MAX_WAYS-1:0] above;
    logic     [    WAYS-1:0] ways_seen;
    int                      id;
    int                      set;
    int                      empty_pids[3];
    pipe_op_t                op;
    commit_t                 c;
    start_test();
    above = ~MAX_WAYS'((1 << WAYS) - 1);
    empty_pids = '{1, 2, 5};
    part_table[1].mode = ENF_MASK;
    part_table[1].way_mask = above;
    part_table[2].mode = ENF_QUOTA;
    part_table[2].way_mask = above;
    part_table[5].mode = ENF_QUOTA;
    part_table[5].way_mask = above;
    flag_at_max[5] = 1'b1;
    part_table[3].mode = ENF_MASK;
    part_table[3].way_mask = above | MAX_WAYS'(2);
    part_table[4].mode = ENF_OFF;
    part_table[4].way_mask = above;

    // no way below WAYS: misses do not allocate and are never set full
    foreach (empty_pids[i]) begin
      set = (1 + i) % SETS;
      id  = push_op(make_op(OP_READ, 100, set, empty_pids[i]), cycle);
      drain(400);
      c = result_of[id];
      if (c.ret || !c.trk_alloc || c.trk_has_way || c.occ_inc) begin
        fail($sformatf("pid %0d: read miss allocated or was returned", empty_pids[i]));
      end
      id = push_op(make_op(OP_WRITE_FULL, 101, set, empty_pids[i]), cycle);
      drain(400);
      c = result_of[id];
      if (c.ret || !c.store_from_slot || c.wb_kind != WB_THROUGH || c.occ_inc) begin
        fail($sformatf("pid %0d: write miss allocated or was returned", empty_pids[i]));
      end
      op = make_op(OP_WRITE_FULL, 102, set, empty_pids[i]);
      op.cls = CLS_ST;
      op.stash = 1'b1;
      id = push_op(op, cycle);
      drain(400);
      c = result_of[id];
      if (c.ret || !c.store_from_slot || c.occ_inc) begin
        fail($sformatf("pid %0d: stash miss allocated or was returned", empty_pids[i]));
      end
    end

    // way 1 and the bits above: every allocation lands in way 1
    set = 4 % SETS;
    for (int i = 0; i < WAYS + 2; i++) begin
      id = push_op(make_op(OP_READ, 110 + i, set, 3), cycle);
      drain(400);
      c = result_of[id];
      if (c.ret || !c.occ_inc || int'(c.way) != 1) begin
        fail($sformatf("pid 3: miss %0d allocated way %0d, ret %0b", i, c.way, c.ret));
      end
    end

    // enforcement off ignores the mask
    set = 5 % SETS;
    ways_seen = '0;
    for (int i = 0; i < WAYS; i++) begin
      id = push_op(make_op(OP_READ, 130 + i, set, 4), cycle);
      drain(400);
      c = result_of[id];
      if (c.ret || !c.occ_inc) fail($sformatf("pid 4: miss %0d did not allocate", i));
      else ways_seen[c.way[$clog2(WAYS)-1:0]] = 1'b1;
    end
    if (ways_seen != '1) fail($sformatf("pid 4: misses filled ways %b", ways_seen));

    settle();
    check_arrays();
    finish_test("mask_above_ways");
  endtask

  // Random operations over few lines, with random tables and unit behaviour.
  task automatic test_random(input int ops, input int tags, input logic one_bank,
                             input string name);
    pipe_op_t op;
    op_e op_kind;
    int id;
    int set;
    int kind;
    int pids;
    start_test();
    fill_err_percent = 5;
    bank_drain_percent = 30;
    pids = 4;
    for (int p = 0; p < pids; p++) begin
      part_table[p].mode = enf_mode_e'($urandom_range(2));
      part_table[p].way_mask = MAX_WAYS'($urandom) | MAX_WAYS'(1 << $urandom_range(WAYS - 1));
      if ($urandom_range(5) == 0) part_table[p].way_mask = '0;
      part_table[p].no_alloc = ($urandom_range(5) == 0);
    end
    flag_over_max = PARTS'($urandom);
    flag_above_min = PARTS'($urandom);
    flag_at_max = PARTS'($urandom) | flag_over_max;
    i_maint_lo = make_line(0, 0);
    i_maint_hi = make_line(tags / 2, SETS - 1);
    for (int i = 0; i < ops; i++) begin
      while (pend.size() >= 24) step();
      kind = $urandom_range(99);
      if (kind < 45) op_kind = OP_READ;
      else if (kind < 70) op_kind = OP_WRITE_FULL;
      else if (kind < 85) op_kind = OP_WRITE_PART;
      else if (kind < 92) op_kind = OP_CLEAN;
      else op_kind = OP_INVALIDATE;
      set = $urandom_range(SETS - 1);
      while (one_bank && tag_bank_of(SET_IDX_W'(set), SET_W) != '0) set = $urandom_range(SETS - 1);
      op = make_op(op_kind, $urandom_range(tags - 1), set, $urandom_range(pids - 1));
      if (op.op inside {OP_WRITE_FULL, OP_WRITE_PART} && $urandom_range(2) == 0) begin
        op.cls   = CLS_ST;
        op.stash = ($urandom_range(3) != 0);
        op.hint  = op.stash && ($urandom_range(1) == 1);
      end
      if (op.op inside {OP_CLEAN, OP_INVALIDATE}) begin
        op.line[LINE_W-1:SET_W] = '0;
        op.way = WAY_IDX_W'($urandom_range(WAYS - 1));
        op.by_pid = ($urandom_range(1) == 1);
      end
      if (i == ops / 3) inj_armed_cycle = cycle;
      id = push_op(op, cycle);
      if ($urandom_range(9) == 0) step();
    end
    settle();
    check_arrays();
    $display("INFO %0d issued, %0d committed, %0d returned, %0d parity errors", issues,
             commits_live, returns, par_errs_seen);
    finish_test(name);
  endtask

  // Lookups per cycle for a stream of allocating read misses.
  task automatic test_perf(input int pattern, input string name);
    int  id;
    int  set;
    int  tag;
    int  start_cycle;
    int  start_issues;
    int  cycles;
    real rate;
    start_test();
    seal_min = 30;
    seal_span = 0;
    data_bank_rule = 1'b0;
    bank_drain_percent = 100;
    set = 0;
    tag = 1;
    start_cycle = 0;
    start_issues = 0;
    for (int i = 0; i < 6000; i++) begin
      while (pend.size() < ISSUE_WINDOW) begin
        case (pattern)
          0: set = $urandom_range(SETS - 1);
          1: set = (set + 1) % SETS;
          default: begin
            set = set + 4;
            if (set >= SETS) set = (set % 4 + 1) % 4;
          end
        endcase
        id = push_op(make_op(OP_READ, tag, set, 1), cycle);
        tag++;
      end
      step();
      if (i == 500) begin
        start_cycle  = cycle;
        start_issues = issues;
        stall_cycles = 0;
        busy_cycles  = 0;
      end
    end
    cycles = cycle - start_cycle;
    rate   = real'(issues - start_issues) / real'(cycles);
    $display("INFO %s: %0d lookups in %0d cycles, %0.3f per cycle, %0d returned", name,
             issues - start_issues, cycles, rate, returns);
    $display("INFO %s: a row write buffer was in use in %0d cycles, a bank stalled in %0d", name,
             busy_cycles, stall_cycles);
    if (rate < 0.99) fail($sformatf("%0.3f lookups per cycle", rate));
    if (returns != 0) fail("allocating misses were returned");
    settle();
    finish_test(name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    next_id = 0;
    issues = 0;
    commits_live = 0;
    returns = 0;
    par_errs_seen = 0;
    stall_cycles = 0;
    busy_cycles = 0;
    test_init();
    if (PERF) begin
      test_perf(0, "lookups_random");
      test_perf(1, "lookups_sequential");
      test_perf(2, "lookups_stride4");
      test_random(RANDOM_OPS, 64, 1'b0, "random_full_size");
      test_random(RANDOM_OPS / 4, 4, 1'b1, "random_one_tag_bank");
    end else begin
      test_distance();
      test_reservation();
      test_set_full();
      test_merge();
      test_parity();
      if (WAYS < MAX_WAYS) test_mask_above_ways();
      test_random(RANDOM_OPS, 8, 1'b0, "random_few_lines");
      test_random(RANDOM_OPS, 32, 1'b0, "random_more_lines");
      test_random(RANDOM_OPS / 2, 8, 1'b1, "random_one_tag_bank");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
