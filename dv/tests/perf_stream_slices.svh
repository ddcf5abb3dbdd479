// Streaming read misses over several slice IDs and stream starts, each stream after its own reset:
// lines per cycle on AXI R over 20,000 cycles after a 3,000-cycle warm-up, against the target of
// 0.40 for every stream.

// The first line at or above the given one that hashes to the slice. Every aligned block of 32
// lines holds exactly one line of each slice, so the walk takes at most 63 steps.
function automatic logic [LINE_W-1:0] stream_line(input logic [LINE_W-1:0] from,
                                                  input logic [SLICE_ID_W-1:0] slice);
  /* verilator no_inline_task */
  logic [LINE_W-1:0] line;
  line = from;
  while (slice_of(line) != slice) line++;
  return line;
endfunction

// The core port keeps four reads queued from the first cycle after the reset, each sent once the
// BFM holds an RD credit. The counts are taken on falling edges, so the window holds exactly
// WINDOW rising edges.
task automatic perf_stream_run(input string label, input logic [SLICE_ID_W-1:0] slice,
                               input logic [LINE_W-1:0] start, output real rate);
  localparam longint unsigned WARMUP = 3_000;
  localparam longint unsigned WINDOW = 20_000;
  localparam int unsigned QUEUED = 4;
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] line;
  longint unsigned start_at;
  longint unsigned end_at;
  longint unsigned start_beats;
  longint unsigned beats;
  int unsigned id;
  int unsigned n;

  // reset, with the slice ID changed while the slice is in reset
  fork
    reset_dut(8);
    begin
      @(negedge clk);
      slice_id = slice;
    end
  join
  first_line = stream_line(start, slice);
  line = first_line;
  n = 0;
  start_beats = 0;
  @(negedge clk);
  start_at = cycle + WARMUP;
  end_at   = start_at + WINDOW;

  // stream
  forever begin
    while (u_core.queued_reads() < QUEUED) begin
      core_read(line, '0, id, SRC_W'(n % 4));
      line = stream_line(line + 1'b1, slice);
      n++;
    end
    if (cycle == start_at) start_beats = u_mem.r_beats;
    if (cycle == end_at) break;
    @(negedge clk);
  end
  beats = u_mem.r_beats - start_beats;
  rate  = real'(beats) / real'(BEATS) / real'(WINDOW);
  $display(
      "perf_stream_slices: %s, slice %0d, start line %h, first line %h: %0d R beats, %0.3f lines per cycle",
      label, slice, start, first_line, beats, rate);

  // drain
  u_core.wait_idle();
  quiescent_check();
  tb_check(u_core.err_rsp_count == 0, $sformatf(
           "%s: %0d reads answered with ERR", label, u_core.err_rsp_count));
endtask

task automatic test_perf_stream_slices();
  localparam real TARGET = 0.40;
  localparam int unsigned RANDOM_STREAMS = 4;
  string labels[$];
  logic [SLICE_ID_W-1:0] slices[$];
  logic [LINE_W-1:0] starts[$];
  bit used[1<<SLICE_ID_W];
  logic [SLICE_ID_W-1:0] slice;
  logic [LINE_W-1:0] start;
  real rate;
  real rate_min;
  real rate_sum;
  string worst;

  u_core.keep_results = 1'b0;
  u_mem.keep_logs = 1'b0;
  u_mem.rd_latency = 100;
  u_mem.lat_jitter = 0;
  set_backpressure(0);

  // fixed streams
  labels.push_back("case A");
  slices.push_back(5'd26);
  starts.push_back(42'h213c82da);
  labels.push_back("case B");
  slices.push_back(5'd11);
  starts.push_back(42'h24bb760f);
  labels.push_back("default slice");
  slices.push_back(SLICE_ID);
  starts.push_back(42'h0_0400_0000);

  // The start lines of cases A and B hash to slices 22 and 13, so the streams of those slices
  // from the same lines are run as well.
  labels.push_back("case A start");
  slices.push_back(slice_of(42'h213c82da));
  starts.push_back(42'h213c82da);
  labels.push_back("case B start");
  slices.push_back(slice_of(42'h24bb760f));
  starts.push_back(42'h24bb760f);

  // This start was drawn at random and gave 0.333, as case A did.
  labels.push_back("case C");
  slices.push_back(5'd2);
  starts.push_back(42'h032_19ed_14e6);
  foreach (slices[i]) used[slices[i]] = 1'b1;

  // random streams, other slice IDs, starts below 2^41 so that no walk wraps
  for (int i = 0; i < RANDOM_STREAMS; i++) begin
    do slice = SLICE_ID_W'($urandom_range((1 << SLICE_ID_W) - 1)); while (used[slice]);
    used[slice] = 1'b1;
    start = LINE_W'({$urandom(), $urandom()});
    start[LINE_W-1] = 1'b0;
    labels.push_back($sformatf("random %0d", i));
    slices.push_back(slice);
    starts.push_back(start);
  end
  foreach (slices[i])
    $display(
        "perf_stream_slices: stream %0d (%s): slice %0d, start line %h",
        i,
        labels[i],
        slices[i],
        starts[i]
    );

  // every stream after its own reset
  rate_min = 1.0;
  rate_sum = 0.0;
  worst = "";
  foreach (slices[i]) begin
    u_core.clear_stats();
    perf_stream_run(labels[i], slices[i], starts[i], rate);
    rate_sum += rate;
    if (rate < rate_min) begin
      rate_min = rate;
      worst = labels[i];
    end
    if (rate < TARGET)
      tb_error($sformatf(
               "%s (slice %0d, start line %h): %0.3f lines per cycle, target %0.2f",
               labels[i],
               slices[i],
               starts[i],
               rate,
               TARGET
               ));
  end
  $display("perf_stream_slices: %0d streams, minimum %0.3f (%s), mean %0.3f lines per cycle",
           slices.size(), rate_min, worst, rate_sum / real'(slices.size()));
endtask
