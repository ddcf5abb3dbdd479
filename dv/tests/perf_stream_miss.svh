// Streaming read misses against a memory with a fixed 100-cycle latency: lines per cycle on AXI R
// over 20,000 cycles after warm-up, against the target of 0.40.
task automatic test_perf_stream_miss();
  localparam longint unsigned WINDOW = 20_000;
  localparam longint unsigned WARMUP = 2_000;
  localparam real TARGET = 0.40;
  int unsigned id;
  int unsigned n;
  longint unsigned start_beats;
  longint unsigned start_at;
  longint unsigned end_at;
  bit started;
  real rate;

  u_core.keep_results = 1'b0;
  u_mem.keep_logs = 1'b0;
  u_mem.rd_latency = 100;
  u_mem.lat_jitter = 0;
  n = 0;
  start_at = cycle + WARMUP;
  end_at = start_at + WINDOW;
  started = 1'b0;
  start_beats = 0;
  while (cycle < end_at) begin
    if (!started && cycle >= start_at) begin
      started = 1'b1;
      start_beats = u_mem.r_beats;
    end
    if (u_core.outstanding() < 160) begin
      core_read(line_at(n % SETS, 1 + n / SETS), '0, id, SRC_W'(n % 4));
      n++;
    end else begin
      @(posedge clk);
    end
  end
  rate = real'(u_mem.r_beats - start_beats) / real'(BEATS) / real'(WINDOW);
  $display("perf_stream_miss: %0.3f lines per cycle on AXI R over %0d cycles", rate, WINDOW);
  tb_check(rate >= TARGET, $sformatf(
           "streaming miss rate %0.3f lines per cycle, target %0.2f", rate, TARGET));
  u_core.wait_idle();
  quiescent_check();
endtask
