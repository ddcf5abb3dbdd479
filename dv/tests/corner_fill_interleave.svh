// Read bursts of all 16 IDs interleaved with every first beat sent before any second beat, under a
// stream of misses. Fill buffers taken by first beats must never block the second beats.
task automatic test_corner_fill_interleave();
  localparam int unsigned LINES = 3000;
  int unsigned ids[$];
  int unsigned id;
  longint unsigned next_toggle;
  int unsigned max_ids;

  u_mem.rd_latency = 40;
  u_mem.interleave = 1'b1;
  u_mem.first_beats_first = 1'b1;
  u_mem.reorder = 1'b1;
  u_core.keep_results = 1'b1;
  max_ids = 0;
  next_toggle = cycle + 200;
  for (int n = 0; n < LINES; n++) begin
    core_read(line_at(n % SETS, 1 + n / SETS), '0, id, SRC_W'(n % 4));
    ids.push_back(id);

    // hold R now and then so that bursts of many IDs become ready together
    if (cycle >= next_toggle) begin
      u_mem.hold_r = !u_mem.hold_r;
      next_toggle  = cycle + (u_mem.hold_r ? 120 : 200);
    end
    if (u_mem.reads_in_flight() > max_ids) max_ids = u_mem.reads_in_flight();
    while (u_core.outstanding() > 96) begin
      @(posedge clk);
      if (u_mem.reads_in_flight() > max_ids) max_ids = u_mem.reads_in_flight();
      if (cycle >= next_toggle) begin
        u_mem.hold_r = !u_mem.hold_r;
        next_toggle  = cycle + (u_mem.hold_r ? 120 : 200);
      end
    end
  end
  u_mem.hold_r = 1'b0;
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, "streamed miss");
  tb_check(max_ids >= 16, $sformatf("only %0d reads were in flight at once", max_ids));
  $display("tb_top: at most %0d read bursts in flight", max_ids);
  quiescent_check();
endtask
