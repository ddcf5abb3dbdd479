// Random reads, writes and stashes with backpressure on every AXI channel and reordered,
// interleaved R bursts. In every probed cycle each AXI input of the slice is changed alone between
// the clock edges, and no AXI output may follow it before the next edge.
localparam int AXI_INPUTS = 11;
localparam int AXI_OUTPUTS = 26;
localparam int unsigned COMB_CYCLES = 4000;  // probed cycles
localparam int unsigned RDATA_PATTERNS = 2;  // RDATA values tried per cycle
localparam int unsigned COMB_SHOWN = 8;  // unexplained output changes printed

// The trials start after the APB pins have moved, one time unit after the edge, and the last one
// ends well before the next edge.
localparam real COMB_START = 1.5;
localparam real COMB_SETTLE = 0.05;

int unsigned comb_trials[AXI_INPUTS];
int unsigned comb_hits[AXI_INPUTS][AXI_OUTPUTS];
int unsigned comb_unexplained;
int unsigned comb_missed;  // changes that did not reach the port
int unsigned comb_rvalid_cycles;
int unsigned comb_rready_low_cycles;

// INPUTS
// Indices follow the port list, as does the flip vector, whose top bits are AWREADY.
function automatic string axi_input_name(input int index);
  case (index)
    0: return "i_axi_awready";
    1: return "i_axi_wready";
    2: return "i_axi_bid";
    3: return "i_axi_bresp";
    4: return "i_axi_bvalid";
    5: return "i_axi_arready";
    6: return "i_axi_rid";
    7: return "i_axi_rdata";
    8: return "i_axi_rresp";
    9: return "i_axi_rlast";
    default: return "i_axi_rvalid";
  endcase
endfunction

function automatic int axi_input_width(input int index);
  case (index)
    2, 6: return AXI_ID_W;
    3, 8: return 2;
    7: return BEAT_W;
    default: return 1;
  endcase
endfunction

function automatic int axi_input_lsb(input int index);
  int lsb;
  lsb = 0;
  for (int k = index + 1; k < AXI_INPUTS; k++) lsb += axi_input_width(k);
  return lsb;
endfunction

// What the memory drives
function automatic logic [BEAT_W-1:0] axi_input_of_memory(input int index);
  case (index)
    0: return BEAT_W'(axi_awready);
    1: return BEAT_W'(axi_wready);
    2: return BEAT_W'(axi_bid);
    3: return BEAT_W'(axi_bresp);
    4: return BEAT_W'(axi_bvalid);
    5: return BEAT_W'(axi_arready);
    6: return BEAT_W'(axi_rid);
    7: return axi_rdata;
    8: return BEAT_W'(axi_rresp);
    9: return BEAT_W'(axi_rlast);
    default: return BEAT_W'(axi_rvalid);
  endcase
endfunction

// What the slice sees
function automatic logic [BEAT_W-1:0] axi_input_of_slice(input int index);
  case (index)
    0: return BEAT_W'(u_dut.i_axi_awready);
    1: return BEAT_W'(u_dut.i_axi_wready);
    2: return BEAT_W'(u_dut.i_axi_bid);
    3: return BEAT_W'(u_dut.i_axi_bresp);
    4: return BEAT_W'(u_dut.i_axi_bvalid);
    5: return BEAT_W'(u_dut.i_axi_arready);
    6: return BEAT_W'(u_dut.i_axi_rid);
    7: return u_dut.i_axi_rdata;
    8: return BEAT_W'(u_dut.i_axi_rresp);
    9: return BEAT_W'(u_dut.i_axi_rlast);
    default: return BEAT_W'(u_dut.i_axi_rvalid);
  endcase
endfunction

