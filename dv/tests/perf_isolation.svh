// Partition B holds 4 ways and a 384 KiB working set. Its hit rate alone is compared with its hit
// rate while partition A streams misses through the other 12 ways; B must keep 95% of it. Every
// read of B is classified by its own response: it is a miss when the reference model saw no tag hit
// or an AXI read of its line was in flight at any time between its acceptance and its response.
task automatic test_perf_isolation();
  localparam longint unsigned WINDOW = 20_000;
  localparam longint unsigned WARMUP = 1_000;
  localparam real TARGET = 0.95;
  localparam logic [PID_W-1:0] PID_A = 5'd2;
  localparam logic [PID_W-1:0] PID_B = 5'd1;
  localparam int unsigned B_LINES_PER_SET = 3;  // 384 KiB over 2,048 sets of 64-byte lines
  // Each partition keeps its own number of reads outstanding, so that B's load is the same in
  // both phases and A's misses keep coming however busy the response channel is.
  localparam int unsigned B_DEPTH = 16;
  localparam int unsigned A_DEPTH = 96;
  logic [LINE_W-1:0] b_lines[$];
  int unsigned id;
  int unsigned a_count;
  int unsigned b_count;
  bit sent;
  int unsigned hits[2];
  int unsigned reads[2];
  real hit_rate[2];
  real latency[2];
  string phase_name[2];

  phase_name = '{"alone", "with A streaming"};
  u_core.keep_results = 1'b0;
  u_core.clear_stats();
  u_mem.keep_logs  = 1'b0;
  u_mem.rd_latency = 100;
  set_partition(PID_B, 16'h000F, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(PID_A, 16'hFFF0, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  for (int s = 0; s < SETS; s++)
    for (int k = 0; k < B_LINES_PER_SET; k++) b_lines.push_back(line_at(s, 1 + k));

  // warm B
  foreach (b_lines[i]) begin
    while (u_core.outstanding() >= 64) @(posedge clk);
    core_read(b_lines[i], PID_B, id, SRC_W'(i % 2));
  end
  b_count = b_lines.size();
  u_core.wait_idle();
  wait_quiet(50);

  // B alone, then B with A streaming
  a_count = 0;
  for (int phase = 0; phase < 2; phase++) begin
    longint unsigned start_at;
    longint unsigned end_at;
    bit started;
    started  = 1'b0;
    start_at = cycle + WARMUP;
    end_at   = start_at + WINDOW;
    while (cycle < end_at) begin
      if (!started && cycle >= start_at) begin
        started = 1'b1;
        u_chk.clear_read_counts();
      end
      sent = 1'b0;
      if (phase == 1 && a_count - u_core.rsp_by_pid[PID_A] < A_DEPTH) begin
        core_read(line_at(a_count % SETS, 1000 + a_count / SETS), PID_A, id,
                  SRC_W'(2 + a_count % 2));
        a_count++;
        sent = 1'b1;
      end
      if (b_count - u_core.rsp_by_pid[PID_B] < B_DEPTH) begin
        core_read(b_lines[$urandom_range(b_lines.size()-1)], PID_B, id, SRC_W'($urandom_range(1)));
        b_count++;
        sent = 1'b1;
      end
      if (!sent) @(posedge clk);
    end
    hits[phase] = u_chk.read_hits[PID_B];
    reads[phase] = u_chk.read_hits[PID_B] + u_chk.read_misses[PID_B];
    hit_rate[phase] = (reads[phase] == 0) ? 0.0 : real'(hits[phase]) / real'(reads[phase]);
    latency[phase] = (reads[phase] == 0) ? 0.0 :
        real'(u_chk.read_latency[PID_B]) / real'(reads[phase]);
    $display(
        "perf_isolation: partition B %s: %0d reads answered in %0d cycles, %0d hits, hit rate %0.4f, mean read latency %0.1f cycles",
        phase_name[phase], reads[phase], WINDOW, hits[phase], hit_rate[phase], latency[phase]);
    if (phase == 1) begin
      $display("perf_isolation: partition A: %0d reads answered in %0d cycles, %0d misses",
               u_chk.read_hits[PID_A] + u_chk.read_misses[PID_A], WINDOW, u_chk.read_misses[PID_A]);
      tb_check(u_chk.read_misses[PID_A] >= WINDOW / 4, $sformatf(
               "partition A streamed only %0d misses in the window", u_chk.read_misses[PID_A]));
    end
    u_core.wait_idle();
  end
  tb_check(hit_rate[0] > 0.0, "partition B never hit alone, so the comparison means nothing");
  $display(
      "perf_isolation: partition B keeps %0.4f of its solo hit rate with A streaming (target %0.2f)",
      hit_rate[1] / hit_rate[0], TARGET);
  tb_check(hit_rate[1] >= TARGET * hit_rate[0], $sformatf(
           "partition B keeps %0.4f of its solo hit rate, target %0.2f",
           hit_rate[1] / hit_rate[0],
           TARGET
           ));
  quiescent_check();
endtask
