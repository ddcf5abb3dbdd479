// PAIR BOOKKEEPING
// Hints are followed by pair (line and core) from the commit record and the ST slot releases of
// awl_data. The cycle in which a hint joins the queue is not visible, so a hint is taken to join
// between its release and the longest delay that the checker's queue model allows after it.
typedef logic [CORE_W+LINE_W-1:0] staged_pair_t;

bit staged_on = 1'b0;
staged_pair_t staged_pending[int];  // by ST slot
longint unsigned staged_releases[staged_pair_t][$];  // release cycles not yet matched to a hint
longint unsigned staged_last_release[staged_pair_t];
longint unsigned staged_last_sent[staged_pair_t];
int unsigned staged_release_count[staged_pair_t];
int unsigned staged_sent_count[staged_pair_t];
staged_pair_t staged_sent_order[$];
bit staged_release_seen = 1'b0;  // an ST slot with a pending hint was released in the cycle before
bit staged_read_seen = 1'b0;  // an ST slot was read in the cycle before
int unsigned staged_errors_shown = 0;

function automatic staged_pair_t staged_pair(input logic [LINE_W-1:0] line,
                                             input logic [CORE_W-1:0] core);
  return {core, line};
endfunction

function automatic string staged_text(input staged_pair_t pair);
  return $sformatf("line %h core %0d", pair[LINE_W-1:0], pair[CORE_W+LINE_W-1:LINE_W]);
endfunction

// A hint sent again after an earlier send of its pair needs a release that can have joined the
// queue after that send, that is, no more than the longest delay before it.
function automatic void staged_note_hint(input staged_pair_t pair);
  longint unsigned lag;
  longint unsigned floor;
  bit found;
  lag   = longint'(u_chk.u_model.HINT_LAGS) - 1;
  floor = 0;
  if (staged_last_sent.exists(pair))
    floor = staged_last_sent[pair] + 1 > lag ? staged_last_sent[pair] + 1 - lag : 0;
  found = 1'b0;
  if (staged_releases.exists(pair)) begin
    while (staged_releases[pair].size() > 0 && staged_releases[pair][0] < floor) begin
      void'(staged_releases[pair].pop_front());
    end
    if (staged_releases[pair].size() > 0 && staged_releases[pair][0] <= cycle) begin
      void'(staged_releases[pair].pop_front());
      found = 1'b1;
    end
  end
  if (!found && staged_errors_shown < 8) begin
    staged_errors_shown++;
    if (staged_last_sent.exists(pair))
      tb_error($sformatf(
               "hint for %s sent again, first in cycle %0d, with no release of its pair since cycle %0d",
               staged_text(
                   pair
               ),
               staged_last_sent[pair],
               floor
               ));
    else tb_error($sformatf("hint for %s sent with no release of its pair", staged_text(pair)));
  end
  staged_last_sent[pair]  = cycle;
  staged_sent_count[pair] = staged_sent_count.exists(pair) ? staged_sent_count[pair] + 1 : 1;
  staged_sent_order.push_back(pair);
endfunction

