// Every way of a set is held by read misses, one of them to line L. A read miss to another line of
// the set and a write to L are accepted while the fills return, so they can be in the pipeline
// when the trackers close. Both must still complete, with no other traffic to wake them. The
// release of R is swept across the cycles around their acceptance.
task automatic test_cex_wake_from_issue();
  // test window, not a bound of the specification
  localparam longint unsigned DONE_WINDOW = 2_000;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] miss_line;
  int unsigned id;
  int unsigned read_id;
  int unsigned write_id;
  int unsigned set;
  longint unsigned stop_at;

  u_mem.rd_latency = 1;
  for (int round = 0; round < 24; round++) begin
    set = round % SETS;

    // every way held, L among them
    u_mem.hold_r = 1'b1;
    u_mem.clear_stats();
    line = line_at(set, 3000 + 8 * round);
    core_read(line, '0, id, SRC_W'(1));
    for (int way = 1; way < WAYS; way++)
    core_read(line_at(set, 3000 + 8 * round + way), '0, id, SRC_W'(1));
    while (u_mem.ar_count < longint'(WAYS)) @(posedge clk);
    wait_cycles(4);

    // the two requests meet the closes
    miss_line = line_at(set, 3000 + 8 * round + WAYS);
    core_read(miss_line, '0, read_id, SRC_W'(2));
    core_write(line, random_line(), '0, write_id, '0);
    wait_cycles(round % 12);
    u_mem.hold_r = 1'b0;

    stop_at = cycle + DONE_WINDOW;
    while (!(u_core.done(read_id) && u_core.done(write_id)) && cycle < stop_at) @(posedge clk);
    tb_check(
        u_core.done(read_id), $sformatf(
        "round %0d: read miss to set %0d not answered within %0d cycles", round, set, DONE_WINDOW));
    tb_check(u_core.done(write_id), $sformatf(
             "round %0d: write to line %h not complete within %0d cycles", round, line, DONE_WINDOW
             ));
    u_core.wait_idle();
    expect_line(line, '0, "line after the write");
  end
  u_mem.rd_latency = 20;
  quiescent_check();
  memory_check();
endtask
