// Write A of a no-allocate partition finds every write-back entry taken and sleeps. Write B of the
// same class to the same line may not pass it, so the line must end with B's data.
task automatic test_cex_class_order();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  logic [LINE_W-1:0] line;
  int unsigned ids[$];
  int unsigned id;
  int unsigned write_a;
  int unsigned write_b;
  int unsigned other;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, 2'd0, 1'b1);

  other = 0;
  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 2100 + round);

    // every write-back entry held by a write-around
    u_mem.hold_w = 1'b1;
    ids.delete();
    for (int i = 0; i < WB_ENTRIES; i++) begin
      core_write_part(line_at(round + 8, 2200 + other), random_line(), random_be(), PID_NOALLOC,
                      id);
      other++;
      ids.push_back(id);
    end
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write-around");

    // A needs an entry, B allocates in the default partition
    if (round % 2 == 0) core_write_part(line, random_line(), random_be(), PID_NOALLOC, write_a);
    else core_write(line, random_line(), PID_NOALLOC, write_a);
    core_write(line, random_line(), '0, write_b, SRC_W'(1), round);
    wait_cycles(40 + 10 * round);
    u_mem.hold_w = 1'b0;
    wait_core(write_a, STATUS_OK, "write A");
    wait_core(write_b, STATUS_OK, "write B");
    expect_line(line, '0, "line after writes A and B");
  end

  memory_check();
  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 2100 + round);
    tb_check(u_mem.peek_line(line) == shadow_of(line), $sformatf(
             "line %h in memory does not hold write B", line));
  end
endtask
