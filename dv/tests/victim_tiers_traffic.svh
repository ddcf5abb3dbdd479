// Victim choice under traffic. Five partitions in every enforcement mode, some over their maximum,
// some at or under their minimum and one in quota mode at its maximum, share every set while random
// reads, writes and stashes run with backpressure, and their entries change under the traffic. A
// last phase keeps most lines at or under their owner's minimum, the lowest tier. The checker takes
// every allocation against the tiers, and the test fails unless it checked victims of every tier,
// requesters of every mode and a quota requester at its maximum.
task automatic test_victim_tiers_traffic();
  localparam int unsigned PHASES = 4;
  localparam int unsigned OPS = 2500;
  localparam int unsigned PARTS_USED = 5;
  // minimum, maximum and mode of partitions 1 to 5, phase by phase
  localparam int unsigned MIN[PHASES*PARTS_USED] = '{
      0,
      20,
      0,
      0,
      2,
      2,
      0,
      4,
      30,
      0,
      0,
      8,
      0,
      0,
      0,
      6,
      0,
      0,
      2,
      12
  };
  localparam int unsigned MAX[PHASES*PARTS_USED] = '{
      4,
      60,
      10,
      65535,
      6,
      65535,
      3,
      12,
      65535,
      8,
      2,
      65535,
      6,
      8,
      65535,
      65535,
      4,
      8,
      65535,
      10
  };
  localparam int unsigned MODE[PHASES*PARTS_USED] = '{
      1,
      0,
      2,
      0,
      3,
      0,
      1,
      3,
      2,
      1,
      2,
      0,
      1,
      1,
      0,
      1,
      2,
      0,
      3,
      2
  };
  int index;
  int unsigned tiers[5];
  int unsigned modes[3];
  string names[5] = '{"invalid", "over maximum", "above minimum", "other", "own line at maximum"};

  for (int s = 0; s < SETS; s++) begin
    for (int i = 0; i < 2 * WAYS + 2; i++) hot_lines.push_back(line_at(s, 600 + i));
  end
  for (int p = 1; p <= int'(PARTS_USED); p++) traffic_pids.push_back(PID_W'(p));
  set_backpressure(20);
  u_mem.lat_jitter = 20;

  for (int phase = 0; phase < int'(PHASES); phase++) begin
    for (int p = 0; p < int'(PARTS_USED); p++) begin
      index = phase * int'(PARTS_USED) + p;
      set_partition(PID_W'(p + 1), '1, 16'(MIN[index]), 16'(MAX[index]), 2'(MODE[index]), 1'b0);
    end
    start_traffic(OPS);

    // invalid ways and owners that change tier, all under the traffic
    wait_cycles(1500);
    maint_run(1'b1, 1'b1, PID_W'(phase + 1), '0, LAST_LINE);
    wait_cycles(500);
    set_partition(PID_W'((phase + 2) % PARTS_USED + 1), '1, 0, 3, 2'd1, 1'b0);
    while (traffic_running > 0) @(posedge clk);
    quiescent_check();
  end

  // Lines of partitions at or under their minimum are the last tier, so a set reaches it only
  // when every candidate is such a line. Three partitions whose minimum no occupancy reaches send
  // most of the traffic, and two with a minimum of 0 put a line of a lower tier into some sets.
  for (int p = 0; p < int'(PARTS_USED); p++) begin
    set_partition(PID_W'(p + 1), '1, p < 3 ? 16'hFFFF : 16'd0, 16'hFFFF, 2'(p % 3), 1'b0);
  end
  traffic_pids.delete();
  for (int p = 1; p <= 3; p++) repeat (4) traffic_pids.push_back(PID_W'(p));
  traffic_pids.push_back(PID_W'(4));
  traffic_pids.push_back(PID_W'(5));
  wait_cycles(20);
  start_traffic(OPS);
  while (traffic_running > 0) @(posedge clk);
  quiescent_check();

  for (int k = 0; k < 5; k++) tiers[k] = int'(u_chk.u_model.victim_tiers[k]);
  for (int k = 0; k < 3; k++) modes[k] = int'(u_chk.u_model.victim_modes[k]);
  $display(
      "tb_top: victims checked by tier %0d invalid, %0d over maximum, %0d above minimum, %0d other, %0d at the maximum; by mode %0d off, %0d way mask, %0d quota; %0d skipped",
      tiers[0], tiers[1], tiers[2], tiers[3], tiers[4], modes[0], modes[1], modes[2],
      u_chk.u_model.victim_skips);
  for (int k = 0; k < 5; k++)
    tb_check(tiers[k] >= 10, $sformatf("only %0d victims checked in tier %s", tiers[k], names[k]));
  for (int k = 0; k < 3; k++)
    tb_check(modes[k] >= 20, $sformatf(
             "only %0d victims checked in enforcement mode %0d", modes[k], k));
  set_backpressure(0);
  memory_check();
endtask
