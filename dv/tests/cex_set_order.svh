// A full-line write waits for a way of a set whose ways are all held by read misses, while younger
// read misses of the set keep arriving. The small configuration has more trackers than ways. No
// younger miss may take the freed way ahead of the write, so the write completes while the reads
// go on.
task automatic test_cex_set_order();
  // test window, not a bound of the specification
  localparam longint unsigned WRITE_WINDOW = 3_000;
  logic [LINE_W-1:0] line;
  int unsigned id;
  int unsigned write_id;
  int unsigned next_index;
  int unsigned set;
  longint unsigned released;
  longint unsigned stop_at;
  longint unsigned ars;

  u_mem.rd_latency = 30;
  next_index = 2800;
  for (int round = 0; round < 4; round++) begin
    set = 2 * round;

    // every way held by a read miss
    u_mem.clear_stats();
    u_mem.hold_r = 1'b1;
    for (int way = 0; way < WAYS; way++) begin
      core_read(line_at(set, next_index), '0, id, SRC_W'(1));
      next_index++;
    end
    while (u_mem.ar_count < longint'(WAYS)) @(posedge clk);
    ars  = u_mem.ar_count;

    // the write sleeps with the set full
    line = line_at(set, 2900 + round);
    core_write(line, random_line(), '0, write_id, '0);
    core_read(line_at(set, next_index), '0, id, SRC_W'(2));
    next_index++;
    wait_cycles(30);
    tb_check(ars == longint'(WAYS) && u_mem.ar_count == longint'(WAYS), $sformatf(
             "%0d ARs with every way of set %0d held, expected %0d", u_mem.ar_count, set, WAYS));

    // younger misses of the set compete for every freed way
    u_mem.hold_r = 1'b0;
    released = cycle;
    stop_at = cycle + WRITE_WINDOW;
    while (!u_core.done(
        write_id
    ) && cycle < stop_at) begin
      if (u_core.outstanding() < TRACKERS) begin
        core_read(line_at(set, next_index), '0, id, SRC_W'(2 + $urandom_range(1)));
        next_index++;
      end
      @(posedge clk);
    end
    tb_check(u_core.done(write_id), $sformatf(
             "write to line %h not complete %0d cycles after R was released", line, WRITE_WINDOW));
    if (u_core.done(write_id))
      $display("tb_top: write completed %0d cycles after R was released", cycle - released);
    u_core.wait_idle();
    expect_line(line, '0, "line after the write");
  end
  u_mem.rd_latency = 20;
  quiescent_check();
  memory_check();
endtask
