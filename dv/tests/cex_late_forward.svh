// Two readers take turns reading a line whose dirty copy sits in a full-line write-back entry,
// through and past its B. A write to the line must still complete, because after its B the entry
// takes no new forward and is freed.
task automatic test_cex_late_forward();
  // test window, not a bound of the specification
  localparam longint unsigned WRITE_WINDOW = 4_000;
  logic [LINE_W-1:0] line;
  logic [31:0] status;
  int unsigned id;
  int unsigned write_id;
  int unsigned reader;
  longint unsigned released;
  longint unsigned stop_at;

  u_core.rsp_stall_pct = 60;
  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 2300 + round);
    write_line(line, random_line(), '0);

    // invalidate leaves the dirty copy in the buffer, B held
    u_mem.hold_b = 1'b1;
    maint_start(1'b1, 1'b0, '0, line, line);
    while (!u_mem.write_pending(line)) @(posedge clk);

    // alternate two readers, release B, then write
    reader = 0;
    for (int i = 0; i < 6; i++) begin
      core_read(line, '0, id, SRC_W'(1 + reader));
      reader ^= 1;
    end
    wait_cycles(20 + 5 * round);
    u_mem.hold_b = 1'b0;
    released = cycle;
    wait_cycles(round);
    core_write(line, random_line(), '0, write_id, '0);
    stop_at = cycle + WRITE_WINDOW;
    while (!u_core.done(
        write_id
    ) && cycle < stop_at) begin
      if (u_core.outstanding() < 6) begin
        core_read(line, '0, id, SRC_W'(1 + reader));
        reader ^= 1;
      end
      @(posedge clk);
    end
    tb_check(u_core.done(write_id), $sformatf(
             "write to line %h not complete %0d cycles after B, readers still polling",
             line,
             WRITE_WINDOW
             ));
    if (u_core.done(write_id))
      $display("tb_top: write completed %0d cycles after B", cycle - released);
    u_core.wait_idle();
    expect_line(line, '0, "line after the write");
    maint_wait(status);
  end
  u_core.rsp_stall_pct = 0;
  quiescent_check();
  memory_check();
endtask
