// A partial write then a full write to one uncached line, both in the WB class, while every
// write-back entry is taken. The line must end with the full write's data.
task automatic test_review_part_full_wb_full();
  logic [LINE_W-1:0] line;
  int unsigned ids[$];
  int unsigned id;
  int unsigned partial;
  int unsigned full;
  int unsigned other;

  other = 0;
  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 500 + round);

    // every write-back entry held by a write-around
    u_mem.hold_w = 1'b1;
    ids.delete();
    for (int i = 0; i < WB_ENTRIES; i++) begin
      core_write_part(line_at(round + 4, 1000 + other), random_line(), random_be(), '0, id);
      other++;
      ids.push_back(id);
    end
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write-around");

    core_write_part(line, random_line(), random_be(), '0, partial, SRC_W'(round));
    core_write(line, random_line(), '0, full, SRC_W'(round));
    wait_cycles(50 + 20 * round);
    u_mem.hold_w = 1'b0;
    wait_core(partial, STATUS_OK, "partial write");
    wait_core(full, STATUS_OK, "full write");
    expect_line(line, '0, "line after the partial and the full write");
  end
  memory_check();
  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 500 + round);
    tb_check(u_mem.peek_line(line) == shadow_of(line), $sformatf(
             "line %h in memory does not hold the full write", line));
  end
endtask