// The two flags change after the edge, so that a test polling them on the falling edge sees them
// in the cycle after the release or the read.
initial begin
  forever begin
    @(posedge clk);
    staged_release_seen <= 1'b0;
    staged_read_seen <= slot_read && slot_read_cls == CLS_ST;
    if (!rst_n) begin
      staged_pending.delete();
      staged_releases.delete();
      staged_last_sent.delete();
    end else if (staged_on) begin
      if (slot_release && slot_release_cls == CLS_ST && staged_pending.exists(
              int'(slot_release_slot)
          )) begin
        staged_pair_t pair;
        pair = staged_pending[int'(slot_release_slot)];
        staged_pending.delete(int'(slot_release_slot));
        staged_releases[pair].push_back(cycle);
        staged_last_release[pair] = cycle;
        staged_release_count[pair] = staged_release_count.exists(pair) ?
            staged_release_count[pair] + 1 : 1;
        staged_release_seen <= 1'b1;
      end
      if (commit.valid && !commit.ret && commit.op.cls == CLS_ST && commit.op.hint &&
          commit.llc_written)
        staged_pending[int'(commit.op.slot)] = staged_pair(commit.op.line, commit.op.core);
      if (hint_valid && hint_ready) staged_note_hint(staged_pair(hint_line, hint_core));
    end
  end
end

function automatic void staged_clear_counts();
  staged_release_count.delete();
  staged_sent_count.delete();
  staged_sent_order.delete();
  staged_last_release.delete();
endfunction

// STIMULUS
localparam int unsigned STAGED_LINES = 8;
localparam int unsigned STAGED_PAIRS = 42;
localparam int unsigned STAGED_POOL = 12;  // pairs of the open-channel phases

logic [LINE_W-1:0] staged_lines[STAGED_LINES];

function automatic staged_pair_t staged_pair_of(input int unsigned index);
  return staged_pair(staged_lines[index%STAGED_LINES],
                     CORE_W'(11 * (index / STAGED_LINES) + index % STAGED_LINES));
endfunction

// Kinds of stash: full line with a hint, partial with a hint, full line without a hint.
typedef enum int {
  STAGED_FULL,
  STAGED_PART,
  STAGED_PLAIN
} staged_kind_e;

task automatic staged_stash(input int unsigned index, input staged_kind_e kind);
  staged_pair_t pair;
  pair = staged_pair_of(index);
  case (kind)
    STAGED_FULL:
    stash_write(pair[LINE_W-1:0], random_line(), '1, 1'b1, '0, 1'b1, pair[CORE_W+LINE_W-1:LINE_W],
                last_id);
    STAGED_PART:
    stash_write(pair[LINE_W-1:0], random_line(), random_be(), 1'b0, '0, 1'b1,
                pair[CORE_W+LINE_W-1:LINE_W], last_id);
    default:
    stash_write(pair[LINE_W-1:0], random_line(), '1, 1'b1, '0, 1'b0, pair[CORE_W+LINE_W-1:LINE_W],
                last_id);
  endcase
endtask

// Waits until every stash has completed and returned its credit, which needs its data in the
// bank, then leaves time for the hints to join the queue.
task automatic staged_settle(input string what);
  longint unsigned limit;
  limit = cycle + 5000;
  while (!(u_stash.idle() && u_stash.st_credits == ST_CREDITS) && cycle < limit) @(posedge clk);
  tb_check(cycle < limit, $sformatf("%s: ST credits not back within 5,000 cycles", what));
  wait_cycles(50);
endtask

// HELD CHANNEL
// Four groups of stashes, each sent back to back and settled before the next. The first two bring
// pairs 0 to 23 with repeats. The third brings ten new pairs, each twice in a row, so the queue
// fills within the group and exactly two of them are dropped with both their stashes. The fourth
// brings pairs 34 to 41, which are dropped and counted every time, and repeats of queued pairs,
// which merge although the queue is full. Hints leave in group order, and within a group in any
// order.
task automatic staged_held_phase();
  int unsigned group_of[staged_pair_t];
  int unsigned group_sent[3];
  int unsigned expected_drops;
  int unsigned last_group;
  int unsigned id;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  staged_pair_t pair;

  reg_read(REG_HINT_DROP_COUNT, drops_before);
  u_stash.hint_hold = 1'b1;
  staged_clear_counts();
  u_stash.clear_stats();

  // pairs 0 to 11, each repeated back to back
  for (int unsigned i = 0; i < 12; i++) begin
    staged_stash(i, STAGED_FULL);
    staged_stash(i, i % 2 == 0 ? STAGED_FULL : STAGED_PART);
    if (i % 3 == 0) staged_stash(i, STAGED_PLAIN);
    group_of[staged_pair_of(i)] = 0;
  end
  staged_settle("pairs 0 to 11");

  // pairs 12 to 23, with repeats of the first group spread among them
  for (int unsigned i = 12; i < 24; i++) begin
    staged_stash(i, STAGED_FULL);
    staged_stash(i - 12, STAGED_FULL);
    if (i % 2 == 1) staged_stash(i, STAGED_PART);
    group_of[staged_pair_of(i)] = 1;
  end
  staged_settle("pairs 12 to 23");

  // pairs 24 to 33 fill the queue
  for (int unsigned i = 24; i < 34; i++) begin
    staged_stash(i, STAGED_FULL);
    staged_stash(i, STAGED_FULL);
    staged_stash((i - 24) * 2, STAGED_PART);
    group_of[staged_pair_of(i)] = 2;
  end
  staged_settle("pairs 24 to 33");
  tb_check(u_stash.hints.size() == 0, "hints sent while the hint channel is held");
  expected_drops = 4;

  // full queue: new pairs dropped, queued pairs merged, with core reads alongside
  for (int unsigned j = 0; j < 16; j++) core_read(staged_lines[j%STAGED_LINES], '0, id);
  for (int unsigned i = 34; i < STAGED_PAIRS; i++) begin
    staged_stash(i, STAGED_FULL);
    staged_stash((i - 34) * 3, STAGED_FULL);
    staged_stash(i, STAGED_FULL);
    staged_stash(i, STAGED_PART);
    staged_stash(i, STAGED_PLAIN);
    staged_stash((i - 34) * 3 + 1, STAGED_PART);
    expected_drops += 3;
  end
  u_core.wait_done(id);
  staged_settle("pairs 34 to 41 into a full queue");
  tb_check(u_stash.hints.size() == 0, "hints sent while the hint channel is held");
  for (int unsigned i = 0; i < STAGED_PAIRS; i++) begin
    pair = staged_pair_of(i);
    tb_check(staged_release_count.exists(pair), $sformatf(
             "no ST slot release with a hint for %s", staged_text(pair)));
  end
  reg_read(REG_HINT_DROP_COUNT, drops_after);
  tb_check(drops_after - drops_before == expected_drops, $sformatf(
           "HINT_DROP_COUNT rose by %0d with the queue full, expected %0d",
           drops_after - drops_before,
           expected_drops
           ));
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_HINT_DROP), 32'(1 << IRQ_HINT_DROP),
                   "IRQ_STATUS.HINT_DROP after drops");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_HINT_DROP));

  // open the channel: 32 hints, each pair at most once, group by group
  u_stash.hint_hold = 1'b0;
  wait_quiet(100);
  tb_check(staged_sent_order.size() == 32, $sformatf(
           "%0d hints sent from a full queue, expected 32", staged_sent_order.size()));
  group_sent = '{0, 0, 0};
  last_group = 0;
  foreach (staged_sent_order[k]) begin
    pair = staged_sent_order[k];
    if (!group_of.exists(pair)) begin
      tb_error($sformatf("hint %0d for %s, which was dropped every time", k, staged_text(pair)));
      continue;
    end
    group_sent[group_of[pair]]++;
    if (group_of[pair] < last_group)
      tb_error($sformatf(
               "hint %0d for %s of group %0d after a hint of group %0d",
               k,
               staged_text(
                   pair
               ),
               group_of[pair],
               last_group
               ));
    else last_group = group_of[pair];
  end
  foreach (group_of[p]) begin
    if (staged_sent_count.exists(p))
      tb_check(staged_sent_count[p] == 1, $sformatf(
               "%s: %0d hints, expected at most 1", staged_text(p), staged_sent_count[p]));
    else if (group_of[p] < 2) tb_error($sformatf("%s: no hint, expected 1", staged_text(p)));
  end
  tb_check(group_sent[0] == 12 && group_sent[1] == 12 && group_sent[2] == 8, $sformatf(
           "hints by group %0d, %0d and %0d, expected 12, 12 and 8",
           group_sent[0],
           group_sent[1],
           group_sent[2]
           ));
  reg_read(REG_HINT_DROP_COUNT, drops_after);
  tb_check(drops_after - drops_before == expected_drops, $sformatf(
           "HINT_DROP_COUNT rose by %0d, expected %0d", drops_after - drops_before, expected_drops
           ));
  $display("tb_top: held channel: %0d hints sent in group order, %0d dropped",
           staged_sent_order.size(), expected_drops);
endtask

// OPEN CHANNEL
// Stashes of a pool of 12 pairs at full rate, each repeating the pair before it half of the time.
// At most 12 hints can be queued, so none is dropped, and the last release of every pair must be
// followed by a hint for it.
task automatic staged_open_phase(input int unsigned count, input int unsigned stall_pct,
                                 output int unsigned merged);
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int unsigned index;
  int unsigned pick;
  int unsigned releases;
  int unsigned sent;
  staged_pair_t pair;

  reg_read(REG_HINT_DROP_COUNT, drops_before);
  u_stash.hint_stall_pct = stall_pct;
  staged_clear_counts();
  index = 0;
  for (int unsigned n = 0; n < count; n++) begin
    if ($urandom_range(1) == 0) index = $urandom_range(STAGED_POOL - 1);
    pick = $urandom_range(9);
    staged_stash(index, pick < 8 ? STAGED_FULL : (pick == 8 ? STAGED_PART : STAGED_PLAIN));
    if (n % 8 == 0) core_read(staged_lines[$urandom_range(STAGED_LINES-1)], '0, last_id);
  end
  u_stash.wait_idle();
  u_stash.hint_stall_pct = 0;
  wait_quiet(100);

  releases = 0;
  sent = 0;
  for (int unsigned i = 0; i < STAGED_POOL; i++) begin
    pair = staged_pair_of(i);
    if (!staged_release_count.exists(pair)) continue;
    releases += staged_release_count[pair];
    if (!staged_sent_count.exists(pair)) begin
      tb_error($sformatf(
               "%s: %0d releases with a hint and no hint sent",
               staged_text(
                   pair
               ),
               staged_release_count[pair]
               ));
      continue;
    end
    sent += staged_sent_count[pair];
    tb_check(staged_last_sent[pair] >= staged_last_release[pair], $sformatf(
             "%s: last release in cycle %0d, last hint in cycle %0d",
             staged_text(
                 pair
             ),
             staged_last_release[pair],
             staged_last_sent[pair]
             ));
  end
  tb_check(staged_sent_order.size() == sent, "hints for pairs outside the pool");
  reg_read(REG_HINT_DROP_COUNT, drops_after);
  tb_check(drops_after == drops_before, $sformatf(
           "HINT_DROP_COUNT rose by %0d with at most %0d hints queued",
           drops_after - drops_before,
           STAGED_POOL
           ));
  merged = releases - sent;
  $display("tb_top: open channel, %0d%% stalls: %0d releases with a hint, %0d hints sent",
           stall_pct, releases, sent);
endtask

// NEARLY STALLED CHANNEL
// Stashes of all 42 pairs with the hint ready high in one cycle of twenty, so that the queue stays
// full while its head leaves now and then. Which hints are dropped depends on the cycle in which
// each joins, which the checker's model of the queue judges. The drop count is read while the
// slice is quiet, so that the model compares it.
task automatic staged_full_phase(input int unsigned count);
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int unsigned index;
  int unsigned edge_drops;

  reg_read(REG_HINT_DROP_COUNT, drops_before);
  edge_drops = u_chk.u_model.hint_edge_drops;
  u_stash.hint_stall_pct = 95;
  index = 0;
  for (int unsigned n = 0; n < count; n++) begin
    if ($urandom_range(2) != 0) index = $urandom_range(STAGED_PAIRS - 1);
    staged_stash(index, $urandom_range(4) == 0 ? STAGED_PART : STAGED_FULL);
  end
  u_stash.wait_idle();
  u_stash.hint_stall_pct = 0;
  wait_quiet(100);
  reg_read(REG_HINT_DROP_COUNT, drops_after);
  $display(
      "tb_top: nearly stalled channel: %0d hints sent, %0d dropped, the model saw %0d drops as the head left",
      staged_sent_order.size(), drops_after - drops_before,
      u_chk.u_model.hint_edge_drops - edge_drops);
  tb_check(drops_after > drops_before, "no hint dropped with the channel nearly stalled");
  tb_check(u_chk.u_model.hint_edge_drops > edge_drops,
           "no hint dropped in a cycle in which the head left");
endtask

// RESETS
// The channel is held with stashes of the pool in flight, and the reset falls in the cycle of the
// release of an ST slot (offset -1) or 0 to 3 cycles after it. A stash with a hint for a pair that
// was queued is then sent in the first cycle its credit allows, and its hint must be the only one.
task automatic staged_reset_round(input int offset);
  int unsigned hints_before;
  int unsigned id;
  logic [31:0] value;
  staged_pair_t pair;
  longint unsigned limit;

  u_stash.hint_hold = 1'b1;
  for (int unsigned n = 0; n < 120; n++) begin
    staged_stash($urandom_range(STAGED_POOL - 1), STAGED_FULL);
    if (n % 4 == 0) core_read(staged_lines[$urandom_range(STAGED_LINES-1)], '0, last_id);
  end
  wait_cycles(150);

  // the reset cycle, counted from the release
  limit = cycle + 2000;
  if (offset < 0) begin
    do @(negedge clk); while (!staged_read_seen && cycle < limit);
  end else begin
    do @(negedge clk); while (!staged_release_seen && cycle < limit);
    repeat (offset) @(negedge clk);
  end
  tb_check(cycle < limit, $sformatf("reset at offset %0d: no ST slot release seen", offset));
  tb_check(hint_valid, $sformatf("reset at offset %0d: no hint queued", offset));
  pair = staged_pair_of(0);
  hints_before = u_stash.hints.size();
  u_stash.hint_hold = 1'b0;
  u_core.req_gap_pct = 0;
  u_stash.req_gap_pct = 0;
  reset_dut(2 + offset + 1);
  shadow.delete();

  // first cycle after reset
  fork
    reg_read(REG_HINT_DROP_COUNT, value);
    stash_write(pair[LINE_W-1:0], random_line(), '1, 1'b1, '0, 1'b1, pair[CORE_W+LINE_W-1:LINE_W],
                id);
  join
  tb_check(value == 0, $sformatf("HINT_DROP_COUNT reads %0d in the first cycle after reset", value
           ));
  wait_stash(id, STATUS_OK, "stash after the reset");
  tb_check(first_crd_st_cycle != 0 && first_sreq_cycle == first_crd_st_cycle + 1, $sformatf(
           "reset at offset %0d: stash accepted in cycle %0d, first ST credit in cycle %0d",
           offset,
           first_sreq_cycle,
           first_crd_st_cycle
           ));
  wait_quiet(100);
  tb_check(u_stash.hints.size() == hints_before + 1, $sformatf(
           "reset at offset %0d: %0d hints after the reset, expected 1",
           offset,
           u_stash.hints.size() - hints_before
           ));
  if (u_stash.hints.size() > hints_before)
    tb_check(staged_pair(u_stash.hints[hints_before].line, u_stash.hints[hints_before].core
             ) == pair, $sformatf(
             "reset at offset %0d: first hint after the reset for %s, expected %s",
             offset,
             staged_text(
                 staged_pair(u_stash.hints[hints_before].line, u_stash.hints[hints_before].core)
             ),
             staged_text(
                 pair
             )
             ));
endtask

task automatic test_hint_staged();
  int unsigned merged;

  for (int unsigned i = 0; i < STAGED_LINES; i++) begin
    staged_lines[i] = line_at(1 + 3 * i, 50 + i);
    write_line(staged_lines[i], random_line(), '0);
  end
  set_ctrl(1'b1, STASH_HINT);
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  staged_on = 1'b1;

  staged_held_phase();

  staged_open_phase(1500, 0, merged);
  staged_open_phase(1500, 60, merged);
  tb_check(merged > 0, "no hint merged with the channel stalled 60% of cycles");
  staged_clear_counts();
  staged_full_phase(1500);
  $display("tb_top: model of the queue: %0d merges into the leaving head, delays left:%s",
           u_chk.u_model.hint_edge_merges, u_chk.u_model.hint_lags_text());

  for (int offset = -1; offset <= 3; offset++) staged_reset_round(offset);
  staged_on = 1'b0;

  quiescent_check();
  memory_check();
endtask
