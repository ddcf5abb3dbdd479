// Readers keep polling a line whose dirty copy is in the write-back buffer while a write to the
// line waits. The forwards must not keep the entry alive, so the write commits while the polling
// goes on.
task automatic test_review_poll_wb_line();
  localparam longint unsigned POLL_LIMIT = 10_000;  // test length, not a bound of the design
  logic [LINE_W-1:0] line;
  logic [31:0] status;
  int unsigned id;
  int unsigned write_id;
  longint unsigned released;
  longint unsigned stop_at;

  u_core.rsp_stall_pct = 30;
  for (int round = 0; round < 3; round++) begin
    line = line_at(round, 700 + round);
    write_line(line, random_line(), '0);

    // the invalidate leaves the dirty copy in the buffer with its B held
    u_mem.hold_b = 1'b1;
    maint_start(1'b1, 1'b0, '0, line, line);
    while (!u_mem.write_pending(line)) @(posedge clk);

    // readers poll, the write arrives, then B is released
    write_id = 0;
    released = 0;
    stop_at  = cycle + POLL_LIMIT;
    while (!(write_id != 0 && u_core.done(
        write_id
    )) && cycle < stop_at) begin
      if (u_core.outstanding() < 8) begin
        core_read(line, '0, id, SRC_W'(1 + $urandom_range(3)));
      end else begin
        @(posedge clk);
      end
      if (write_id == 0 && cycle >= stop_at - POLL_LIMIT + 100) begin
        core_write(line, random_line(), '0, write_id, '0);
      end
      if (released == 0 && cycle >= stop_at - POLL_LIMIT + 300) begin
        u_mem.hold_b = 1'b0;
        released = cycle;
      end
    end
    tb_check(write_id != 0 && u_core.done(write_id), $sformatf(
             "write still waiting after %0d cycles of polling", POLL_LIMIT));
    if (write_id != 0 && u_core.done(write_id))
      $display("tb_top: write committed %0d cycles after B was released", cycle - released);
    u_mem.hold_b = 1'b0;
    u_core.wait_idle();
    expect_line(line, '0, "line after the polled write");
    maint_wait(status);
  end
  u_core.rsp_stall_pct = 0;
  quiescent_check();
  memory_check();
endtask
