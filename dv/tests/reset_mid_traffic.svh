// Reset in the middle of random traffic, with an APB access in the first cycle after reset and a
// core request in the first cycle that credits allow.
task automatic test_reset_mid_traffic();
  logic [31:0] value;
  logic [31:0] status;
  int unsigned id;

  for (int s = 0; s < 4; s++) for (int i = 0; i < WAYS + 2; i++) hot_lines.push_back(line_at(s, i));
  traffic_pids.push_back('0);
  traffic_pids.push_back(5'd1);
  set_backpressure(20);
  u_mem.rd_latency = 10;
  u_mem.lat_jitter = 20;

  for (int round = 0; round < 3; round++) begin
    start_traffic(100_000);
    wait_cycles(400 + 300 * round);

    // the third reset lands in a maintenance walk
    if (round == 2) maint_start(1'b1, 1'b0, '0, '0, LAST_LINE);
    wait_cycles(20);
    stop_traffic();

    // The first request after reset is checked to the cycle, so it gets no random gap.
    u_core.req_gap_pct = 0;
    reset_dut(3 + round);

    // first cycle after reset
    fork
      u_apb.read(REG_ID, value);
      core_read(hot_lines[0], '0, id);
    join
    tb_check(value == 32'h41574C01, $sformatf("ID reads %h in the first cycle after reset", value));
    u_core.wait_done(id);
    tb_check(first_crd_rd_cycle != 0 && first_creq_cycle == first_crd_rd_cycle + 1, $sformatf(
             "request accepted in cycle %0d, first RD credit in cycle %0d",
             first_creq_cycle,
             first_crd_rd_cycle
             ));
    tb_check(u_core.result_status(id) == STATUS_OK, "first read after reset");
    set_backpressure(20);
    reg_read(REG_MAINT_STATUS, status);
    tb_check(status == 0, $sformatf("MAINT_STATUS reads %h after reset", status));

    // traffic resumes
    start_traffic(1500);
    while (traffic_running > 0) @(posedge clk);
    quiescent_check();
  end
  memory_check();
endtask
