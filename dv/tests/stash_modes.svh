// Stash outcomes in each stash mode (hit, full-line miss, partial miss), write-through over the
// maximum, allocation that ignores no-allocate, hint merging and hint drops on a full queue.
task automatic test_stash_modes();
  logic [LINE_W-1:0] line;
  int unsigned id;
  int unsigned index;
  int unsigned hints_before;
  bit allocates;
  bit hints;

  index = 1;
  for (int mode = 0; mode < 3; mode++) begin
    set_ctrl(1'b1, 2'(mode));
    allocates = mode != 0;
    hints = mode == 2;

    // hit
    line = line_at(index, index);
    index++;
    write_line(line, random_line(), '0);
    stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, CORE_W'(mode), id);
    wait_stash(id, STATUS_OK, "stash hit");
    wait_quiet(30);
    tb_check(u_stash.hint_count(CORE_W'(mode), line) == (hints ? 1 : 0), $sformatf(
             "hint count after a stash hit in mode %0d", mode));
    tb_check(u_mem.writes_of(line) == 0, "stash hit wrote memory");
    expect_line(line, '0, "line after a stash hit");

    // full-line miss
    line = line_at(index, index);
    index++;
    stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, CORE_W'(mode), id);
    wait_stash(id, STATUS_OK, "full-line stash miss");
    wait_quiet(30);
    tb_check(u_mem.writes_of(line) == (allocates ? 0 : 1), $sformatf(
             "full-line stash miss in mode %0d: %0d memory writes", mode, u_mem.writes_of(line)));
    tb_check(u_stash.hint_count(CORE_W'(mode), line) == (hints ? 1 : 0), $sformatf(
             "hint count after a full-line stash miss in mode %0d", mode));
    expect_line(line, '0, "line after a full-line stash miss");
    tb_check(u_mem.reads_of(line) == (allocates ? 0 : 1), $sformatf(
             "full-line stash miss in mode %0d: %0d memory reads", mode, u_mem.reads_of(line)));

    // partial miss
    line = line_at(index, index);
    index++;
    stash_write(line, random_line(), random_be(), 1'b0, '0, 1'b1, CORE_W'(mode), id);
    wait_stash(id, STATUS_OK, "partial stash miss");
    wait_quiet(30);
    tb_check(u_mem.writes_of(line) == 1, "partial stash miss not written to memory once");
    tb_check(u_mem.peek_line(line) == shadow_of(line), "partial stash miss in memory");
    tb_check(u_stash.hint_count(CORE_W'(mode), line) == 0, "hint for a partial stash miss");
  end
  set_ctrl(1'b1, STASH_HINT);

  // a partition at its maximum, in any enforcement mode, writes stashes through
  set_partition(5'd4, 16'hFFFF, 16'd0, 16'd1, ENF_OFF, 1'b0);
  expect_line(line_at(30, 1), 5'd4, "line that fills partition 4");
  wait_quiet(30);
  u_apb.read_check(occ_reg(4), 32'd1, '1, "OCC[4]");
  line = line_at(31, 2);
  stash_write(line, random_line(), '1, 1'b1, 5'd4, 1'b1, 6'd7, id);
  wait_stash(id, STATUS_OK, "stash over the maximum");
  wait_quiet(30);
  tb_check(u_mem.writes_of(line) == 1, "stash over the maximum not written through");
  tb_check(u_stash.hint_count(6'd7, line) == 0, "hint for a written-through stash");
  u_apb.read_check(occ_reg(4), 32'd1, '1, "OCC[4] after the written-through stash");

  // stash allocation ignores no-allocate
  set_partition(5'd6, 16'hFFFF, 16'd0, 16'hFFFF, ENF_MASK, 1'b1);
  line = line_at(32, 3);
  stash_write(line, random_line(), '1, 1'b1, 5'd6, 1'b1, 6'd8, id);
  wait_stash(id, STATUS_OK, "stash to a no-allocate partition");
  wait_quiet(30);
  tb_check(u_mem.writes_of(line) == 0, "stash to a no-allocate partition not allocated");
  u_apb.read_check(occ_reg(6), 32'd1, '1, "OCC[6]");

  // equal hints merge while the hint channel is stalled
  u_stash.hint_hold = 1'b1;
  hints_before = u_stash.hints.size();
  line = line_at(33, 4);
  for (int i = 0; i < 3; i++) begin
    stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, 6'd9, id);
    wait_stash(id, STATUS_OK, "stash for a merged hint");
  end
  stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, 6'd10, id);
  wait_stash(id, STATUS_OK, "stash for another core");
  wait_cycles(50);
  u_stash.hint_hold = 1'b0;
  wait_quiet(30);
  tb_check(u_stash.hint_count(6'd9, line) == 1, "equal hints not merged");
  tb_check(u_stash.hint_count(6'd10, line) == 1, "hint for another core lost");
  tb_check(u_stash.hints.size() == hints_before + 2, "extra hints");

  // a full queue drops new hints and counts them
  u_stash.hint_hold = 1'b1;
  hints_before = u_stash.hints.size();
  for (int i = 0; i < HINT_DEPTH + 8; i++) begin
    stash_write(line_at(i, 200 + i), random_line(), '1, 1'b1, '0, 1'b1, 6'd11, id);
  end
  u_stash.wait_idle();
  wait_cycles(100);
  u_apb.read_check(REG_HINT_DROP_COUNT, 32'd8, '1, "HINT_DROP_COUNT");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_HINT_DROP), 32'(1 << IRQ_HINT_DROP),
                   "IRQ_STATUS.HINT_DROP");
  u_stash.hint_hold = 1'b0;
  wait_quiet(30);
  tb_check(u_stash.hints.size() == hints_before + HINT_DEPTH, $sformatf(
           "%0d hints delivered from a full queue, expected %0d",
           u_stash.hints.size() - hints_before,
           HINT_DEPTH
           ));
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  quiescent_check();
  memory_check();
endtask
