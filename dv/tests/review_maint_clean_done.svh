// A clean completes only after its data is in memory: with W stalled, DONE stays clear, and when
// DONE is seen every cleaned line is already in the memory image.
task automatic test_review_maint_clean_done();
  logic [LINE_W-1:0] lines[$];
  logic [31:0] status;
  longint unsigned limit;

  for (int i = 0; i < 3 * WB_ENTRIES; i++) begin
    lines.push_back(line_at($urandom_range(SETS - 1), 300 + i));
    write_line(lines[i], random_line(), '0);
  end
  wait_quiet(20);

  u_mem.hold_w = 1'b1;
  maint_start(1'b0, 1'b0, '0, '0, LAST_LINE);
  repeat (200) begin
    reg_read(REG_MAINT_STATUS, status);
    if (status[1]) tb_error("clean reports DONE while its writes are held");
  end
  tb_check(status[0], "MAINT_STATUS.BUSY clear while the clean waits for its writes");
  u_mem.hold_w = 1'b0;
  u_mem.w_stall_pct = 60;
  u_mem.wr_latency = 30;
  limit = cycle + 64 * longint'(SETS * WAYS) + 100_000;
  do reg_read(REG_MAINT_STATUS, status); while (!status[1] && cycle < limit);
  tb_check(status[1], "clean did not complete after its writes were released");
  foreach (lines[i]) begin
    tb_check(u_mem.peek_line(lines[i]) == shadow_of(lines[i]), $sformatf(
             "line %h not in memory when the clean reports DONE", lines[i]));
  end
  maint_wait(status);
  u_mem.w_stall_pct = 0;
  quiescent_check();
  memory_check();
endtask
