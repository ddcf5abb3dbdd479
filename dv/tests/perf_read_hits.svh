// Random read hits with no backpressure: lines per cycle on the response channel over 20,000
// cycles, against the target of 0.45.
task automatic test_perf_read_hits();
  localparam longint unsigned WINDOW = 20_000;
  localparam longint unsigned WARMUP = 1_000;
  localparam real TARGET = 0.45;
  logic [LINE_W-1:0] lines[$];
  int unsigned id;
  longint unsigned start_lines;
  longint unsigned end_at;
  longint unsigned start_at;
  real rate;

  u_core.keep_results = 1'b0;
  for (int s = 0; s < SETS; s++)
    for (int k = 0; k < 2 && k < WAYS; k++) lines.push_back(line_at(s, 1 + k));

  // warm the working set
  foreach (lines[i]) begin
    while (u_core.outstanding() >= 48) @(posedge clk);
    core_read(lines[i], '0, id, SRC_W'(i % 4));
  end
  u_core.wait_idle();
  wait_quiet(50);

  // random hits, many outstanding
  u_core.clear_stats();
  start_at = cycle + WARMUP;
  end_at = start_at + WINDOW;
  start_lines = 0;
  while (cycle < end_at) begin
    if (start_lines == 0 && cycle >= start_at) start_lines = u_core.rsp_lines + 1;
    if (u_core.outstanding() < 128) begin
      core_read(lines[$urandom_range(lines.size()-1)], '0, id, SRC_W'($urandom_range(3)));
    end else begin
      @(posedge clk);
    end
  end
  rate = real'(u_core.rsp_lines - (start_lines - 1)) / real'(WINDOW);
  $display("perf_read_hits: %0.3f lines per cycle on the response channel over %0d cycles", rate,
           WINDOW);
  tb_check(u_mem.ar_count == longint'(lines.size()),
           "reads of the warm working set went to memory");
  tb_check(rate >= TARGET, $sformatf(
           "read hit rate %0.3f lines per cycle, target %0.2f", rate, TARGET));
  u_core.wait_idle();
  quiescent_check();
endtask
