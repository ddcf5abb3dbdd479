// Partition B holds 4 ways and a 384 KiB working set. Its hit rate alone is compared with its hit
// rate while partition A streams misses through the other 12 ways; B must keep 95% of it. Hits
// are counted by HIT_COUNT, which only B can raise because A never touches a line twice.
task automatic test_perf_isolation();
  localparam longint unsigned WINDOW = 20_000;
  localparam longint unsigned WARMUP = 1_000;
  localparam real TARGET = 0.95;
  localparam logic [PID_W-1:0] PID_A = 5'd2;
  localparam logic [PID_W-1:0] PID_B = 5'd1;
  localparam int unsigned B_LINES_PER_SET = 3;  // 384 KiB over 2,048 sets of 64-byte lines
  logic [LINE_W-1:0] b_lines[$];
  int unsigned id;
  int unsigned a_count;
  real hit_rate[2];

  u_core.keep_results = 1'b0;
  u_mem.keep_logs = 1'b0;
  u_mem.rd_latency = 100;
  u_core.fast_limit = 100;
  set_partition(PID_B, 16'h000F, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(PID_A, 16'hFFF0, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  for (int s = 0; s < SETS; s++)
    for (int k = 0; k < B_LINES_PER_SET; k++) b_lines.push_back(line_at(s, 1 + k));

  // warm B
  foreach (b_lines[i]) begin
    while (u_core.outstanding() >= 64) @(posedge clk);
    core_read(b_lines[i], PID_B, id, SRC_W'(i % 2));
  end
  u_core.wait_idle();
  wait_quiet(50);

  // B alone, then B with A streaming
  a_count = 0;
  for (int phase = 0; phase < 2; phase++) begin
    logic [31:0] hits_start;
    logic [31:0] hits_end;
    int unsigned b_start;
    int unsigned b_reads;
    longint unsigned start_at;
    longint unsigned end_at;
    bit started;
    started = 1'b0;
    hits_start = 0;
    b_start = 0;
    start_at = cycle + WARMUP;
    end_at = start_at + WINDOW;
    while (cycle < end_at) begin
      if (!started && cycle >= start_at) begin
        started = 1'b1;
        reg_read(REG_HIT_COUNT, hits_start);
        b_start = u_core.rsp_by_pid[PID_B];
      end
      if (phase == 1 && u_core.outstanding() < 96) begin
        core_read(line_at(a_count % SETS, 1000 + a_count / SETS), PID_A, id,
                  SRC_W'(2 + a_count % 2));
        a_count++;
      end
      if (u_core.outstanding() < (phase == 1 ? 112 : 16)) begin
        core_read(b_lines[$urandom_range(b_lines.size()-1)], PID_B, id, SRC_W'($urandom_range(1)));
      end else begin
        @(posedge clk);
      end
    end
    reg_read(REG_HIT_COUNT, hits_end);
    b_reads = u_core.rsp_by_pid[PID_B] - b_start;
    hit_rate[phase] = (b_reads == 0) ? 0.0 : real'(hits_end - hits_start) / real'(b_reads);
    $display(
        "perf_isolation: partition B hit rate %0.4f %s (%0d of %0d reads answered within %0d cycles)",
        hit_rate[phase], phase == 0 ? "alone" : "with A streaming", u_core.fast_by_pid[PID_B],
        u_core.rsp_by_pid[PID_B], u_core.fast_limit);
    u_core.wait_idle();
    u_core.clear_stats();
  end
  tb_check(hit_rate[0] > 0.0, "partition B never hit alone, so the comparison means nothing");
  tb_check(hit_rate[1] >= TARGET * hit_rate[0], $sformatf(
           "partition B keeps %0.4f of its solo hit rate, target %0.2f",
           hit_rate[1] / hit_rate[0],
           TARGET
           ));
  quiescent_check();
endtask
