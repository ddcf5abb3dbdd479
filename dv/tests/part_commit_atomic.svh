// Way mask and allocation policy changed together, many times, under misses of the partition. An
// entry with the low ways that allocates alternates with one of the high ways that does not, so a
// line allocated into a high way shows an operation that saw half of a change.
task automatic test_part_commit_atomic();
  localparam int unsigned SET = 9;
  localparam logic [PID_W-1:0] PID = 5'd7;
  localparam int unsigned HALF = WAYS / 2;
  localparam logic [15:0] LOW = 16'((1 << HALF) - 1);
  localparam logic [15:0] HIGH = 16'(((1 << WAYS) - 1) & ~((1 << HALF) - 1));
  logic [31:0] occ;
  int unsigned commits;
  bit allocate;

  for (int i = 0; i < 3 * WAYS; i++) hot_lines.push_back(line_at(SET, 1 + i));
  traffic_pids.push_back(PID);

  // no stashes, because a stash ignores the no-allocate policy
  pct_read = 50;
  pct_full = 25;
  pct_part = 25;
  set_backpressure(10);
  set_partition(PID, LOW, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  start_traffic(3000, 16);
  commits = 0;
  while (traffic_running > 0) begin
    allocate = commits[0];
    set_partition(PID, allocate ? LOW : HIGH, 16'd0, 16'hFFFF, ENF_MASK, !allocate);
    commits++;
    wait_cycles($urandom_range(16));
  end
  set_backpressure(0);
  $display("part_commit_atomic: %0d table commits under traffic", commits);
  tb_check(commits >= 50, $sformatf("only %0d table commits under traffic", commits));

  // Only the low ways of the one set ever took a line of the partition.
  quiescent_check();
  reg_read(occ_reg(int'(PID)), occ);
  tb_check(occ <= 32'(HALF), $sformatf(
           "OCC reads %0d, more lines than the %0d ways of the mask", occ, HALF));
  memory_check();
endtask
