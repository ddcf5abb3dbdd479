// Reads of a line whose write sits in the write-back buffer: a dirty victim, a line written back
// by an invalidate, and a partial write-around. Response backpressure and a one-cycle B latency
// stress the forward against the entry being freed.
task automatic test_corner_read_wb_buffer();
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] victim;
  int unsigned ids[$];
  int unsigned id;
  int unsigned base;

  u_core.rsp_stall_pct = 70;
  u_mem.wr_latency = 1;
  base = 1;
  for (int round = 0; round < 6; round++) begin
    // dirty victim held in the buffer by a stalled W channel
    u_mem.hold_w = 1'b1;
    u_mem.clear_stats();
    for (int i = 0; i <= WAYS; i++) write_line(line_at(round, base + i), random_line(), '0);
    base += WAYS + 1;
    while (u_mem.aw_log.size() == 0) @(posedge clk);
    victim = u_mem.aw_log[0].line;
    ids.delete();
    for (int i = 0; i < 4; i++) begin
      core_read(victim, '0, id, SRC_W'(i));
      ids.push_back(id);
    end
    wait_cycles(40);
    tb_check(u_mem.reads_of(victim) == 0, "read of a buffered victim went to memory");
    u_mem.hold_w = 1'b0;
    for (int i = 0; i < 4; i++) begin
      core_read(victim, '0, id, SRC_W'(4 + i));
      ids.push_back(id);
      wait_cycles(2);
    end
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "read of a buffered victim");
    foreach (ids[i]) begin
      tb_check(u_core.result_data(ids[i]) == shadow_of(victim), $sformatf(
               "read %0d of buffered victim %h", i, victim));
    end
    wait_quiet(20);

    // line written back by an invalidate
    line = line_at(round, base);
    base++;
    write_line(line, random_line(), '0);
    u_mem.hold_w = 1'b1;
    maint_start(1'b1, 1'b0, '0, line, line);
    while (!u_mem.write_pending(line)) @(posedge clk);
    ids.delete();
    for (int i = 0; i < 3; i++) begin
      core_read(line, '0, id, SRC_W'(i));
      ids.push_back(id);
    end
    wait_cycles(30);
    u_mem.hold_w = 1'b0;
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "read of an invalidated line");
    foreach (ids[i]) begin
      tb_check(u_core.result_data(ids[i]) == shadow_of(line), $sformatf(
               "read %0d of invalidated line %h", i, line));
    end
    begin
      logic [31:0] status;
      maint_wait(status);
    end

    // partial write-around: the read waits for its B
    line = line_at(round + 8, base);
    base++;
    u_mem.hold_w = 1'b1;
    write_line_part(line, random_line(), random_be(), '0);
    core_read(line, '0, id);
    wait_cycles(60);
    tb_check(u_mem.reads_of(line) == 0, "read of a line with a write-around in flight");
    u_mem.hold_w = 1'b0;
    wait_core(id, STATUS_OK, "read behind a write-around");
    tb_check(u_core.result_data(id) == shadow_of(line), "read behind a write-around");
    wait_quiet(20);
  end
  u_core.rsp_stall_pct = 0;
  quiescent_check();
  memory_check();
endtask