// OUTPUTS
function automatic string axi_output_name(input int index);
  case (index)
    0: return "o_axi_awid";
    1: return "o_axi_awaddr";
    2: return "o_axi_awlen";
    3: return "o_axi_awsize";
    4: return "o_axi_awburst";
    5: return "o_axi_awlock";
    6: return "o_axi_awcache";
    7: return "o_axi_awprot";
    8: return "o_axi_awqos";
    9: return "o_axi_awvalid";
    10: return "o_axi_wdata";
    11: return "o_axi_wstrb";
    12: return "o_axi_wlast";
    13: return "o_axi_wvalid";
    14: return "o_axi_bready";
    15: return "o_axi_arid";
    16: return "o_axi_araddr";
    17: return "o_axi_arlen";
    18: return "o_axi_arsize";
    19: return "o_axi_arburst";
    20: return "o_axi_arlock";
    21: return "o_axi_arcache";
    22: return "o_axi_arprot";
    23: return "o_axi_arqos";
    24: return "o_axi_arvalid";
    default: return "o_axi_rready";
  endcase
endfunction

function automatic logic [BEAT_W-1:0] axi_output_value(input int index);
  case (index)
    0: return BEAT_W'(axi_awid);
    1: return BEAT_W'(axi_awaddr);
    2: return BEAT_W'(axi_awlen);
    3: return BEAT_W'(axi_awsize);
    4: return BEAT_W'(axi_awburst);
    5: return BEAT_W'(axi_awlock);
    6: return BEAT_W'(axi_awcache);
    7: return BEAT_W'(axi_awprot);
    8: return BEAT_W'(axi_awqos);
    9: return BEAT_W'(axi_awvalid);
    10: return axi_wdata;
    11: return BEAT_W'(axi_wstrb);
    12: return BEAT_W'(axi_wlast);
    13: return BEAT_W'(axi_wvalid);
    14: return BEAT_W'(axi_bready);
    15: return BEAT_W'(axi_arid);
    16: return BEAT_W'(axi_araddr);
    17: return BEAT_W'(axi_arlen);
    18: return BEAT_W'(axi_arsize);
    19: return BEAT_W'(axi_arburst);
    20: return BEAT_W'(axi_arlock);
    21: return BEAT_W'(axi_arcache);
    22: return BEAT_W'(axi_arprot);
    23: return BEAT_W'(axi_arqos);
    24: return BEAT_W'(axi_arvalid);
    default: return BEAT_W'(axi_rready);
  endcase
endfunction

