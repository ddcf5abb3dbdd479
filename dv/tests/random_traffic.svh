// Random reads, full and partial writes and stashes over a few hot sets, with backpressure on
// every channel, AXI reordering and interleaving, and partition and stash mode changes on the way.
task automatic test_random_traffic();
  localparam int unsigned OPS = 4000;

  // hot sets hold more lines than ways, and a few lines are spread over the other sets
  for (int s = 0; s < 4; s++) for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < 16; i++) hot_lines.push_back(line_at($urandom_range(SETS - 1), 100 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));

  // partition 1 in the low half of the ways, 2 with a quota, 3 without allocation
  set_partition(5'd1, 16'((1 << (WAYS / 2)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(5'd2, 16'hFFFF, 16'd2, 16'd6, ENF_QUOTA, 1'b0);
  set_partition(5'd3, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);

  set_backpressure(25);
  u_mem.rd_latency = 5;
  u_mem.wr_latency = 2;
  u_mem.lat_jitter = 40;

  start_traffic(OPS / 2, 32);
  while (traffic_running > 0) @(posedge clk);

  // mode changes under traffic
  start_traffic(OPS / 2, 32);
  wait_cycles(200);
  set_partition(5'd1, 16'((1 << (WAYS / 4)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_ctrl(1'b1, STASH_LLC);
  wait_cycles(300);
  set_partition(5'd2, 16'hFFFF, 16'd0, 16'd3, ENF_QUOTA, 1'b0);
  set_ctrl(1'b1, STASH_OFF);
  wait_cycles(300);
  set_ctrl(1'b1, STASH_HINT);
  while (traffic_running > 0) @(posedge clk);

  quiescent_check();
  memory_check();
endtask
