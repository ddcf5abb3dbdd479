// One tracker is free when two no-allocate read misses arrive back to back. Only one may take it,
// and the other waits for a close. Exactly TRACKERS ARs are seen while R is held, and both reads
// are answered once it is released.
task automatic test_cex_reserve_counts_p4();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  int unsigned id;
  int unsigned first_id;
  int unsigned second_id;
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] second_line;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, 2'd0, 1'b1);
  for (int round = 0; round < 8; round++) begin

    // all trackers but one busy
    u_mem.clear_stats();
    u_mem.hold_r = 1'b1;
    for (int i = 0; i < TRACKERS - 1; i++)
    core_read(line_at(i, 3200 + 16 * round + i), '0, id, SRC_W'(1));
    while (u_mem.ar_count < longint'(TRACKERS) - 1) @(posedge clk);
    wait_cycles(4);

    // two misses back to back, same set in odd rounds
    first_line  = line_at(round, 3400 + 2 * round);
    second_line = line_at(round % 2 == 1 ? round : round + 5, 3401 + 2 * round);
    core_read(first_line, PID_NOALLOC, first_id, SRC_W'(2));
    core_read(second_line, PID_NOALLOC, second_id, SRC_W'(3));
    wait_cycles(40);
    tb_check(u_mem.ar_count == longint'(TRACKERS), $sformatf(
             "round %0d: %0d ARs with %0d trackers", round, u_mem.ar_count, TRACKERS));
    tb_check(!u_core.done(first_id) && !u_core.done(second_id), $sformatf(
             "round %0d: a read answered while R is held", round));

    u_mem.hold_r = 1'b0;
    wait_core(first_id, STATUS_OK, "first no-allocate read");
    wait_core(second_id, STATUS_OK, "second no-allocate read");
    tb_check(u_core.result_data(first_id) == shadow_of(first_line), $sformatf(
             "round %0d: first read returns wrong data", round));
    tb_check(u_core.result_data(second_id) == shadow_of(second_line), $sformatf(
             "round %0d: second read returns wrong data", round));
    u_core.wait_idle();
  end
  quiescent_check();
  memory_check();
endtask
