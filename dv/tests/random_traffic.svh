// Random reads, full and partial writes and stashes over hot sets that hold more lines than ways,
// with backpressure on every channel and AXI reordering and interleaving. Partition, enforcement,
// allocation and stash modes change under traffic, maintenance commands of all four kinds run under
// traffic, AXI errors are answered on a few lines, and a phase of slow memory uses up the trackers,
// the write-back entries and the ways of the hot sets.

// TRACKER POOL MONITOR
longint unsigned pool_full_cycles = 0;  // cycles with every tracker busy

initial begin
  forever begin
    @(posedge clk);
    if (rst_n && trk_free == '0) pool_full_cycles++;
  end
end

task automatic test_random_traffic();
  bit full_size;
  int unsigned ops;
  int unsigned hot_sets;
  int unsigned spread;
  int unsigned depth;
  int unsigned id;
  logic [PID_W-1:0] pid;
  logic [SRC_W-1:0] src;
  logic [LINE_W-1:0] rd_err_lines[$];
  logic [LINE_W-1:0] wr_err_lines[$];

  full_size = SETS >= 2048;
  ops = 4000;
  hot_sets = full_size ? 8 : 4;
  spread = full_size ? 512 : 16;
  depth = full_size ? 96 : 32;
  clear_resources();
  pool_full_cycles = 0;

  // hot sets hold twice as many lines as ways, and other lines are spread over the sets
  for (int s = 0; s < int'(hot_sets); s++)
    for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < int'(spread); i++)
    hot_lines.push_back(line_at($urandom_range(SETS - 1), 100 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));

  // partition 1 in the low half of the ways, 2 with a quota, 3 without allocation
  set_partition(5'd1, 16'((1 << (WAYS / 2)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(5'd2, 16'hFFFF, 16'd2, 16'd6, ENF_QUOTA, 1'b0);
  set_partition(5'd3, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);

  set_backpressure(25);
  u_mem.rd_latency = 5;
  u_mem.wr_latency = 2;
  u_mem.lat_jitter = 40;

  start_traffic(ops / 2, depth);
  while (traffic_running > 0) @(posedge clk);

  // MODE CHANGES UNDER TRAFFIC
  start_traffic(ops / 2, depth);
  wait_cycles(200);
  set_partition(5'd1, 16'((1 << (WAYS / 4)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_ctrl(1'b1, STASH_LLC);
  wait_cycles(300);
  set_partition(5'd2, 16'hFFFF, 16'd0, 16'd3, ENF_QUOTA, 1'b0);
  set_ctrl(1'b1, STASH_OFF);
  wait_cycles(300);
  set_partition(5'd3, 16'(((1 << (WAYS / 2)) - 1) << (WAYS / 2)), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(5'd1, 16'((1 << (WAYS / 2)) - 1), 16'd1, 16'd4, ENF_QUOTA, 1'b0);
  wait_cycles(300);
  set_partition(5'd0, 16'((1 << (WAYS / 2)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_ctrl(1'b1, STASH_HINT);
  wait_cycles(300);
  set_partition(5'd1, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
  set_partition(5'd3, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  set_partition(5'd0, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
  while (traffic_running > 0) @(posedge clk);
  quiescent_check();

  // MAINTENANCE UNDER TRAFFIC
  // The MT weight is raised so that the walks of the full array take less time, and at full size
  // odd seeds run two of the four kinds and even seeds the other two.
  reg_write(REG_ARB_WEIGHT, 32'h0000_8224);
  start_traffic(1_000_000, depth);
  wait_cycles(100);
  if (!full_size || seed % 2 == 1) begin
    maint_run(1'b0, 1'b0, '0, hot_lines[0], hot_lines[WAYS]);
    maint_run(1'b1, 1'b1, 5'd2, '0, '0);
  end
  if (!full_size || seed % 2 == 0) begin
    maint_run(1'b0, 1'b1, 5'd0, '0, '0);
    maint_run(1'b1, 1'b0, '0, line_at(1, 0), line_at(SETS / 2, 2 * WAYS));
  end
  stop_traffic();
  reg_write(REG_ARB_WEIGHT, 32'h0000_1224);
  quiescent_check();

  // AXI ERRORS
  for (int i = 0; i < 2; i++) begin
    rd_err_lines.push_back(hot_lines[$urandom_range(hot_lines.size()-1)]);
    wr_err_lines.push_back(hot_lines[$urandom_range(hot_lines.size()-1)]);
  end
  foreach (rd_err_lines[i]) u_mem.inject_rd_error(rd_err_lines[i], 1'b1);
  foreach (wr_err_lines[i]) u_mem.inject_wr_error(wr_err_lines[i], 1'b1);
  start_traffic(ops / 4, depth);
  while (traffic_running > 0) @(posedge clk);
  foreach (rd_err_lines[i]) u_mem.inject_rd_error(rd_err_lines[i], 1'b0);
  foreach (wr_err_lines[i]) u_mem.inject_wr_error(wr_err_lines[i], 1'b0);
  wait_quiet();
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  quiescent_check();

  // SLOW MEMORY
  // Long latencies with many requests in flight use up trackers, write-back entries and the ways
  // of the hot sets, and fresh lines keep the misses coming.
  for (int i = 0; i < 4 * int'(spread); i++)
    hot_lines.push_back(line_at($urandom_range(SETS - 1), 2000 + i));
  u_mem.rd_latency = 300;
  u_mem.wr_latency = 200;
  u_mem.lat_jitter = 100;
  start_traffic(ops, 2 * TRACKERS + 2 * WB_ENTRIES);

  // Writes held for write-back credits can fill the request limit with too few reads queued to
  // take the last trackers. A burst of twice as many read misses as trackers, to lines outside the
  // traffic, is sent once the phase is under way, so that the pool fills and later misses return.
  wait_cycles(1000);
  for (int i = 0; i < 2 * TRACKERS; i++) begin
    pid = traffic_pids[$urandom_range(traffic_pids.size()-1)];
    src = SRC_W'($urandom_range(traffic_srcs - 1));
    u_core.send(OPC_READ, addr_of(line_at($urandom_range(SETS - 1), 6000 + i)), '0, '0, pid, src,
                -1, 0, id);
  end
  while (traffic_running > 0) @(posedge clk);
  u_mem.rd_latency = 5;
  u_mem.wr_latency = 2;
  u_mem.lat_jitter = 40;

  print_resources("random_traffic");
  $display(
      "random_traffic: tracker pool: %0d cycles with all %0d trackers busy, %0d returns for a full pool",
      pool_full_cycles, TRACKERS, res_returns[RET_TRK_FULL]);
  tb_check(pool_full_cycles > 0, "every tracker busy never seen");
  tb_check(res_returns[RET_TRK_FULL] > 0, "no request returned for a full tracker pool");
  tb_check(res_aw_max >= WB_ENTRIES, $sformatf(
           "at most %0d AXI writes in flight, every write-back entry busy never seen", res_aw_max));
  tb_check(res_returns[RET_SET_FULL] > 0, "no miss found every way of its set held");

  quiescent_check();
  memory_check();
endtask
