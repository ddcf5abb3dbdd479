// Class IN has priority over every other class. The RD, WB and ST classes are kept waiting with
// hits to sets of other tag and data banks, and read misses to set 0 fail with an RRESP error, so
// that each failed fill sends an OP_FILL_ERR operation through class IN. No other operation uses
// the line, the tag bank or the data bank of that operation, so it is eligible from the cycle after
// ingress takes it, and no other class may be picked from then on until it is. In the second half
// the RD class has weight 1, and each failed fill is released while a burst of reads, sent together
// with the read miss's AR, waits past the urgency threshold, at offsets that sweep that threshold.
// In the last part many reads turn urgent in the same cycle: no-allocate read misses find every
// tracker taken and sleep, and a tracker close wakes them all at once. An older read returned for
// its line takes the picks that the RD class gets at weight 1, so most of the sleepers wait past
// the threshold together, and the R of the failing read is released so that its fill fails as
// they turn urgent.

localparam int unsigned IN_PICK_TO_COMMIT = 5;  // pick, then P0 to P4
// The specification gives no figure for the cycles from the acceptance of an internal operation to
// its first eligible cycle, so the test allows two picks of other classes in them.
localparam int unsigned IN_SLACK = 2;
localparam int unsigned IN_BUSY_SPAN = 20;  // cycles before the acceptance counted for the load

longint unsigned in_accepts[$];
longint unsigned other_commits[$];  // recent commit cycles of the other classes
int unsigned in_passed[$];  // picks of other classes after each IN operation's acceptance
int unsigned in_load[$];  // commits of other classes in the span before each acceptance
bit in_watch = 1'b0;
longint unsigned in_accepted[$];  // acceptance of each IN operation, in commit order

// URGENT SLEEPERS
localparam int unsigned URGENT_AFTER = 128;  // eligible cycles to urgency
localparam int unsigned URGENT_MARGIN = 2;  // cycles from the wake to the first eligible cycle
bit urgent_watch = 1'b0;
int unsigned urgent_returns[logic [LINE_W-1:0]];  // sleepers, with their RET_TRK_FULL returns
longint unsigned urgent_first_pick[logic [LINE_W-1:0]];  // first pick after the wake
longint unsigned urgent_last_record;
longint unsigned urgent_release;  // R released, 0 before
longint unsigned urgent_wake;  // first tracker close after the release
logic [TRACKERS-1:0] urgent_free_last;

