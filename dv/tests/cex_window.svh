// Misses A and B to one set with an operation C to another set of the same tag bank between them,
// back to back, so that A's row write meets C's read and the buffer drains before B decides. B
// must see A's allocation: both lines stay resident, and reading them again sends no AR.
task automatic test_cex_window();
  logic [LINE_W-1:0] lines[3];
  int unsigned ids[3];
  int unsigned set;
  int unsigned other_set;

  for (int round = 0; round < 16; round++) begin
    set = round % SETS;
    other_set = set ^ 5;  // same XOR fold, so the same tag bank
    lines[0] = line_at(set, 3600 + 4 * round);
    lines[1] = line_at(other_set, 3601 + 4 * round);
    lines[2] = line_at(set, 3602 + 4 * round);

    // C is a hit in odd rounds
    if (round % 2 == 1) expect_line(lines[1], '0, "warm C");
    if (round % 4 >= 2) write_line(lines[0], random_line(), '0);
    u_core.wait_idle();
    wait_quiet(20);

    // A, C and B in consecutive cycles
    core_read(lines[0], '0, ids[0], SRC_W'(1));
    core_read(lines[1], '0, ids[1], SRC_W'(2));
    core_read(lines[2], '0, ids[2], SRC_W'(3), round / 8);
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("read %0d", i));
    foreach (ids[i])
    tb_check(u_core.result_data(ids[i]) == shadow_of(lines[i]), $sformatf(
             "round %0d: read %0d of line %h returns wrong data", round, i, lines[i]));

    // both lines of the set resident
    u_core.wait_idle();
    u_mem.clear_stats();
    expect_line(lines[0], '0, "A again");
    expect_line(lines[2], '0, "B again");
    tb_check(u_mem.ar_count == 0, $sformatf(
             "round %0d: %0d ARs reading A and B again, set %0d lost one of them",
             round,
             u_mem.ar_count,
             set
             ));
  end
  quiescent_check();
  memory_check();
endtask
