// A stash to a line whose dirty eviction is still in flight waits for the write-back to finish,
// then runs as it would on a miss.
task automatic test_corner_stash_evict();
  logic [LINE_W-1:0] victim;
  logic [LINE_BITS-1:0] evicted;
  int unsigned id;
  int unsigned base;
  bit full;

  base = 1;
  for (int round = 0; round < 6; round++) begin
    full = round % 2 == 0;
    u_mem.hold_w = 1'b1;
    u_mem.clear_stats();
    for (int i = 0; i <= WAYS; i++) write_line(line_at(round, base + i), random_line(), '0);
    base += WAYS + 1;
    while (u_mem.aw_log.size() == 0) @(posedge clk);
    victim  = u_mem.aw_log[0].line;
    evicted = shadow_of(victim);

    // the stash waits behind the write-back
    stash_write(victim, random_line(), random_be(), full, '0, 1'b1, CORE_W'(round), id);
    wait_cycles(50);
    tb_check(!u_stash.done(id), "stash completed while the eviction of its line was in flight");
    u_mem.hold_w = 1'b0;
    wait_stash(id, STATUS_OK, "stash behind an eviction");
    wait_quiet(20);

    // the evicted data reached memory once, then the stash ran
    if (full) begin
      tb_check(u_mem.writes_of(victim) == 1, "evicted line written once");
      tb_check(u_mem.peek_line(victim) == evicted, "evicted data in memory");
      tb_check(u_stash.hint_count(CORE_W'(round), victim) == 1, "one hint for the stashed line");
    end else begin
      tb_check(u_mem.writes_of(victim) == 2, "evicted line and partial stash written once each");
      tb_check(u_mem.peek_line(victim) == shadow_of(victim), "partial stash merged in memory");
      tb_check(u_stash.hint_count(CORE_W'(round), victim) == 0, "no hint for a partial stash");
    end
    expect_line(victim, '0, "read after the stash");
  end
  quiescent_check();
  memory_check();
endtask
