// A write waits on the tracker of a no-allocate read miss while younger no-allocate reads of the
// line keep arriving. No younger read may open a new tracker ahead of the write, so the write
// completes while the reads go on.
task automatic test_cex_line_order();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  // test window, not a bound of the specification
  localparam longint unsigned WRITE_WINDOW = 3_000;
  logic [LINE_W-1:0] line;
  int unsigned id;
  int unsigned write_id;
  longint unsigned released;
  longint unsigned stop_at;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, 2'd0, 1'b1);
  u_mem.rd_latency = 30;

  for (int round = 0; round < 4; round++) begin
    line = line_at(round, 2700 + round);

    // first read opens the tracker, R held
    u_mem.hold_r = 1'b1;
    core_read(line, PID_NOALLOC, id, SRC_W'(1));
    while (u_mem.reads_in_flight() == 0) @(posedge clk);
    if (round % 2 == 0) core_write(line, random_line(), '0, write_id, '0);
    else core_write_part(line, random_line(), random_be(), '0, write_id, '0);
    wait_cycles(10);

    // readers keep the line busy
    u_mem.hold_r = 1'b0;
    released = cycle;
    stop_at = cycle + WRITE_WINDOW;
    while (!u_core.done(
        write_id
    ) && cycle < stop_at) begin
      if (u_core.outstanding() < 8) core_read(line, PID_NOALLOC, id, SRC_W'(1 + $urandom_range(2)));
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