// Narrow inputs take every other value in turn. RDATA takes its inverse and a random value.
function automatic logic [BEAT_W-1:0] comb_new_value(input int index, input int unsigned trial,
                                                     input logic [BEAT_W-1:0] old_value);
  logic [LINE_BITS-1:0] noise;
  if (axi_input_width(index) < BEAT_W) return old_value ^ BEAT_W'(trial + 1);
  if (trial == 0) return ~old_value;
  noise = random_line();
  return old_value ^ (noise[BEAT_W-1:0] | BEAT_W'(1));
endfunction

function automatic int unsigned comb_trial_count(input int index);
  if (axi_input_width(index) < BEAT_W) return (1 << axi_input_width(index)) - 1;
  return RDATA_PATTERNS;
endfunction

// PROBE
// Changes each AXI input alone, lets the slice settle, compares every AXI output with its value
// before the change, and restores the input. An output that also moves with the input restored
// has changed for another reason, which the test reports apart.
task automatic comb_probe_cycle();
  logic [BEAT_W-1:0] held[AXI_OUTPUTS];
  logic [BEAT_W-1:0] old_value;
  logic [BEAT_W-1:0] new_value;
  logic [BEAT_W-1:0] seen;
  logic [BEAT_W-1:0] after;
  longint unsigned at;
  string input_name;
  string output_name;

  at = cycle;
  for (int o = 0; o < AXI_OUTPUTS; o++) held[o] = axi_output_value(o);
  if (axi_rvalid) comb_rvalid_cycles++;
  if (!axi_rready) comb_rready_low_cycles++;

  for (int i = 0; i < AXI_INPUTS; i++) begin
    input_name = axi_input_name(i);
    old_value  = axi_input_of_memory(i);
    for (int unsigned t = 0; t < comb_trial_count(i); t++) begin
      new_value   = comb_new_value(i, t, old_value);
      axi_in_flip = AXI_IN_W'(old_value ^ new_value) << axi_input_lsb(i);
      #(COMB_SETTLE);

      seen = axi_input_of_slice(i);
      if (seen != new_value) begin
        comb_missed++;
        if (comb_missed == 1)
          tb_error(
              $sformatf(
              "%s set to %0h in cycle %0d, but the slice sees %0h", input_name, new_value, at, seen
              ));
      end else begin
        comb_trials[i]++;
      end

      for (int o = 0; o < AXI_OUTPUTS; o++) begin
        after = axi_output_value(o);
        if (after != held[o]) begin
          output_name = axi_output_name(o);
          comb_hits[i][o]++;
          if (comb_hits[i][o] == 1)
            tb_error($sformatf(
                     "%s changed from %0h to %0h moved %s from %0h to %0h within cycle %0d",
                     input_name,
                     old_value,
                     new_value,
                     output_name,
                     held[o],
                     after,
                     at
                     ));
        end
      end

      axi_in_flip = '0;
      #(COMB_SETTLE);
      for (int o = 0; o < AXI_OUTPUTS; o++) begin
        after = axi_output_value(o);
        if (after != held[o]) begin
          output_name = axi_output_name(o);
          comb_unexplained++;
          if (comb_unexplained <= COMB_SHOWN)
            tb_error($sformatf(
                     "%s moved from %0h to %0h in cycle %0d with %s restored",
                     output_name,
                     held[o],
                     after,
                     at,
                     input_name
                     ));
          held[o] = after;
        end
      end
    end
  end
endtask

task automatic comb_report();
  string outputs;
  int unsigned changes;
  for (int i = 0; i < AXI_INPUTS; i++) begin
    outputs = "";
    changes = 0;
    for (int o = 0; o < AXI_OUTPUTS; o++) begin
      if (comb_hits[i][o] > 0)
        outputs = {outputs, $sformatf(" %s %0d", axi_output_name(o), comb_hits[i][o])};
      changes += comb_hits[i][o];
    end
    $display("axi_comb_paths: %s: %0d trials, %0d output changes%s", axi_input_name(i),
             comb_trials[i], changes, outputs);
    tb_check(comb_trials[i] > 0, $sformatf("%s was never changed", axi_input_name(i)));
  end
  $display(
      "axi_comb_paths: %0d cycles probed, RVALID high in %0d, RREADY low in %0d, %0d unexplained output changes",
      COMB_CYCLES, comb_rvalid_cycles, comb_rready_low_cycles, comb_unexplained);
  tb_check(comb_rvalid_cycles > 0, "RVALID never high in a probed cycle");
endtask

task automatic test_axi_comb_paths();
  bit full_size;
  int unsigned spread;
  int unsigned depth;

  full_size = SETS >= 2048;
  spread = full_size ? 512 : 16;
  depth = full_size ? 96 : 32;

  // TRAFFIC
  // Hot sets hold twice as many lines as ways, so that misses, evictions and write-backs keep the
  // AXI channels busy.
  for (int s = 0; s < 4; s++) for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < int'(spread); i++)
    hot_lines.push_back(line_at($urandom_range(SETS - 1), 100 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));
  set_backpressure(25);
  u_mem.rd_latency = 5;
  u_mem.wr_latency = 2;
  u_mem.lat_jitter = 40;
  start_traffic(1_000_000, depth);
  wait_cycles(200);

  // PROBED CYCLES
  // The second half sends first beats of other IDs ahead of second beats, which leaves bursts
  // half taken while other fill buffers are busy.
  for (int unsigned c = 0; c < COMB_CYCLES; c++) begin
    u_mem.first_beats_first = c >= COMB_CYCLES / 2;
    @(posedge clk);
    #(COMB_START);
    comb_probe_cycle();
  end
  u_mem.first_beats_first = 1'b0;
  stop_traffic();
  comb_report();

  quiescent_check();
  memory_check();
endtask
