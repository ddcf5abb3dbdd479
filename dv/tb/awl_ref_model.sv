// Transaction-level model of the slice: line values in slice order, memory image and occupancy.
module awl_ref_model
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int TRACKERS = 64,
    parameter int WB_ENTRIES = 16
);

  // Records are passed whole and each check reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_W - SET_W;
  localparam int ENTRY_W = TAG_W + 11;
  localparam int ROW_W = WAYS * ENTRY_W;
  localparam int QUOTA_SLACK = 6;  // lines over the maximum allowed in quota mode
  // A table commit reaches the snapshot register one or two cycles after its APB access, and an
  // operation commits four cycles after its snapshot, so either entry is accepted for 8 cycles.
  localparam longint TABLE_WINDOW = 8;
  localparam longint FWD_WINDOW = 4;  // cycles from a B to the last commit that may still forward
  localparam longint RECENT_WINDOW = 64;  // bank writes that may still sit in a bank queue
  localparam int MAX_PRINT = 20;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;
  typedef logic [LINE_BYTES-1:0] mask_t;

  localparam mask_t WORD0_BYTES = mask_t'(8'hFF);

  // ERRORS
  int error_count;
  int check_errors[string];

  function automatic void fail(string check, string text);
    error_count++;
    if (!check_errors.exists(check)) check_errors[check] = 0;
    check_errors[check]++;
    if (check_errors[check] <= MAX_PRINT) $display("[%0t] CHECK %s: %s", $time, check, text);
    if (check_errors[check] == MAX_PRINT)
      $display("[%0t] CHECK %s: further errors not printed", $time, check);
  endfunction

  // LINE VALUES IN SLICE ORDER
  typedef enum logic [2:0] {
    LQ_WRITE,
    LQ_READ,
    LQ_WB,
    LQ_POISON,
    LQ_INEXACT
  } lq_kind_e;

  typedef struct {
    lq_kind_e kind;
    int       id;    // write or read sequence number, or write-back entry
  } lq_entry_t;

  data_t img[line_t];  // latest committed value
  mask_t dont_care[line_t];  // bytes whose value the model cannot know
  bit poisoned[line_t];
  mask_t last_be[line_t];
  lq_entry_t line_q[line_t][$];  // commit-order work waiting for write data
  bit work_lines[line_t];  // lines whose queue may advance
  data_t mem_img[line_t];

  // WRITE DATA
  typedef struct {
    data_t data;
    mask_t be;
    bit    full;
    bit    ready;
    bit    queued;
    line_t line;
  } wdata_t;

  wdata_t wdata[int];

  // READ SNAPSHOTS
  typedef struct {
    bit    resolved;
    data_t data;
    mask_t dont_care;
    bit    poison_ok;
    int    inst;  // tracker instance that answers the read, or -1
    bit    miss;  // no tag hit, as HIT_COUNT and MISS_COUNT count it
  } snap_t;

  snap_t snap[int];

  // WRITE-BACK EXPECTATIONS
  typedef struct {
    bit       valid;
    line_t    line;
    wb_kind_e kind;
    bit       resolved;
    data_t    data;
    mask_t    strb;
    mask_t    dont_care;
    longint   alloc_cycle;
    bit       aw_seen;
    bit       w_seen;
    bit       b_seen;
    longint   b_cycle;
    bit       late;
  } wbx_t;

  wbx_t wbx[WB_ENTRIES];

  // TRACKERS
  line_t trk_line[TRACKERS];
  bit trk_open[TRACKERS];  // allocated and not yet known to be closed
  bit trk_ar_pending[TRACKERS];
  int trk_inst[TRACKERS];
  int trk_readers[TRACKERS];
  int inst_next;
  bit inst_err[int];
  bit inst_has_way[int];
  int inst_trk[int];
  bit fill_err_due[int];

  // READ IDS
  localparam int READ_IDS = (TRACKERS < 16) ? TRACKERS : 16;
  localparam int READS_PER_ID = (TRACKERS + READ_IDS - 1) / READ_IDS;
  int next_read_id;  // ARID due on the next AR handshake
  int id_reads[1<<AXI_ID_W];  // reads of each ID from AR to the last R beat
  int ars_checked;
  int id_reads_peak;

  // CACHE CONTENTS
  line_t view_line[SETS][WAYS];
  bit view_valid[SETS][WAYS];
  bit view_dirty[SETS][WAYS];
  logic [PID_W-1:0] view_owner[SETS][WAYS];
  bit view_suspect[SETS][WAYS];  // row written while a tag parity error was armed
  longint view_time[SETS][WAYS];  // cycle of the last allocation into the way
  int occ[PARTS];

  // REGISTERS SEEN ON APB
  part_entry_t live[PARTS];
  part_entry_t prev[PARTS];
  longint table_changed[PARTS];
  logic [PID_W-1:0] part_sel;
  part_entry_t staged;
  logic misroute_en;
  logic misroute_en_prev;
  stash_mode_e stash_mode;
  stash_mode_e stash_mode_prev;
  stash_mode_e req_mode;  // stash mode of the committing stash, taken when it was accepted
  stash_mode_e req_mode_alt;
  longint ctrl_changed;
  line_t maint_lo;
  line_t maint_hi;
  logic [ADDR_W-1:0] maint_lo_addr;
  logic [ADDR_W-1:0] maint_hi_addr;
  bit double_armed;
  bit parity_armed;

  // RECENT COMMITS
  typedef struct {
    line_t  line;
    int     set;
    int     way;
    bit     bank_write;
    longint cycle;
  } recent_t;

  recent_t recent[$];

  // HINTS
  int hint_credit[logic [CORE_W+LINE_W-1:0]];

  // HINT QUEUE
  // The ports do not show the cycle in which a hint joins the queue, only that it comes after the
  // stash's data is in the bank. The model takes each hint at the release of its stash's ST slot
  // and runs one queue for every delay from 0 to HINT_LAGS - 1 cycles between that release and
  // the queue's decision, the same delay for every hint. A delay is ruled out when the slice breaks
  // a rule of its queue, and the check fails only when no delay is left. In each queue the rules
  // of a cycle are applied before the head that leaves in it is taken off.
  localparam int HINT_ENTRIES = 32;
  localparam int HINT_LAGS = 4;
  typedef logic [CORE_W+LINE_W-1:0] hint_key_t;
  hint_key_t hint_pending[int];  // by ST header entry
  hint_key_t hint_released[$];  // released in the last HINT_LAGS cycles, oldest first
  longint hint_released_cycle[$];
  hint_key_t hint_lag_q[HINT_LAGS][$];
  longint hint_lag_drops[HINT_LAGS];
  int hint_lag_merges[HINT_LAGS];
  int hint_lag_edge_drops[HINT_LAGS];
  int hint_lag_edge_merges[HINT_LAGS];
  bit hint_lag_alive[HINT_LAGS];
  longint hint_lag_out_cycle[HINT_LAGS];  // cycle in which a delay was ruled out
  string hint_lag_error[HINT_LAGS];  // the rule it broke

  // Queue and counts of the shortest delay still possible, for tests and the summary
  int hint_lag;
  hint_key_t hint_q[$];
  longint hint_drops;
  int hint_merges;
  int hint_edge_drops;  // dropped in a cycle in which the head left
  int hint_edge_merges;  // merged into the head that left in the same cycle

  // VICTIM TIERS
  // The tier flags are registered from the counters, so a victim is accepted when it is in the
  // lowest tier for the occupancy of any of the last FLAG_WINDOW cycles.
  localparam int FLAG_WINDOW = 8;
  bit trk_way_valid[TRACKERS];
  int trk_set[TRACKERS];
  int trk_way[TRACKERS];
  longint trk_alloc_cycle[TRACKERS];
  longint trk_busy_last[TRACKERS];
  longint trk_free_last[TRACKERS];
  int occ_hist[FLAG_WINDOW+1][PARTS];  // occupancy at the start of each recent cycle, newest first
  int victim_checks;
  int victim_skips;
  int victim_tiers[5];  // checked victims by tier, and 4 for requesters at their maximum
  int victim_modes[3];  // checked victims by the requester's enforcement mode

  // MISSES WITHOUT ALLOCATION
  typedef enum int {
    BYPASS_POLICY,   // no-allocate partition
    BYPASS_MASK,     // empty mask
    BYPASS_QUOTA,    // quota requester at its maximum, no own line in the mask's ways of the set
    BYPASS_STASH,    // stash mode off, or stash at or over its maximum
    BYPASS_SKIPPED,  // table commit window, parity error, or own lines maybe held
    BYPASS_KINDS
  } bypass_e;
  int bypass_counts[BYPASS_KINDS];
  int bypass_modes[3];  // checked misses without allocation by the requester's enforcement mode

  longint now;
  int commits_seen;
  int write_backs_checked;
  int hints_checked;
  bit trace_on;
  line_t trace_line;

  // HELPERS
  function automatic int set_of(line_t line);
    return int'(line[SET_W-1:0]);
  endfunction

  function automatic data_t byte_mask(mask_t mask);
    data_t bits;
    for (int b = 0; b < LINE_BYTES; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  function automatic mask_t equal_bytes(data_t left, data_t right);
    mask_t equal;
    for (int b = 0; b < LINE_BYTES; b++) equal[b] = left[8*b+:8] === right[8*b+:8];
    return equal;
  endfunction

  function automatic int first_byte(mask_t mask);
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) return b;
    return -1;
  endfunction

  function automatic void tick(longint cycle);
    now = cycle;
    for (int k = FLAG_WINDOW; k > 0; k--) occ_hist[k] = occ_hist[k-1];
    for (int p = 0; p < PARTS; p++) occ_hist[0][p] = occ[p];
    while (recent.size() > 0 && recent[0].cycle + RECENT_WINDOW < now) void'(recent.pop_front());
  endfunction

  function automatic void seed(line_t line);
    if (img.exists(line)) return;
    if (!mem_img.exists(line)) mem_img[line] = u_mem.peek_line(line);
    img[line] = mem_img[line];
    dont_care[line] = '0;
    poisoned[line] = 1'b0;
    last_be[line] = '1;
  endfunction

  function automatic void init_line(line_t line, data_t data);
    mem_img[line] = data;
    img[line] = data;
    dont_care[line] = '0;
    poisoned[line] = 1'b0;
    last_be[line] = '1;
  endfunction

  function automatic bit table_window(int pid);
    return now - table_changed[pid] <= TABLE_WINDOW;
  endfunction

  function automatic bit ctrl_window();
    return now - ctrl_changed <= TABLE_WINDOW;
  endfunction

  function automatic void reset_state();
    img.delete();
    dont_care.delete();
    poisoned.delete();
    last_be.delete();
    line_q.delete();
    work_lines.delete();
    mem_img.delete();
    wdata.delete();
    snap.delete();
    inst_err.delete();
    inst_has_way.delete();
    inst_trk.delete();
    fill_err_due.delete();
    next_read_id = 0;
    foreach (id_reads[id]) id_reads[id] = 0;
    hint_credit.delete();
    hint_pending.delete();
    hint_released.delete();
    hint_released_cycle.delete();
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      hint_lag_q[lag].delete();
      hint_lag_drops[lag] = 0;
    end
    hint_q.delete();
    hint_drops = 0;
    recent.delete();
    for (int e = 0; e < WB_ENTRIES; e++) wbx[e] = '{kind: WB_VICTIM, default: '0};
    for (int t = 0; t < TRACKERS; t++) begin
      trk_line[t] = '0;
      trk_open[t] = 1'b0;
      trk_ar_pending[t] = 1'b0;
      trk_inst[t] = -1;
      trk_readers[t] = 0;
      trk_way_valid[t] = 1'b0;
      trk_set[t] = 0;
      trk_way[t] = 0;
      trk_alloc_cycle[t] = 0;
      trk_busy_last[t] = 0;
      trk_free_last[t] = 0;
    end
    for (int k = 0; k <= FLAG_WINDOW; k++) for (int p = 0; p < PARTS; p++) occ_hist[k][p] = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        view_line[s][w] = '0;
        view_valid[s][w] = 1'b0;
        view_dirty[s][w] = 1'b0;
        view_owner[s][w] = '0;
        view_suspect[s][w] = 1'b0;
        view_time[s][w] = 0;
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      occ[p] = 0;
      live[p] = PART_ENTRY_RESET;
      prev[p] = PART_ENTRY_RESET;
      table_changed[p] = -1000;
    end
    part_sel = '0;
    staged = PART_ENTRY_RESET;
    misroute_en = 1'b1;
    misroute_en_prev = 1'b1;
    stash_mode = STASH_HINT;
    stash_mode_prev = STASH_HINT;
    ctrl_changed = -1000;
    maint_lo_addr = '0;
    maint_hi_addr = '0;
    maint_lo = '0;
    maint_hi = '0;
    double_armed = 1'b0;
    parity_armed = 1'b0;
  endfunction

  initial begin
    now = 0;
    error_count = 0;
    commits_seen = 0;
    write_backs_checked = 0;
    hints_checked = 0;
    ars_checked = 0;
    id_reads_peak = 0;
    hint_lag = 0;
    hint_merges = 0;
    hint_edge_drops = 0;
    hint_edge_merges = 0;
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      hint_lag_alive[lag] = 1'b1;
      hint_lag_out_cycle[lag] = 0;
      hint_lag_error[lag] = "";
      hint_lag_merges[lag] = 0;
      hint_lag_edge_drops[lag] = 0;
      hint_lag_edge_merges[lag] = 0;
    end
    victim_checks = 0;
    victim_skips = 0;
    victim_tiers = '{0, 0, 0, 0, 0};
    victim_modes = '{0, 0, 0};
    bypass_counts = '{default: 0};
    bypass_modes = '{0, 0, 0};
    trace_on = $value$plusargs("CHK_TRACE=%h", trace_line);
    inst_next = 0;
    reset_state();
  end

  // LINE QUEUE
  function automatic void push(line_t line, lq_kind_e kind, int id);
    lq_entry_t entry;
    entry.kind = kind;
    entry.id   = id;
    line_q[line].push_back(entry);
    work_lines[line] = 1'b1;
  endfunction

  // Advances every line queue that has work, once per cycle after the commit.
  function automatic void settle();
    line_t ready_lines[$];
    foreach (work_lines[l]) ready_lines.push_back(l);
    work_lines.delete();
    foreach (ready_lines[i]) begin
      seed(ready_lines[i]);
      drain(ready_lines[i]);
    end
  endfunction

  function automatic void drain(line_t line);
    lq_entry_t entry;
    if (!line_q.exists(line)) return;
    while (line_q[line].size() > 0) begin
      entry = line_q[line][0];
      if (trace_on && line == trace_line)
        $display(
            "[%0t] TRACE %h %s %0d ready %0b image %h",
            $time,
            line,
            entry.kind.name(),
            entry.id,
            entry.kind == LQ_WRITE && wdata[entry.id].ready,
            img[line]
        );
      case (entry.kind)
        LQ_WRITE: begin
          if (!wdata[entry.id].ready) break;
          if (wdata[entry.id].full) begin
            img[line] = wdata[entry.id].data;
            dont_care[line] = '0;
            poisoned[line] = 1'b0;
            last_be[line] = '1;
          end else begin
            img[line] = (img[line] & ~byte_mask(wdata[entry.id].be)) |
                (wdata[entry.id].data & byte_mask(wdata[entry.id].be));
            last_be[line] = wdata[entry.id].be;
          end
          wdata.delete(entry.id);
        end
        LQ_READ: begin
          snap[entry.id].resolved = 1'b1;
          snap[entry.id].data = img[line];
          snap[entry.id].dont_care = dont_care[line];
          snap[entry.id].poison_ok = poisoned[line];
        end
        LQ_WB: begin
          wbx[entry.id].resolved = 1'b1;
          wbx[entry.id].data = img[line];
          wbx[entry.id].dont_care = dont_care[line];
          wbx[entry.id].strb = (wbx[entry.id].kind == WB_AROUND) ? last_be[line] : '1;
        end
        LQ_POISON: begin
          poisoned[line] = 1'b1;
          dont_care[line] |= WORD0_BYTES;
        end
        LQ_INEXACT: dont_care[line] = '1;
        default: ;
      endcase
      void'(line_q[line].pop_front());
    end
    if (line_q[line].size() == 0) line_q.delete(line);
  endfunction

  // WRITE DATA FROM THE PORTS
  function automatic void add_write(int seq, bit full);
    wdata[seq] = '{default: '0};
    wdata[seq].full = full;
  endfunction

  function automatic void write_beat(int seq, int beat, logic [BEAT_W-1:0] data,
                                     logic [BEAT_BYTES-1:0] be);
    if (!wdata.exists(seq)) return;
    wdata[seq].data[BEAT_W*beat+:BEAT_W] = data;
    wdata[seq].be[BEAT_BYTES*beat+:BEAT_BYTES] = be;
    if (beat == BEATS - 1) begin
      wdata[seq].ready = 1'b1;
      if (wdata[seq].queued) work_lines[wdata[seq].line] = 1'b1;
    end
  endfunction

  function automatic void drop_write(int seq);
    if (wdata.exists(seq) && !wdata[seq].queued) wdata.delete(seq);
  endfunction

  // PARTITION RULES
  function automatic bit entry_allows_way(part_entry_t entry, int way);
    if (entry.mode == ENF_OFF) return 1'b1;
    return entry.way_mask[way];
  endfunction

  function automatic bit quota_exceeded(part_entry_t entry, int lines);
    return entry.mode == ENF_QUOTA && lines > int'(entry.max_lines) + QUOTA_SLACK;
  endfunction

  function automatic bit over_max(part_entry_t entry, int lines);
    return lines >= int'(entry.max_lines) + QUOTA_SLACK;
  endfunction

  function automatic bit entry_allows_allocation(part_entry_t entry, int way, bit is_stash,
                                                 bit gains, int lines);
    return entry_allows_way(entry, way) && (is_stash || !entry.no_alloc) &&
        !(gains && quota_exceeded(entry, lines + 1)) && !(is_stash && over_max(entry, lines));
  endfunction

  function automatic void check_allocation(commit_t c, int way, bit is_stash, bit gains);
    int pid = int'(c.op.pid);
    bit mask_ok;
    bit alloc_ok;
    bit quota_ok;
    bit stash_ok;
    bit prev_ok;
    mask_ok = entry_allows_way(live[pid], way);
    alloc_ok = is_stash || !live[pid].no_alloc;
    quota_ok = !(gains && quota_exceeded(live[pid], occ[pid] + 1));
    stash_ok = !(is_stash && over_max(live[pid], occ[pid]));
    // An operation sees one whole entry, so near a table commit the allocation must follow all of
    // the live entry or all of the one before it.
    prev_ok = table_window(pid) &&
        entry_allows_allocation(prev[pid], way, is_stash, gains, occ[pid]);
    if (prev_ok) begin
      mask_ok  = 1'b1;
      alloc_ok = 1'b1;
      quota_ok = 1'b1;
      stash_ok = 1'b1;
    end
    if (way >= WAYS)
      fail("way mask", $sformatf("line %h allocated into way %0d of %0d", c.op.line, way, WAYS));
    else if (!mask_ok)
      fail("way mask", $sformatf(
           "line %h pid %0d: allocation in way %0d, expected a way of mask %h",
           c.op.line,
           pid,
           way,
           live[pid].way_mask
           ));
    if (!alloc_ok)
      fail("way mask", $sformatf(
           "line %h pid %0d: allocation by a no-allocate partition", c.op.line, pid));
    if (!quota_ok)
      fail("quota", $sformatf(
           "line %h pid %0d: occupancy %0d after allocation, expected at most %0d",
           c.op.line,
           pid,
           occ[pid] + 1,
           int'(live[pid].max_lines) + QUOTA_SLACK
           ));
    if (!stash_ok)
      fail("quota", $sformatf(
           "line %h pid %0d: stash allocated at occupancy %0d, maximum %0d, expected write-through",
           c.op.line,
           pid,
           occ[pid],
           live[pid].max_lines
           ));
    if (is_stash && req_mode == STASH_OFF && req_mode_alt == STASH_OFF)
      fail("stash", $sformatf("line %h allocated by a stash with stash mode off", c.op.line));
  endfunction

  // A miss that may allocate must allocate. It goes without only for a no-allocate partition
  // (stashes excepted), an empty mask, a quota requester at its maximum with no own line in the
  // mask's ways of the set, or a stash with stash mode off or at or over its maximum. The at
  // maximum flag may be as old as the flag window. A quota requester at its maximum whose own
  // lines may all be held is not judged, because it sleeps when they are.
  function automatic void check_bypass(commit_t c, int set, bit is_stash, string what);
    int pid = int'(c.op.pid);
    part_entry_t entry = live[pid];
    bit mask_empty;
    bit at_max;
    bit own_free;
    bit own_held;
    bypass_e kind;
    if (set >= SETS) return;
    if (table_window(pid)) begin
      bypass_counts[BYPASS_SKIPPED]++;
      return;
    end
    mask_empty = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (entry_allows_way(entry, w)) mask_empty = 1'b0;
    end
    at_max = 1'b0;
    for (int k = 0; k <= FLAG_WINDOW; k++) begin
      if (occ_hist[k][pid] >= int'(entry.max_lines)) at_max = 1'b1;
    end
    own_free = 1'b0;
    own_held = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (!entry_allows_way(entry, w) || !view_valid[set][w] || view_owner[set][w] != c.op.pid)
        continue;
      if (way_maybe_held(set, w)) own_held = 1'b1;
      else own_free = 1'b1;
    end

    kind = BYPASS_KINDS;
    if (is_stash && (req_mode == STASH_OFF || req_mode_alt == STASH_OFF || at_max))
      kind = BYPASS_STASH;
    else if (!is_stash && entry.no_alloc) kind = BYPASS_POLICY;
    else if (mask_empty) kind = BYPASS_MASK;
    else if (entry.mode == ENF_QUOTA && at_max && !own_free) begin
      kind = own_held ? BYPASS_SKIPPED : BYPASS_QUOTA;
      for (int w = 0; w < WAYS; w++) begin
        if (view_suspect[set][w]) kind = BYPASS_SKIPPED;
      end
    end
    if (kind != BYPASS_KINDS) begin
      bypass_counts[kind]++;
      if (kind != BYPASS_SKIPPED) bypass_modes[int'(entry.mode)]++;
      return;
    end
    bypass_modes[int'(entry.mode)]++;
    fail("way mask", $sformatf(
         "%s of %h, pid %0d mode %s mask %h occupancy %0d maximum %0d: may allocate, no way installed:%s",
         what,
         c.op.line,
         pid,
         entry.mode.name(),
         entry.way_mask,
         occ[pid],
         entry.max_lines,
         set_text(
             set
         )
         ));
  endfunction

  // VICTIM CHOICE
  function automatic void note_trk_free(logic [TRACKERS-1:0] free);
    for (int t = 0; t < TRACKERS; t++) begin
      if (free[t]) trk_free_last[t] = now;
      else trk_busy_last[t] = now;
    end
  endfunction

  // A way may still be held when a tracker installed into it recently or was busy recently, and
  // is held for certain when that tracker has shown busy for the whole window.
  function automatic bit way_maybe_held(int set, int way);
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_way_valid[t] && trk_set[t] == set && trk_way[t] == way &&
          (now - trk_alloc_cycle[t] <= longint'(FLAG_WINDOW) ||
           now - trk_busy_last[t] <= longint'(FLAG_WINDOW)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int way_held_by(int set, int way);
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_way_valid[t] && trk_set[t] == set && trk_way[t] == way &&
          now - trk_alloc_cycle[t] > longint'(FLAG_WINDOW) &&
          now - trk_free_last[t] > longint'(FLAG_WINDOW))
        return t;
    end
    return -1;
  endfunction

  // Tier of a way for the occupancy of cycle index k of the history: 0 invalid, 1 owner over its
  // maximum, 2 owner above its minimum, 3 the rest.
  function automatic int way_tier(int set, int way, int k);
    int owner;
    if (!view_valid[set][way]) return 0;
    owner = int'(view_owner[set][way]);
    if (occ_hist[k][owner] > int'(live[owner].max_lines)) return 1;
    if (occ_hist[k][owner] > int'(live[owner].min_lines)) return 2;
    return 3;
  endfunction

  function automatic string set_text(int set);
    string text = "";
    for (int w = 0; w < WAYS; w++) begin
      if (view_valid[set][w])
        text = {
          text,
          $sformatf(
              " w%0d:p%0d/occ%0d/min%0d/max%0d/mode%0d allocated %0d cycles ago",
              w,
              view_owner[set][w],
              occ[view_owner[set][w]],
              live[view_owner[set][w]].min_lines,
              live[view_owner[set][w]].max_lines,
              live[view_owner[set][w]].mode,
              now - view_time[set][w]
          )
        };
      else text = {text, $sformatf(" w%0d:invalid", w)};
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_way_valid[t] && trk_set[t] == set && trk_way[t] == w)
          text = {
            text,
            $sformatf(
                "(tracker %0d of line %h: allocated %0d, busy %0d, free %0d cycles ago)",
                t,
                trk_line[t],
                now - trk_alloc_cycle[t],
                now - trk_busy_last[t],
                now - trk_free_last[t]
            )
          };
      end
    end
    return text;
  endfunction

  // Checks the victim of an allocation against the tiers, before the set changes. A check whose
  // inputs sit in a table commit window or in a way with a parity error is skipped.
  function automatic void check_victim(commit_t c, int set, int way);
    int pid = int'(c.op.pid);
    part_entry_t entry = live[pid];
    int holder;
    int best;
    int tier;
    bit at_all;
    bit at_none;
    bit ok;
    if (set >= SETS || way >= WAYS) return;
    holder = way_held_by(set, way);
    if (holder >= 0)
      fail("victim", $sformatf(
           "line %h allocated into set %0d way %0d, held by open tracker %0d of line %h",
           c.op.line,
           set,
           way,
           holder,
           trk_line[holder]
           ));
    if (table_window(pid)) begin
      victim_skips++;
      return;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (view_suspect[set][w] || (view_valid[set][w] && table_window(
              int'(view_owner[set][w])
          ))) begin
        victim_skips++;
        return;
      end
    end

    // a quota requester at its maximum replaces only its own lines
    if (entry.mode == ENF_QUOTA) begin
      at_all  = 1'b1;
      at_none = 1'b1;
      for (int k = 0; k <= FLAG_WINDOW; k++) begin
        if (occ_hist[k][pid] >= int'(entry.max_lines)) at_none = 1'b0;
        else at_all = 1'b0;
      end
      if (!at_all && !at_none) begin
        victim_skips++;
        return;
      end
      if (at_all) begin
        victim_checks++;
        victim_tiers[4]++;
        victim_modes[int'(entry.mode)]++;
        if (!(view_valid[set][way] && int'(view_owner[set][way]) == pid))
          fail("victim", $sformatf(
               "line %h pid %0d at its maximum %0d in quota mode replaced set %0d way %0d, not its own line:%s",
               c.op.line,
               pid,
               entry.max_lines,
               set,
               way,
               set_text(
                   set
               )
               ));
        return;
      end
    end

    ok   = 1'b0;
    tier = way_tier(set, way, 0);
    for (int k = 0; k <= FLAG_WINDOW && !ok; k++) begin
      best = 4;
      for (int w = 0; w < WAYS; w++) begin
        if (entry_allows_way(entry, w) && !way_maybe_held(set, w) && way_tier(set, w, k) < best)
          best = way_tier(set, w, k);
      end
      if (way_tier(set, way, k) <= best) begin
        ok   = 1'b1;
        tier = way_tier(set, way, k);
      end
    end
    victim_checks++;
    victim_tiers[tier]++;
    victim_modes[int'(entry.mode)]++;
    if (!ok)
      fail("victim", $sformatf(
           "line %h pid %0d took set %0d way %0d (tier %0d), a candidate of a lower tier was free:%s",
           c.op.line,
           pid,
           set,
           way,
           way_tier(
               set, way, 0
           ),
           set_text(
               set
           )
           ));
  endfunction

  // WRITE-BACK ENTRIES
  function automatic bit line_wb_pending(line_t line, longint since);
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wbx[e].valid && wbx[e].line == line && (!wbx[e].b_seen || wbx[e].b_cycle >= since))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void open_wb(commit_t c);
    int e = int'(c.wb);
    if (e >= WB_ENTRIES) begin
      fail("write-back", $sformatf("entry %0d allocated, only %0d exist", e, WB_ENTRIES));
      return;
    end
    if (wbx[e].valid && !wbx[e].b_seen)
      fail("write-back", $sformatf(
           "entry %0d reallocated for line %h before the B of line %h", e, c.wb_line, wbx[e].line));
    if (line_wb_pending(c.wb_line, now - 2))
      fail("write-back", $sformatf("second write-back entry for line %h", c.wb_line));
    wbx[e] = '{kind: WB_VICTIM, default: '0};
    wbx[e].valid = 1'b1;
    wbx[e].line = c.wb_line;
    wbx[e].kind = c.wb_kind;
    wbx[e].alloc_cycle = now;
  endfunction

  // CACHE CONTENTS AT COMMIT
  typedef struct {
    bit               alloc;
    bit               evict;
    logic [PID_W-1:0] dec_pid;
    bit               wb;
    wb_kind_e         wb_kind;
    line_t            wb_line;
    bit               tolerant;
  } expect_t;

  function automatic int find_line(int set, line_t line);
    for (int w = 0; w < WAYS; w++) begin
      if (view_valid[set][w] && view_line[set][w] == line) return w;
    end
    return -1;
  endfunction

  function automatic void install(commit_t c, int set, int way, bit dirty, bit is_stash,
                                  inout expect_t exp);
    line_t line = c.op.line;
    int other;
    if (way >= WAYS) return;
    other = find_line(set, line);
    if (other >= 0 && other != way) begin
      if (view_suspect[set][other]) view_valid[set][other] = 1'b0;
      else
        fail("cache contents", $sformatf(
             "line %h allocated in way %0d while valid in way %0d of set %0d", line, way, other, set
             ));
    end
    exp.alloc = 1'b1;
    check_victim(c, set, way);
    if (view_valid[set][way]) begin
      exp.evict   = 1'b1;
      exp.dec_pid = view_owner[set][way];
      exp.tolerant |= view_suspect[set][way];
      if (view_dirty[set][way]) begin
        exp.wb = 1'b1;
        exp.wb_kind = WB_VICTIM;
        exp.wb_line = view_line[set][way];
        if (c.wb_alloc && c.wb_line == view_line[set][way]) push(c.wb_line, LQ_WB, int'(c.wb));
      end
    end
    check_allocation(c, way, is_stash, !(view_valid[set][way] && view_owner[set][way] == c.op.pid));
    view_line[set][way] = line;
    view_valid[set][way] = 1'b1;
    view_dirty[set][way] = dirty;
    view_owner[set][way] = c.op.pid;
    view_suspect[set][way] = 1'b0;
    view_time[set][way] = now;
  endfunction

  function automatic void compare_effects(commit_t c, expect_t exp);
    string where;
    where = $sformatf("op %s line %h set %0d way %0d", c.op.op.name(), c.op.line, c.set, c.way);
    if (c.occ_inc != exp.alloc)
      fail("occupancy", $sformatf("%s: occ_inc %0b, expected %0b", where, c.occ_inc, exp.alloc));
    if (exp.tolerant) return;
    if (c.evict != exp.evict || c.occ_dec != exp.evict)
      fail("cache contents", $sformatf(
           "%s: evict %0b occ_dec %0b, expected %0b", where, c.evict, c.occ_dec, exp.evict));
    else if (exp.evict && c.occ_dec_pid != exp.dec_pid)
      fail("occupancy", $sformatf(
           "%s: owner of the dropped line %0d, expected %0d", where, c.occ_dec_pid, exp.dec_pid));
    if (c.wb_alloc != exp.wb)
      fail("write-back", $sformatf(
           "%s: wb_alloc %0b, expected %0b%s",
           where,
           c.wb_alloc,
           exp.wb,
           exp.wb ? $sformatf(
               " for dirty line %h", exp.wb_line
           ) : ""
           ));
    else if (exp.wb && (c.wb_kind != exp.wb_kind || c.wb_line != exp.wb_line))
      fail("write-back", $sformatf(
           "%s: write-back %s of line %h, expected %s of line %h",
           where,
           c.wb_kind.name(),
           c.wb_line,
           exp.wb_kind.name(),
           exp.wb_line
           ));
  endfunction

  function automatic void remember(commit_t c, bit bank_write);
    recent_t entry;
    entry.line = c.op.line;
    entry.set = int'(c.set);
    entry.way = int'(c.way);
    entry.bank_write = bank_write;
    entry.cycle = now;
    recent.push_back(entry);
    if (bank_write && double_armed) push(c.op.line, LQ_POISON, 0);
    if (parity_armed) mark_suspect(c.op.line, int'(c.set), int'(c.way));
  endfunction

  function automatic void mark_suspect(line_t line, int set, int way);
    push(line, LQ_INEXACT, 0);
    if (set < SETS && way < WAYS && view_valid[set][way]) begin
      view_suspect[set][way] = 1'b1;
      push(view_line[set][way], LQ_INEXACT, 0);
    end
  endfunction

  // COMMIT
  function automatic void commit_read(commit_t c, int seq, inout expect_t exp);
    line_t line = c.op.line;
    int set = set_of(line);
    int t = int'(c.trk);
    int cached = find_line(set, line);
    int inst = -1;
    if (c.hit) begin
      if (!(int'(c.way) < WAYS && view_valid[set][c.way] && view_line[set][c.way] == line))
        fail("cache contents", $sformatf(
             "read hit on line %h in way %0d, which holds %s",
             line,
             c.way,
             way_text(
                 set, int'(c.way)
             )
             ));
      if (!c.bank_rd_rsp)
        fail("commit record", $sformatf("read hit on %h without bank read", line));
    end else if (c.wb_fwd) begin
      if (int'(c.wb_ref) >= WB_ENTRIES || !wbx[c.wb_ref].valid || wbx[c.wb_ref].line != line ||
          wbx[c.wb_ref].kind == WB_AROUND ||
          (wbx[c.wb_ref].b_seen && wbx[c.wb_ref].b_cycle < now - FWD_WINDOW))
        fail("write-back", $sformatf(
             "read of %h forwarded from entry %0d, not a full line of it awaiting B", line, c.wb_ref
             ));
      if (cached >= 0 && !view_suspect[set][cached])
        fail("cache contents", $sformatf(
             "read of cached line %h forwarded from the write-back buffer", line));
    end else if (c.trk_merge) begin
      if (t >= TRACKERS || !trk_open[t] || trk_line[t] != line)
        fail("tracker", $sformatf(
             "read of %h merged into tracker %0d of line %h",
             line,
             t,
             t < TRACKERS ? trk_line[t] : '0
             ));
      else begin
        trk_readers[t]++;
        if (trk_readers[t] > MAX_READERS)
          fail("tracker", $sformatf(
               "tracker %0d of line %h has %0d readers, at most %0d",
               t,
               line,
               trk_readers[t],
               MAX_READERS
               ));
        inst = trk_inst[t];
      end
    end else if (c.trk_alloc) begin
      if (t >= TRACKERS) begin
        fail("tracker", $sformatf("tracker %0d allocated, only %0d exist", t, TRACKERS));
        return;
      end
      if (trk_open[t] && trk_ar_pending[t])
        fail("tracker", $sformatf(
             "tracker %0d reallocated for %h before its AR for %h", t, line, trk_line[t]));
      if (cached >= 0 && !view_suspect[set][cached])
        fail("cache contents", $sformatf(
             "miss allocated for line %h, valid in way %0d of set %0d", line, cached, set));
      if (c.trk_wait_wb) begin
        // A full-line entry takes no forward after its B, so a read then waits for it to free.
        if (int'(c.wb_ref) >= WB_ENTRIES || !wbx[c.wb_ref].valid || wbx[c.wb_ref].line != line ||
            (wbx[c.wb_ref].kind != WB_AROUND && !wbx[c.wb_ref].b_seen))
          fail("write-back", $sformatf(
               "read of %h waits on entry %0d, neither a write-around of it nor past its B",
               line,
               c.wb_ref
               ));
      end else begin
        for (int e = 0; e < WB_ENTRIES; e++) begin
          if (wbx[e].valid && wbx[e].line == line && !wbx[e].b_seen && wbx[e].kind != WB_AROUND &&
              wbx[e].alloc_cycle < now - FWD_WINDOW)
            fail("write-back", $sformatf(
                 "read of %h missed while entry %0d holds the full line", line, e));
        end
      end
      inst = inst_next++;
      trk_line[t] = line;
      trk_open[t] = 1'b1;
      trk_ar_pending[t] = 1'b1;
      trk_inst[t] = inst;
      trk_readers[t] = 1;
      inst_has_way[inst] = c.trk_has_way;
      inst_trk[inst] = t;
      // The victim is checked against the ways held before this allocation.
      if (c.trk_has_way) install(c, set, int'(c.way), 1'b0, 1'b0, exp);
      else check_bypass(c, set, 1'b0, "read miss");
      trk_way_valid[t] = c.trk_has_way;
      trk_set[t] = set;
      trk_way[t] = int'(c.way);
      trk_alloc_cycle[t] = now;
    end else begin
      fail("commit record", $sformatf("read of %h committed with no outcome", line));
    end
    snap[seq] = '{default: '0};
    snap[seq].inst = inst;
    snap[seq].miss = !c.hit;
    push(line, LQ_READ, seq);
    remember(c, c.trk_alloc && c.trk_has_way);
  endfunction

  function automatic string way_text(int set, int way);
    if (way >= WAYS || !view_valid[set][way]) return "nothing";
    return $sformatf("line %h", view_line[set][way]);
  endfunction

  function automatic void commit_write(commit_t c, int seq, bit hint_req, logic [CORE_W-1:0] core,
                                       inout expect_t exp);
    line_t line = c.op.line;
    int set = set_of(line);
    bit full = c.op.op == OP_WRITE_FULL;
    bit is_stash = c.op.cls == CLS_ST;
    int cached = find_line(set, line);
    bit bank_write = 1'b0;
    if (!c.complete || c.status != STATUS_OK)
      fail("completion", $sformatf(
           "write to %h committed with complete %0b status %s", line, c.complete, c.status.name()));
    push(line, LQ_WRITE, seq);
    if (wdata.exists(seq)) begin
      wdata[seq].queued = 1'b1;
      wdata[seq].line   = line;
    end else begin
      fail("commit record", $sformatf("write to %h committed without write data", line));
      void'(line_q[line].pop_back());
    end
    if (c.hit) begin
      if (!(int'(c.way) < WAYS && view_valid[set][c.way] && view_line[set][c.way] == line))
        fail("cache contents", $sformatf(
             "write hit on line %h in way %0d, which holds %s",
             line,
             c.way,
             way_text(
                 set, int'(c.way)
             )
             ));
      else view_dirty[set][c.way] = 1'b1;
      if (!(full ? c.bank_wr_full : c.bank_wr_part) || !c.llc_written)
        fail("commit record", $sformatf("write hit on %h without its bank write", line));
      bank_write = 1'b1;
    end else begin
      if (cached >= 0 && !view_suspect[set][cached])
        fail("cache contents", $sformatf(
             "write to %h missed, valid in way %0d of set %0d", line, cached, set));
      if (full && c.llc_written) begin
        if (!c.bank_wr_full)
          fail("commit record", $sformatf("allocating write to %h without bank write", line));
        install(c, set, int'(c.way), 1'b1, is_stash, exp);
        bank_write = 1'b1;
      end else begin
        if (c.llc_written)
          fail("commit record", $sformatf("partial write miss to %h written into the cache", line));
        exp.wb = 1'b1;
        exp.wb_kind = full ? WB_THROUGH : WB_AROUND;
        exp.wb_line = line;
        if (full) check_bypass(c, set, is_stash, is_stash ? "full stash miss" : "full write miss");
        if (c.wb_alloc && c.wb_line == line) push(line, LQ_WB, int'(c.wb));
      end
    end
    if (is_stash && hint_req && c.llc_written &&
        (req_mode == STASH_HINT || req_mode_alt == STASH_HINT)) begin
      if (!hint_credit.exists({core, line})) hint_credit[{core, line}] = 0;
      hint_credit[{core, line}]++;
    end
    if (is_stash) record_hint(c, hint_req, core);
    remember(c, bank_write);
  endfunction

  function automatic void commit_maint(commit_t c, inout expect_t exp);
    int set = int'(c.set);
    int way = int'(c.way);
    bit match;
    line_t line;
    if (set >= SETS || way >= WAYS) begin
      fail("commit record", $sformatf("maintenance on set %0d way %0d", set, way));
      return;
    end
    line = view_line[set][way];
    match = view_valid[set][way] &&
        (c.op.by_pid ? view_owner[set][way] == c.op.pid : line >= maint_lo && line <= maint_hi);
    exp.tolerant = view_suspect[set][way];
    if (!match) return;
    if (view_dirty[set][way]) begin
      exp.wb = 1'b1;
      exp.wb_kind = WB_CLEAN;
      exp.wb_line = line;
      if (c.wb_alloc && c.wb_line == line) push(line, LQ_WB, int'(c.wb));
      view_dirty[set][way] = 1'b0;
    end
    if (c.op.op == OP_INVALIDATE) begin
      exp.evict = 1'b1;
      exp.dec_pid = view_owner[set][way];
      view_valid[set][way] = 1'b0;
    end
    if (parity_armed) mark_suspect(line, set, way);
  endfunction

  function automatic void commit_fill_err(commit_t c, inout expect_t exp);
    int t = int'(c.op.trk);
    int set = int'(c.set);
    int way = int'(c.way);
    int inst;
    if (t >= TRACKERS || set >= SETS || way >= WAYS) begin
      fail("commit record", $sformatf("fill error for tracker %0d set %0d way %0d", t, set, way));
      return;
    end
    inst = trk_inst[t];
    if (inst < 0 || !fill_err_due.exists(inst))
      fail("fill error", $sformatf("fill error operation for tracker %0d without an RRESP error", t
           ));
    else fill_err_due.delete(inst);
    if (!view_valid[set][way] || view_line[set][way] != trk_line[t]) begin
      if (!view_suspect[set][way])
        fail("cache contents", $sformatf(
             "fill error drops set %0d way %0d holding %s, expected %h",
             set,
             way,
             way_text(
                 set, way
             ),
             trk_line[t]
             ));
      exp.tolerant = 1'b1;
      return;
    end
    if (view_dirty[set][way])
      fail("cache contents", $sformatf("failed fill of %h left a dirty line", trk_line[t]));
    exp.evict = 1'b1;
    exp.dec_pid = view_owner[set][way];
    view_valid[set][way] = 1'b0;
  endfunction

  // Applies one commit that was not returned. seq is the request's sequence number (-1 for
  // maintenance and internal operations).
  function automatic void commit(commit_t c, int seq, bit hint_req, logic [CORE_W-1:0] core);
    expect_t exp;
    exp = '{wb_kind: WB_VICTIM, default: '0};
    commits_seen++;
    if (trace_on && (c.op.line == trace_line || (c.wb_alloc && c.wb_line == trace_line)))
      $display("[%0t] TRACE %h commit %p", $time, trace_line, c);
    if (c.op.cls inside {CLS_RD, CLS_WB, CLS_ST} && int'(c.set) != set_of(c.op.line))
      fail("commit record", $sformatf("line %h committed in set %0d", c.op.line, c.set));
    if (c.op.op inside {OP_WRITE_FULL, OP_WRITE_PART} && line_wb_pending(c.op.line, now - 2))
      fail("write-back", $sformatf(
           "write to %h committed while a write-back entry holds the line", c.op.line));
    if (c.wb_alloc) open_wb(c);
    case (c.op.op)
      OP_READ: commit_read(c, seq, exp);
      OP_WRITE_FULL, OP_WRITE_PART: commit_write(c, seq, hint_req, core, exp);
      OP_CLEAN, OP_INVALIDATE: commit_maint(c, exp);
      OP_FILL_ERR: commit_fill_err(c, exp);
      default: fail("commit record", $sformatf("unknown operation %0d", c.op.op));
    endcase
    compare_effects(c, exp);
    if (c.wb_alloc && (!exp.wb || c.wb_line != exp.wb_line)) push(c.wb_line, LQ_WB, int'(c.wb));
    if (c.occ_inc) occ[c.op.pid]++;
    if (c.occ_dec) begin
      occ[c.occ_dec_pid]--;
      if (occ[c.occ_dec_pid] < 0)
        fail("occupancy", $sformatf("partition %0d occupancy below zero", c.occ_dec_pid));
    end
  endfunction

  function automatic void parity_repair(commit_t c);
    if (int'(c.set) < SETS && int'(c.way) < WAYS) view_valid[c.set][c.way] = 1'b0;
    if (c.occ_dec) begin
      occ[c.occ_dec_pid]--;
      if (occ[c.occ_dec_pid] < 0)
        fail("occupancy", $sformatf("partition %0d occupancy below zero", c.occ_dec_pid));
    end
  endfunction

  // MEMORY SIDE
  function automatic void axi_aw(int entry, line_t line);
    if (entry >= WB_ENTRIES || !wbx[entry].valid || wbx[entry].b_seen || wbx[entry].aw_seen) begin
      fail("write-back", $sformatf("unexpected AXI write of line %h with AWID %0d", line, entry));
      return;
    end
    if (wbx[entry].line != line)
      fail("write-back", $sformatf(
           "AWID %0d writes line %h, expected line %h", entry, line, wbx[entry].line));
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (e != entry && wbx[e].valid && wbx[e].line == line && wbx[e].aw_seen && !wbx[e].b_seen)
        fail("write-back", $sformatf(
             "two AXI writes of line %h in flight (AWID %0d and %0d)", line, e, entry));
    end
    wbx[entry].aw_seen = 1'b1;
  endfunction

  function automatic void axi_w(int entry, data_t data, mask_t strb);
    line_t line;
    mask_t wrong;
    data_t keep;
    data_t take;
    if (entry >= WB_ENTRIES || !wbx[entry].valid || !wbx[entry].aw_seen) return;
    line = wbx[entry].line;
    wbx[entry].w_seen = 1'b1;
    write_backs_checked++;
    if (!wbx[entry].resolved) begin
      fail("write-back", $sformatf("W for line %h sent before its data was written", line));
      return;
    end
    if (strb != wbx[entry].strb)
      fail("write-back", $sformatf(
           "line %h (%s): strobes %h, expected %h",
           line,
           wbx[entry].kind.name(),
           strb,
           wbx[entry].strb
           ));
    wrong = wbx[entry].strb & ~wbx[entry].dont_care & ~equal_bytes(data, wbx[entry].data);
    if (wrong != 0)
      fail("write-back", $sformatf(
           "line %h (%s) byte %0d: expected %h, seen %h; expected line %h, seen %h",
           line,
           wbx[entry].kind.name(),
           first_byte(
               wrong
           ),
           wbx[entry].data[8*first_byte(
               wrong
           )+:8],
           data[8*first_byte(
               wrong
           )+:8],
           wbx[entry].data,
           data
           ));
    if (!mem_img.exists(line)) mem_img[line] = u_mem.peek_line(line);
    keep = byte_mask(~wbx[entry].strb);
    take = byte_mask(wbx[entry].strb & wbx[entry].dont_care);
    mem_img[line] = (mem_img[line] & keep) | (data & take) | (wbx[entry].data & ~keep & ~take);
  endfunction

  function automatic void axi_b(int entry, logic [1:0] resp);
    if (entry >= WB_ENTRIES || !wbx[entry].valid || !wbx[entry].aw_seen || !wbx[entry].w_seen ||
        wbx[entry].b_seen) begin
      fail("write-back", $sformatf("B with BID %0d for no write in flight", entry));
      return;
    end
    wbx[entry].b_seen  = 1'b1;
    wbx[entry].b_cycle = now;
    if (resp != AXI_RESP_OKAY) begin
      push(wbx[entry].line, LQ_INEXACT, 0);
      mem_img.delete(wbx[entry].line);
    end
  endfunction

  // After a wrong ID the rotation goes on from the ID seen, so that every break is one error.
  function automatic void check_read_id(int id, line_t line);
    ars_checked++;
    if (id != next_read_id)
      fail("read ID", $sformatf(
           "AXI read of line %h with ARID %0d, the rotation expects %0d", line, id, next_read_id));
    next_read_id = (id + 1) % READ_IDS;
    id_reads[id]++;
    if (id_reads[id] > id_reads_peak) id_reads_peak = id_reads[id];
    if (id_reads[id] > READS_PER_ID)
      fail("read ID", $sformatf(
           "AXI read of line %h makes %0d reads of ID %0d outstanding, at most %0d",
           line,
           id_reads[id],
           id,
           READS_PER_ID
           ));
  endfunction

  function automatic int axi_ar(int id, line_t line);
    int found = -1;
    int count = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open[t] && trk_ar_pending[t] && trk_line[t] == line) begin
        found = t;
        count++;
      end
    end
    if (count > 1) fail("tracker", $sformatf("%0d trackers wait to read line %h", count, line));
    if (found < 0) begin
      fail("tracker", $sformatf("AXI read of line %h without a tracker", line));
      return -1;
    end
    check_read_id(id, line);
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wbx[e].valid && wbx[e].line == line && !wbx[e].b_seen)
        fail("write-back", $sformatf(
             "AXI read of line %h while write-back entry %0d for it awaits B", line, e));
    end
    trk_ar_pending[found] = 1'b0;
    return trk_inst[found];
  endfunction

  function automatic void axi_r_done(int id, int inst, bit err);
    if (id_reads[id] > 0) id_reads[id]--;
    if (inst < 0 || !err) return;
    inst_err[inst] = 1'b1;
    if (inst_has_way[inst]) fill_err_due[inst] = 1'b1;
  endfunction

  function automatic void check_wb_age(longint bound);
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wbx[e].valid && !wbx[e].b_seen && !wbx[e].late && now - wbx[e].alloc_cycle > bound) begin
        fail("write-back", $sformatf(
             "line %h (%s, entry %0d) has no B after %0d cycles",
             wbx[e].line,
             wbx[e].kind.name(),
             e,
             bound
             ));
        wbx[e].late = 1'b1;
      end
    end
  endfunction

  // HINTS
  function automatic void hint(logic [CORE_W-1:0] core, line_t line);
    if (!hint_credit.exists({core, line}) || hint_credit[{core, line}] == 0)
      fail("hint", $sformatf(
           "hint for line %h core %0d without a committed stash that asked for it", line, core));
    else hint_credit[{core, line}]--;
    hints_checked++;
  endfunction

  // A stash that wrote the line and asked for a hint in mode LLC plus hint leaves it pending on its
  // ST slot until the slot is released.
  function automatic void record_hint(commit_t c, bit hint_req, logic [CORE_W-1:0] core);
    bit want_now = hint_req && req_mode == STASH_HINT;
    bit want_alt = hint_req && req_mode_alt == STASH_HINT;
    int slot = int'(c.op.slot);
    if (c.op.hint != want_now && c.op.hint != want_alt)
      fail("hint", $sformatf(
           "stash of line %h carries hint %0b, the request asked %0b in stash mode %s",
           c.op.line,
           c.op.hint,
           hint_req,
           req_mode.name()
           ));
    if (!(c.op.hint && c.llc_written)) return;
    if (c.op.core != core)
      fail("hint", $sformatf(
           "stash of line %h carries core %0d, the request named %0d", c.op.line, c.op.core, core));
    if (hint_pending.exists(slot))
      fail("hint queue", $sformatf(
           "ST entry %0d records a hint for line %h with one still pending", slot, c.op.line));
    hint_pending[slot] = {core, c.op.line};
  endfunction

  function automatic bit hint_queued(int lag, hint_key_t key);
    foreach (hint_lag_q[lag][i]) if (hint_lag_q[lag][i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string hint_text(hint_key_t key);
    return $sformatf("line %h core %0d", key[LINE_W-1:0], key[CORE_W+LINE_W-1:LINE_W]);
  endfunction

  // One cycle of the queue of one delay: the hint that reaches it is merged, dropped or appended
  // against the queue as it stands at the start of the cycle, and then the head taken in the cycle
  // leaves. Returns the rule the slice broke, or an empty string.
  function automatic string hint_lag_step(int lag, bit joins, hint_key_t key, bit taken,
                                          hint_key_t sent);
    string error;
    bit head_leaves;
    head_leaves = taken && hint_lag_q[lag].size() > 0 && hint_lag_q[lag][0] == sent;
    if (joins) begin
      if (hint_queued(lag, key)) begin
        hint_lag_merges[lag]++;
        if (head_leaves && hint_lag_q[lag][0] == key) hint_lag_edge_merges[lag]++;
      end else if (hint_lag_q[lag].size() >= HINT_ENTRIES) begin
        hint_lag_drops[lag]++;
        if (head_leaves) hint_lag_edge_drops[lag]++;
      end else begin
        hint_lag_q[lag].push_back(key);
      end
    end
    if (!taken) return "";
    if (hint_lag_q[lag].size() == 0)
      return $sformatf("hint for %s sent from an empty queue", hint_text(sent));
    if (hint_lag_q[lag][0] == sent) begin
      void'(hint_lag_q[lag].pop_front());
      return "";
    end
    error = $sformatf(
        "hint for %s sent, expected the head, %s (%0d queued)",
        hint_text(
            sent
        ),
        hint_text(
            hint_lag_q[lag][0]
        ),
        hint_lag_q[lag].size()
    );
    foreach (hint_lag_q[lag][i]) begin
      if (hint_lag_q[lag][i] == sent) begin
        hint_lag_q[lag].delete(i);
        break;
      end
    end
    return error;
  endfunction

  // Rules out a delay whose queue the slice contradicted.
  function automatic void hint_rule_out(int lag, string error);
    hint_lag_alive[lag] = 1'b0;
    hint_lag_out_cycle[lag] = now;
    hint_lag_error[lag] = error;
  endfunction

  // Fails when the last delays have been ruled out, and then starts every delay again from the
  // queue of the shortest of them, so that later hints are still checked. Copies the queue of the
  // shortest delay left for tests.
  function automatic void hint_lags_left(int last);
    int first = -1;
    for (int lag = HINT_LAGS - 1; lag >= 0; lag--) if (hint_lag_alive[lag]) first = lag;
    if (first < 0) begin
      fail("hint queue", $sformatf(
           "%s, and no delay of 0 to %0d cycles from the slot release fits the hints sent",
           hint_lag_error[last],
           HINT_LAGS - 1
           ));
      for (int lag = 0; lag < HINT_LAGS; lag++) begin
        hint_lag_alive[lag] = 1'b1;
        hint_lag_q[lag] = hint_lag_q[last];
        hint_lag_drops[lag] = hint_lag_drops[last];
      end
      first = last;
    end
    hint_lag = first;
    hint_q = hint_lag_q[first];
    hint_drops = hint_lag_drops[first];
    hint_merges = hint_lag_merges[first];
    hint_edge_drops = hint_lag_edge_drops[first];
    hint_edge_merges = hint_lag_edge_merges[first];
  endfunction

  // One cycle of the queue for every delay still possible. The hint of a released ST slot waits in
  // the release log until the longest delay has taken it.
  function automatic void hint_cycle(bit freed, cls_e cls, int slot, bit taken,
                                     logic [CORE_W-1:0] core, line_t line);
    hint_key_t key;
    string error;
    bit joins;
    bit busy;
    int last = -1;
    if (freed && cls == CLS_ST && hint_pending.exists(slot)) begin
      hint_released.push_back(hint_pending[slot]);
      hint_released_cycle.push_back(now);
      hint_pending.delete(slot);
    end
    busy = taken || hint_released.size() > 0;
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      if (!hint_lag_alive[lag]) continue;
      joins = 1'b0;
      key   = '0;
      foreach (hint_released[i]) begin
        if (hint_released_cycle[i] == now - longint'(lag)) begin
          joins = 1'b1;
          key   = hint_released[i];
        end
      end
      error = hint_lag_step(lag, joins, key, taken, {core, line});
      if (error != "") begin
        hint_rule_out(lag, error);
        if (last < 0) last = lag;
      end
    end
    while (hint_released.size() > 0 &&
           hint_released_cycle[0] + longint'(HINT_LAGS) <= now + 1) begin
      void'(hint_released.pop_front());
      void'(hint_released_cycle.pop_front());
    end
    if (busy || last >= 0) hint_lags_left(last);
  endfunction

  // Rules out the delays whose drop count differs from a read of HINT_DROP_COUNT.
  function automatic void hint_drop_read(logic [APB_DATA_W-1:0] data);
    int last = -1;
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      if (!hint_lag_alive[lag] || longint'(data) == hint_lag_drops[lag]) continue;
      hint_rule_out(lag, $sformatf(
                    "HINT_DROP_COUNT reads %0d, expected %0d", data, hint_lag_drops[lag]));
      if (last < 0) last = lag;
    end
    if (last >= 0) hint_lags_left(last);
  endfunction

  // Rules out the delays that still hold hints when the hint channel has been idle.
  function automatic void hint_idle_check();
    int last = -1;
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      if (!hint_lag_alive[lag] || hint_lag_q[lag].size() == 0) continue;
      hint_rule_out(lag, $sformatf(
                    "%0d hints queued with the hint channel idle, first %s",
                    hint_lag_q[lag].size(),
                    hint_text(
                        hint_lag_q[lag][0]
                    )
                    ));
      if (last < 0) last = lag;
    end
    if (last >= 0) hint_lags_left(last);
  endfunction

  function automatic string hint_lags_text();
    string text = "";
    for (int lag = 0; lag < HINT_LAGS; lag++) begin
      if (hint_lag_alive[lag]) text = {text, $sformatf(" %0d", lag)};
    end
    return text;
  endfunction

  // APB
  function automatic void apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    case ({
      addr[APB_ADDR_W-1:2], 2'b00
    })
      12'h004: begin
        misroute_en_prev = misroute_en;
        stash_mode_prev = stash_mode;
        misroute_en = data[0];
        stash_mode = (data[2:1] == 2'd3) ? STASH_HINT : stash_mode_e'(data[2:1]);
        ctrl_changed = now;
      end
      12'h020: part_sel = data[PID_W-1:0];
      12'h024: staged.way_mask = data[MAX_WAYS-1:0];
      12'h028: staged.min_lines = data[OCC_W-1:0];
      12'h02C: staged.max_lines = data[OCC_W-1:0];
      12'h030: begin
        staged.mode = (data[1:0] == 2'd3) ? ENF_QUOTA : enf_mode_e'(data[1:0]);
        staged.no_alloc = data[2];
      end
      12'h034: begin
        if (data[0]) begin
          prev[part_sel] = live[part_sel];
          live[part_sel] = staged;
          table_changed[part_sel] = now;
        end
      end
      12'h040: begin
        if (data[31]) begin
          maint_lo = maint_lo_addr[ADDR_W-1:OFFSET_W];
          maint_hi = maint_hi_addr[ADDR_W-1:OFFSET_W];
        end
      end
      12'h044: maint_lo_addr[31:0] = data;
      12'h048: maint_lo_addr[47:32] = data[15:0];
      12'h04C: maint_hi_addr[31:0] = data;
      12'h050: maint_hi_addr[47:32] = data[15:0];
      12'h0A0: begin
        if (data[1]) arm_double();
        if (data[2]) arm_parity();
      end
      default: ;
    endcase
  endfunction

  function automatic void arm_double();
    double_armed = 1'b1;
    foreach (recent[i]) begin
      if (recent[i].bank_write) begin
        push(recent[i].line, LQ_POISON, 0);
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open[t] && inst_has_way.exists(trk_inst[t]) && inst_has_way[trk_inst[t]]) begin
        push(trk_line[t], LQ_POISON, 0);
      end
    end
  endfunction

  function automatic void arm_parity();
    parity_armed = 1'b1;
    foreach (recent[i]) begin
      if (recent[i].cycle + 16 >= now) mark_suspect(recent[i].line, recent[i].set, recent[i].way);
    end
  endfunction

  // Register reads are compared only where the model is exact: occupancy while the slice is quiet,
  // and the live table outside the window of a table commit.
  function automatic void apb_read(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                                   bit quiet);
    int p;
    if (addr == 12'h0A0) begin
      if (!data[1]) double_armed = 1'b0;
      if (!data[2]) parity_armed = 1'b0;
    end else if (addr == 12'h078) begin
      if (quiet && hint_pending.size() == 0 && hint_released.size() == 0) hint_drop_read(data);
    end else if (addr >= 12'h200 && addr < 12'h280) begin
      p = int'(addr[6:2]);
      if (quiet && int'(data[OCC_W-1:0]) != occ[p])
        fail("occupancy", $sformatf("OCC[%0d] reads %0d, expected %0d", p, data[OCC_W-1:0], occ[p]
             ));
    end else if (addr >= 12'h400 && addr < 12'h600) begin
      p = int'(addr[8:4]);
      if (table_window(p)) return;
      case (addr[3:2])
        2'd0:
        if (data[WAYS-1:0] != live[p].way_mask[WAYS-1:0])
          fail("partition table", $sformatf(
               "PART_LIVE_MASK[%0d] reads %h, expected %h", p, data, live[p].way_mask));
        2'd1:
        if (data[OCC_W-1:0] != live[p].min_lines)
          fail("partition table", $sformatf(
               "PART_LIVE_MIN[%0d] reads %0d, expected %0d", p, data, live[p].min_lines));
        2'd2:
        if (data[OCC_W-1:0] != live[p].max_lines)
          fail("partition table", $sformatf(
               "PART_LIVE_MAX[%0d] reads %0d, expected %0d", p, data, live[p].max_lines));
        default:
        if (data[2] != live[p].no_alloc ||
            (data[1:0] == 2'd3 ? ENF_QUOTA : enf_mode_e'(data[1:0])) != live[p].mode)
          fail("partition table", $sformatf(
               "PART_LIVE_CFG[%0d] reads %h, expected mode %0d no-allocate %0b",
               p,
               data,
               live[p].mode,
               live[p].no_alloc
               ));
      endcase
    end
  endfunction

  // QUIESCENT CHECKS
  function automatic void check_rows(input logic [ROW_W-1:0] rows[SETS]);
    int counted[PARTS];
    logic [ENTRY_W-1:0] entry;
    logic [TAG_W-1:0] tag;
    logic valid;
    logic dirty;
    logic [PID_W-1:0] pid;
    logic [1:0] rrpv;
    line_t line;
    foreach (counted[p]) counted[p] = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        entry = rows[s][w*ENTRY_W+:ENTRY_W];
        {tag, valid, dirty, pid, rrpv} = entry[ENTRY_W-1:2];
        line = {tag, s[SET_W-1:0]};
        if (!view_suspect[s][w] && (entry[1] != ^tag || entry[0] != ^{valid, dirty, pid, rrpv}))
          fail("tag row", $sformatf(
               "set %0d way %0d: parity bits %02b do not match the entry", s, w, entry[1:0]));
        if (valid) counted[pid]++;
        if (view_suspect[s][w]) continue;
        if (valid != view_valid[s][w] ||
            (valid && (line != view_line[s][w] || dirty != view_dirty[s][w] ||
                       pid != view_owner[s][w])))
          fail("tag row", $sformatf(
               "set %0d way %0d: valid %0b line %h dirty %0b pid %0d, expected valid %0b line %h dirty %0b pid %0d",
               s,
               w,
               valid,
               line,
               dirty,
               pid,
               view_valid[s][w],
               view_line[s][w],
               view_dirty[s][w],
               view_owner[s][w]
               ));
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      if (counted[p] != occ[p])
        fail("occupancy", $sformatf(
             "partition %0d: %0d valid lines in the tag rows, counter %0d", p, counted[p], occ[p]));
    end
  endfunction

  function automatic void check_idle();
    foreach (line_q[l]) fail("write data", $sformatf("line %h still waits for write data", l));
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wbx[e].valid && !wbx[e].b_seen)
        fail("write-back", $sformatf(
             "line %h (%s, entry %0d) never reached memory%s",
             wbx[e].line,
             wbx[e].kind.name(),
             e,
             wbx[e].aw_seen ? ", AW sent" : ""
             ));
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open[t] && trk_ar_pending[t])
        fail("tracker", $sformatf("tracker %0d for line %h never sent its AXI read", t, trk_line[t]
             ));
    end
    foreach (fill_err_due[i])
    fail("fill error", $sformatf("failed fill of tracker %0d never invalidated its way", inst_trk[i]
         ));
    hint_idle_check();
    foreach (hint_pending[slot])
    fail("hint queue", $sformatf(
         "ST entry %0d still holds the hint of line %h", slot, hint_pending[slot][LINE_W-1:0]));
  endfunction

  // Memory against the model: every line that is not dirty in the cache and not in flight holds
  // the latest value in slice order.
  function automatic void check_memory();
    data_t seen;
    mask_t wrong;
    int set;
    int way;
    bit busy;
    foreach (img[l]) begin
      set  = set_of(l);
      way  = find_line(set, l);
      busy = line_q.exists(l) || line_wb_pending(l, now);
      if (busy || (way >= 0 && view_dirty[set][way])) continue;
      seen  = u_mem.peek_line(l);
      wrong = ~dont_care[l] & ~equal_bytes(seen, img[l]);
      if (wrong != 0)
        fail("memory image", $sformatf(
             "line %h byte %0d: expected %h, seen %h",
             l,
             first_byte(
                 wrong
             ),
             img[l][8*first_byte(
                 wrong
             )+:8],
             seen[8*first_byte(
                 wrong
             )+:8]
             ));
    end
    foreach (mem_img[l]) begin
      if (line_wb_pending(l, now) || (img.exists(l) && dont_care[l] != 0)) continue;
      seen = u_mem.peek_line(l);
      if (seen !== mem_img[l])
        fail("memory image", $sformatf(
             "line %h: model memory %h, memory holds %h", l, mem_img[l], seen));
    end
  endfunction

endmodule
