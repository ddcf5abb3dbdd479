// Partition table and stash mode changes under traffic, none of them drained: the enforcement
// mode, way mask, quota and allocation policy of each partition, and the stash mode. Traffic
// stops after each change for a quiescent point, where the checker compares the occupancy
// counters with the valid lines of each partition and every OCC register with the model.
task automatic test_part_mode_changes();
  localparam int unsigned STEPS = 13;
  logic [15:0] low_half;
  logic [15:0] high_half;
  logic [31:0] value;

  low_half  = 16'((1 << (WAYS / 2)) - 1);
  high_half = 16'(low_half << (WAYS / 2));
  for (int s = 0; s < 4; s++) for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < 16; i++) hot_lines.push_back(line_at($urandom_range(SETS - 1), 100 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));
  set_backpressure(20);
  u_mem.rd_latency = 10;
  u_mem.lat_jitter = 30;

  start_traffic(800, 32);
  while (traffic_running > 0) @(posedge clk);

  for (int step = 0; step < int'(STEPS); step++) begin
    start_traffic(600, 32);
    wait_cycles(100 + $urandom_range(100));
    case (step)
      0:  set_partition(5'd1, low_half, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
      1:  set_partition(5'd1, 16'h0001, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
      2:  set_partition(5'd1, high_half, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
      3:  set_partition(5'd2, 16'hFFFF, 16'd1, 16'd4, ENF_QUOTA, 1'b0);
      4:  set_partition(5'd2, 16'hFFFF, 16'd0, 16'd1, ENF_QUOTA, 1'b0);
      5:  set_partition(5'd2, 16'hFFFF, 16'd0, 16'd1, ENF_OFF, 1'b0);
      6:  set_partition(5'd3, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
      7:  set_partition(5'd3, low_half, 16'd0, 16'd2, ENF_QUOTA, 1'b0);
      8:  set_ctrl(1'b1, STASH_OFF);
      9:  set_ctrl(1'b1, STASH_LLC);
      10: set_ctrl(1'b1, STASH_HINT);
      11: set_partition(5'd0, 16'h0001, 16'd0, 16'hFFFF, ENF_MASK, 1'b1);
      default: begin
        for (int p = 0; p < 4; p++)
        set_partition(PID_W'(p), 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
      end
    endcase
    while (traffic_running > 0) @(posedge clk);
    quiescent_check();
    for (int p = 0; p < 4; p++) reg_read(occ_reg(p), value);
  end
  memory_check();
endtask