function automatic void note_in_commit();
  longint unsigned accepted;
  int unsigned passed;
  int unsigned load;
  if (in_accepts.size() == 0) begin
    tb_error("class IN commit without an accepted internal operation");
    return;
  end
  accepted = in_accepts.pop_front();
  in_accepted.push_back(accepted);
  passed = 0;
  load   = 0;
  foreach (other_commits[i]) begin
    if (other_commits[i] >= accepted + 1 + longint'(IN_PICK_TO_COMMIT)) passed++;
    if (other_commits[i] + longint'(IN_BUSY_SPAN) >= accepted && other_commits[i] < accepted)
      load++;
  end
  in_passed.push_back(passed);
  in_load.push_back(load);
endfunction

initial begin
  forever begin
    @(posedge clk);
    if (in_watch && rst_n) begin
      if (in_valid && in_ready) in_accepts.push_back(cycle);
      if (commit.valid && commit.op.cls == CLS_IN) note_in_commit();
      else if (commit.valid) other_commits.push_back(cycle);
      while (other_commits.size() > 0 && other_commits[0] + 400 < cycle)
      void'(other_commits.pop_front());
    end
    if (urgent_watch && rst_n) note_urgent();
  end
end

function automatic void note_urgent();
  logic [LINE_W-1:0] line;
  line = commit.op.line;
  if (commit.valid && commit.op.cls == CLS_RD && urgent_returns.exists(line)) begin
    if (commit.ret && commit.reason == RET_TRK_FULL) urgent_returns[line]++;
    urgent_last_record = cycle;
    if (urgent_wake != 0 && !urgent_first_pick.exists(line))
      urgent_first_pick[line] = cycle - longint'(IN_PICK_TO_COMMIT);
  end
  if (urgent_release != 0 && urgent_wake == 0 && (trk_free & ~urgent_free_last) != '0)
    urgent_wake = cycle;
  urgent_free_last = trk_free;
endfunction

// Sleepers not yet picked since the wake and past the urgency threshold in the given cycle.
function automatic int unsigned urgent_at(input longint unsigned when);
  int unsigned count;
  count = 0;
  if (urgent_wake == 0 || when < urgent_wake + longint'(URGENT_AFTER + URGENT_MARGIN)) return 0;
  foreach (urgent_returns[line]) begin
    if (!urgent_first_pick.exists(line) || urgent_first_pick[line] > when) count++;
  end
  return count;
endfunction

// One failed fill against reads that turn urgent together. The delay sets when the R of the
// failing read is released, counted from the release of the other fills.
task automatic urgent_round(input int unsigned index, input int unsigned delay,
                            output int unsigned urgent);
  logic [LINE_W-1:0] fail_line;
  logic [LINE_W-1:0] anchor;
  logic [LINE_W-1:0] line;
  int unsigned fail_id;
  int unsigned ids[$];
  int unsigned id;
  int unsigned asleep;
  longint unsigned limit;
  longint unsigned ar_before;
  int unsigned sets[$];
  int unsigned done_before;

  for (int s = 0; s < SETS; s++) begin
    if (s % 4 != 0 && tag_bank_of(SET_IDX_W'(s), SET_W) != tag_bank_of(SET_IDX_W'(0), SET_W))
      sets.push_back(s);
  end
  reg_write(REG_ARB_WEIGHT, 32'h1111);
  fail_line = line_at(0, 600 + index);
  anchor = line_at(sets[0], 4000 + index * 64);
  u_mem.inject_rd_error(fail_line, 1'b1);
  u_mem.hold_r_lines[fail_line] = 1'b1;
  u_mem.hold_r_lines[anchor] = 1'b1;
  u_mem.hold_r = 1'b1;

  // the failing read, an anchor line with four readers, and every other tracker held
  ar_before = u_mem.ar_count;
  core_read(fail_line, '0, fail_id, SRC_W'(5));
  for (int r = 0; r < MAX_READERS; r++) begin
    core_read(anchor, 5'd1, id, SRC_W'(r));
    ids.push_back(id);
    if (r == 0) begin
      limit = cycle + 1000;
      while (u_mem.ar_count < ar_before + 2 && cycle < limit) @(posedge clk);
    end
  end
  for (int t = 2; t < TRACKERS; t++) begin
    core_read(line_at(sets[t%sets.size()], 4000 + index * 64 + t), 5'd1, id, SRC_W'(t % 4));
    ids.push_back(id);
  end
  limit = cycle + 2000;
  while (u_mem.ar_count < ar_before + longint'(TRACKERS) && cycle < limit) @(posedge clk);
  while (u_core.queued_reads() > 0) @(posedge clk);
  wait_cycles(40);

  // A fifth reader of the anchor is returned for its line and woken by every write-back entry
  // free. Being the oldest woken read, it takes the picks that the round robin gives the RD
  // class, and the sleepers behind it are left to age together.
  core_read(anchor, 5'd1, id, SRC_W'(6));
  ids.push_back(id);
  wait_cycles(20);
  urgent_returns.delete();
  urgent_first_pick.delete();
  urgent_release = 0;
  urgent_wake = 0;
  urgent_free_last = trk_free;
  for (int k = 0; k < RD_CREDITS - 1; k++) begin
    line = line_at(sets[k%sets.size()], 4000 + index * 64 + 32 + k);
    urgent_returns[line] = 0;
    core_read(line, 5'd1, id, SRC_W'(8 + k % 4));
    ids.push_back(id);
  end
  urgent_watch = 1'b1;

  // asleep once every sleeper was returned and none has been picked for a while
  limit = cycle + 3000;
  do begin
    @(posedge clk);
    asleep = 0;
    foreach (urgent_returns[l]) if (urgent_returns[l] > 0) asleep++;
  end while ((asleep < RD_CREDITS - 1 || cycle < urgent_last_record + 60) && cycle < limit);
  tb_check(asleep == RD_CREDITS - 1, $sformatf(
           "urgent round %0d: %0d of %0d reads returned for a full tracker pool",
           index,
           asleep,
           RD_CREDITS - 1
           ));
  reg_write(REG_ARB_WEIGHT, 32'hFFF1);
  wait_cycles(20);

  // the fills wake every sleeper at once, and the failing fill follows
  done_before = in_passed.size();
  urgent_release = cycle;
  u_mem.hold_r = 1'b0;
  wait_cycles(delay);
  u_mem.hold_r_lines.delete(fail_line);
  wait_core(fail_id, STATUS_ERR, $sformatf("urgent round %0d failing read", index));
  limit = cycle + 2000;
  while (in_passed.size() <= done_before && cycle < limit) @(posedge clk);
  u_mem.hold_r_lines.delete(anchor);
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("urgent round %0d read %0d", index, i));
  urgent_watch = 1'b0;
  if (in_passed.size() <= done_before) begin
    tb_error($sformatf("urgent round %0d: no class IN commit", index));
    urgent = 0;
  end else begin
    urgent = urgent_at(in_accepted[done_before]);
    $display(
        "tb_top: urgent round %0d: R released in cycle %0d, first close %0d, failed fill taken %0d, %0d reads urgent then, %0d turning urgent together",
        index, urgent_release, urgent_wake, in_accepted[done_before], urgent, urgent_at(
        urgent_wake + longint'(URGENT_AFTER + URGENT_MARGIN)));
  end
  u_mem.inject_rd_error(fail_line, 1'b0);
endtask

task automatic test_in_priority();
  localparam int unsigned FAILS = 48;
  localparam logic [15:0] WEIGHTS[2] = '{16'hFFFF, 16'hFFF1};
  logic [LINE_W-1:0] line;
  int unsigned id;
  int unsigned worst;
  int unsigned loaded;
  longint unsigned limit;
  longint unsigned ar_before;
  int unsigned burst_ids[RD_CREDITS];
  logic [TAG_BANK_W-1:0] in_bank;
  localparam int unsigned URGENT_ROUNDS = 32;
  int unsigned urgent_seen[URGENT_ROUNDS];
  int unsigned urgent_met;
  logic [LINE_W-1:0] through_lines[$];

  // every way of every set away from the banks of set 0 holds a line of one class
  in_bank = tag_bank_of(SET_IDX_W'(0), SET_W);
  for (int s = 0; s < SETS; s++) begin
    if (s % 4 == 0 || tag_bank_of(SET_IDX_W'(s), SET_W) == in_bank) continue;
    busy_read_lines.push_back(line_at(s, 3800));
    busy_read_lines.push_back(line_at(s, 3801));
    busy_write_lines.push_back(line_at(s, 3802));
    busy_stash_lines.push_back(line_at(s, 3803));
  end
  foreach (busy_read_lines[i]) write_line(busy_read_lines[i], random_line(), '0);
  foreach (busy_write_lines[i]) write_line(busy_write_lines[i], random_line(), '0);
  foreach (busy_stash_lines[i]) write_line(busy_stash_lines[i], random_line(), '0);
  u_core.wait_idle();

  in_watch = 1'b1;
  start_busy();
  wait_cycles(200);
  for (int i = 0; i < int'(FAILS); i++) begin
    if (i % (FAILS / 2) == 0) reg_write(REG_ARB_WEIGHT, 32'(WEIGHTS[i/(FAILS/2)]));
    line = line_at(0, 500 + i);
    u_mem.inject_rd_error(line, 1'b1);
    if (i < int'(FAILS / 2)) begin
      core_read(line, '0, id, SRC_W'(5));
      wait_core(id, STATUS_ERR, $sformatf("read %0d with an RRESP error", i));
    end else begin
      // reads of weight 1 turn urgent together, and the fill fails while they are picked
      if (i == int'(FAILS / 2)) begin
        busy_reads = 1'b0;
        while (u_core.queued_reads() > 0) @(posedge clk);
        wait_cycles(300);
      end
      u_mem.hold_r = 1'b1;
      ar_before = u_mem.ar_count;
      core_read(line, '0, id, SRC_W'(5));
      limit = cycle + 2000;
      while (u_mem.ar_count == ar_before && cycle < limit) @(posedge clk);
      for (int k = 0; k < RD_CREDITS; k++) begin
        core_read(busy_read_lines[$urandom_range(busy_read_lines.size()-1)], '0, burst_ids[k],
                  SRC_W'(k % 4));
      end
      wait_cycles(100 + (i * 7) % 80);
      u_mem.hold_r = 1'b0;
      wait_core(id, STATUS_ERR, $sformatf("read %0d with an RRESP error", i));
      for (int k = 0; k < RD_CREDITS; k++) wait_core(burst_ids[k], STATUS_OK, "read of a burst");
    end
    limit = cycle + 2000;
    while (in_passed.size() <= i && cycle < limit) @(posedge clk);
    if (in_passed.size() <= i) begin
      tb_error($sformatf("no class IN commit after the failed fill of read %0d", i));
      break;
    end
    wait_cycles($urandom_range(40));
  end

  // reads urgent together against failed fills, with write-throughs freeing write-back entries
  set_partition(5'd1, '1, 0, 16'hFFFF, 2'd0, 1'b1);
  for (int s = 0; s < SETS; s++) begin
    if (s % 4 == 0 || tag_bank_of(SET_IDX_W'(s), SET_W) == in_bank) continue;
    through_lines.push_back(line_at(s, 3900));
    through_lines.push_back(line_at(s, 3901));
  end
  busy_write_lines = through_lines;
  busy_write_pid = 5'd1;
  u_mem.rd_latency = 20;
  urgent_met = 0;
  for (int i = 0; i < int'(URGENT_ROUNDS); i++) begin
    urgent_round(i, 124 + i, urgent_seen[i]);
    if (urgent_seen[i] >= 3) urgent_met++;
  end
  busy_reads = 1'b1;
  stop_busy();
  busy_write_pid = '0;
  in_watch = 1'b0;

  // picks of other classes after each acceptance, and the load before it
  worst = 0;
  loaded = 0;
  foreach (in_passed[i]) begin
    if (in_passed[i] > worst) worst = in_passed[i];
    if (in_load[i] >= IN_BUSY_SPAN * 3 / 4) loaded++;
    if (in_passed[i] > IN_SLACK)
      tb_error($sformatf(
               "internal operation %0d: %0d picks of other classes after its acceptance, at most %0d",
               i,
               in_passed[i],
               IN_SLACK
               ));
  end
  $display(
      "tb_top: %0d internal operations, at most %0d other picks after an acceptance, %0d with the other classes picked in at least 3/4 of the %0d cycles before",
      in_passed.size(), worst, loaded, IN_BUSY_SPAN);
  $display(
      "tb_top: urgent reads waiting at the acceptance of each failed fill of the last part: %p",
      urgent_seen);
  tb_check(in_passed.size() == FAILS + URGENT_ROUNDS, $sformatf(
           "%0d class IN commits, expected %0d", in_passed.size(), FAILS + URGENT_ROUNDS));
  tb_check(loaded >= FAILS / 2, "fewer than half of the internal operations met a loaded arbiter");
  tb_check(urgent_met >= 2, $sformatf(
           "%0d internal operations met at least 3 urgent reads, expected at least 2", urgent_met));
  for (int i = 0; i < int'(FAILS); i++) u_mem.inject_rd_error(line_at(0, 500 + i), 1'b0);
  quiescent_check();
  memory_check();
endtask
