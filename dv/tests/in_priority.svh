// Class IN has priority over every other class. The RD, WB and ST classes are kept waiting with
// hits to sets of other tag and data banks, and read misses to set 0 fail with an RRESP error, so
// that each failed fill sends an OP_FILL_ERR operation through class IN. No other operation uses
// the line, the tag bank or the data bank of that operation, so it is eligible from the cycle after
// ingress takes it, and no other class may be picked from then on until it is. In the second half
// the RD class has weight 1, and each failed fill is released while a burst of reads, sent together
// with the read miss's AR, waits past the urgency threshold, at offsets that sweep that threshold.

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

function automatic void note_in_commit();
  longint unsigned accepted;
  int unsigned passed;
  int unsigned load;
  if (in_accepts.size() == 0) begin
    tb_error("class IN commit without an accepted internal operation");
    return;
  end
  accepted = in_accepts.pop_front();
  passed = 0;
  load = 0;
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
  end
end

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
  busy_reads = 1'b1;
  stop_busy();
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
  tb_check(in_passed.size() == FAILS, $sformatf(
           "%0d class IN commits, expected %0d", in_passed.size(), FAILS));
  tb_check(loaded >= FAILS / 2, "fewer than half of the internal operations met a loaded arbiter");
  for (int i = 0; i < int'(FAILS); i++) u_mem.inject_rd_error(line_at(0, 500 + i), 1'b0);
  quiescent_check();
  memory_check();
endtask
