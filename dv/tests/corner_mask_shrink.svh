// A way-mask shrink while dirty lines in the removed ways are being hit. The lines stay where they
// are and keep hitting, new lines go only into the remaining ways, and no dirty data is lost.
task automatic test_corner_mask_shrink();
  localparam int unsigned SET = 3;
  localparam logic [PID_W-1:0] PID = 5'd1;
  logic [LINE_W-1:0] resident[$];

  set_partition(PID, 16'hFFFF, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  for (int i = 0; i < WAYS; i++) begin
    resident.push_back(line_at(SET, 1 + i));
    write_line(resident[i], random_line(), PID);
  end

  // hits to every resident line while the mask shrinks to half, then to one way
  hot_lines = resident;
  traffic_pids.push_back(PID);
  pct_read = 50;
  pct_full = 25;
  pct_part = 25;
  u_core.rsp_stall_pct = 20;
  start_traffic(800, 16);
  wait_cycles(100);
  set_partition(PID, 16'((1 << (WAYS / 2)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  wait_cycles(200);
  set_partition(PID, 16'h0001, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  while (traffic_running > 0) @(posedge clk);
  wait_quiet(50);
  foreach (resident[i]) begin
    tb_check(u_mem.reads_of(resident[i]) == 0 && u_mem.writes_of(resident[i]) == 0, $sformatf(
             "resident line %h left the cache after the mask shrank", resident[i]));
  end

  // misses now replace only way 0, so all but one resident line stay
  for (int i = 0; i < WAYS; i++) hot_lines.push_back(line_at(SET, 100 + i));
  start_traffic(800, 16);
  while (traffic_running > 0) @(posedge clk);
  wait_quiet(50);
  begin
    int unsigned left;
    left = 0;
    foreach (resident[i]) if (u_mem.reads_of(resident[i]) != 0) left++;
    tb_check(left <= 1, $sformatf("%0d resident lines were evicted through a one-way mask", left));
  end
  quiescent_check();
  memory_check();
endtask
