// Write and stash classes of one credit each. With a single credit a class has one write in flight,
// so every credit return and every release of its write-data slot gates the next request. The
// checker holds each credit to its rule in every cycle, and this test adds the timing of the data
// against its request, stalls on the write-data channels, held completions and resets under
// traffic.

localparam int unsigned SINGLE_WRITES = 48;  // per class in the back-to-back phase
localparam int unsigned SINGLE_HOLD = 200;  // cycles a class keeps its completions held

// Per class, 0 for core writes and 1 for stashes
bit single_watch = 1'b0;
int unsigned single_waiting[2];  // accepted writes whose last beat has not been taken
int unsigned single_accepts[2];
int unsigned single_credits[2];
int unsigned single_commits[2];
int unsigned single_releases[2];
int unsigned single_ready_errors[2];  // ready high with no accepted write waiting for data
int unsigned single_early_cycles[2];  // data presented ahead of its request
int unsigned single_stall_cycles[2];  // data presented, ready low
int unsigned single_gap_cycles[2];  // write accepted, no beat presented
int unsigned single_cmp_before_data[2];
longint unsigned single_last_cmp[2];
longint unsigned single_last_release[2];
bit single_gap_open[2];
longint unsigned single_gap_min[2];
longint unsigned single_gap_max[2];
longint unsigned single_gap_sum[2];
int unsigned single_gap_count[2];
longint unsigned single_first_credit[2];  // since the last reset
longint unsigned single_first_accept[2];

function automatic void single_clear();
  for (int c = 0; c < 2; c++) begin
    single_accepts[c] = 0;
    single_credits[c] = 0;
    single_commits[c] = 0;
    single_releases[c] = 0;
    single_early_cycles[c] = 0;
    single_stall_cycles[c] = 0;
    single_gap_cycles[c] = 0;
    single_cmp_before_data[c] = 0;
    single_gap_min[c] = '1;
    single_gap_max[c] = 0;
    single_gap_sum[c] = 0;
    single_gap_count[c] = 0;
  end
endfunction

function automatic void single_note(input int c, input bit accept, input bit data_valid,
                                    input bit data_ready, input bit data_last, input bit complete,
                                    input bit credit, input bit release_now, input bit commit_now);
  longint unsigned later;
  if (data_ready && single_waiting[c] == 0 && !accept) single_ready_errors[c]++;
  if (data_valid && single_waiting[c] == 0 && !accept) single_early_cycles[c]++;
  if (data_valid && !data_ready) single_stall_cycles[c]++;
  if (!data_valid && single_waiting[c] > 0) single_gap_cycles[c]++;
  if (accept) begin
    single_accepts[c]++;
    single_waiting[c]++;
    if (single_first_accept[c] == 0) single_first_accept[c] = cycle;
  end
  if (data_valid && data_ready && data_last && single_waiting[c] > 0) single_waiting[c]--;
  if (complete) begin
    if (single_waiting[c] > 0) single_cmp_before_data[c]++;
    single_last_cmp[c] = cycle;
    single_gap_open[c] = 1'b1;
  end
  if (release_now) begin
    single_releases[c]++;
    single_last_release[c] = cycle;
  end
  if (commit_now) single_commits[c]++;
  if (credit) begin
    single_credits[c]++;
    if (single_first_credit[c] == 0) single_first_credit[c] = cycle;
    if (single_gap_open[c]) begin
      later = single_last_cmp[c] > single_last_release[c] ? single_last_cmp[c] :
          single_last_release[c];
      if (cycle - later < single_gap_min[c]) single_gap_min[c] = cycle - later;
      if (cycle - later > single_gap_max[c]) single_gap_max[c] = cycle - later;
      single_gap_sum[c] += cycle - later;
      single_gap_count[c]++;
      single_gap_open[c] = 1'b0;
    end
  end
endfunction

initial begin
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        single_waiting[c] = 0;
        single_gap_open[c] = 1'b0;
        single_first_credit[c] = 0;
        single_first_accept[c] = 0;
        single_last_cmp[c] = 0;
        single_last_release[c] = 0;
      end
    end else if (single_watch) begin
      single_note(0,
                  creq_valid && creq_ready && creq_opcode inside {OPC_WRITE_FULL, OPC_WRITE_PART},
                  cwd_valid, cwd_ready, cwd_last, ccmp_valid && ccmp_ready, crd_wb,
                  slot_release && slot_release_cls == CLS_WB,
                  commit.valid && !commit.ret && commit.op.cls == CLS_WB);
      single_note(1,
                  sreq_valid && sreq_ready && sreq_opcode inside {OPC_WRITE_FULL, OPC_WRITE_PART},
                  swd_valid, swd_ready, swd_last, scmp_valid && scmp_ready, crd_st,
                  slot_release && slot_release_cls == CLS_ST,
                  commit.valid && !commit.ret && commit.op.cls == CLS_ST);
    end
  end
end

function automatic string single_name(input int c);
  return c == 0 ? "WB" : "ST";
endfunction

// Prints the counts of a phase and checks one accepted write, one credit, one commit and one slot
// release per request of each class.
task automatic single_phase_check(input string phase, input int unsigned expected[2]);
  for (int c = 0; c < 2; c++) begin
    $display(
        "one_credit_slots: %s %s: %0d accepted, %0d credits, %0d commits, %0d releases, %0d cycles of data ahead of its request, %0d stalled, %0d without a beat, %0d completions before the data, credit %0d to %0d cycles (mean %0d) after the later of completion and release",
        phase, single_name(c), single_accepts[c], single_credits[c], single_commits[c],
        single_releases[c], single_early_cycles[c], single_stall_cycles[c], single_gap_cycles[c],
        single_cmp_before_data[c], single_gap_count[c] > 0 ? single_gap_min[c] : 0,
        single_gap_max[c],
        single_gap_count[c] > 0 ? single_gap_sum[c] / longint'(single_gap_count[c]) : 0);
    tb_check(
        single_accepts[c] == expected[c] && single_credits[c] == expected[c] &&
                 single_commits[c] == expected[c] && single_releases[c] == expected[c],
        $sformatf(
        "%s: %s class accepted %0d, returned %0d credits, committed %0d and released %0d slots, expected %0d of each",
        phase,
        single_name(
            c
        ),
        single_accepts[c],
        single_credits[c],
        single_commits[c],
        single_releases[c],
        expected[c]
        ));
  end
  tb_check(u_core.wb_credits == WB_CREDITS && u_stash.st_credits == ST_CREDITS, $sformatf(
           "%s: requester holds %0d WB and %0d ST credits at the end",
           phase,
           u_core.wb_credits,
           u_stash.st_credits
           ));
  tb_check(single_ready_errors[0] == 0 && single_ready_errors[1] == 0, $sformatf(
           "%s: write data ready high with no accepted write waiting for data, %0d WB and %0d ST cycles",
           phase,
           single_ready_errors[0],
           single_ready_errors[1]
           ));
endtask

// Lines of the phases, each written by one class only, so the shadow gives its value.
logic [LINE_W-1:0] single_core_hits[$];
logic [LINE_W-1:0] single_stash_hits[$];
logic [LINE_W-1:0] single_read_lines[$];
logic [LINE_W-1:0] single_touched[$];
int unsigned single_fresh = 0;

// One write on a class: kind 0 full-line hit, 1 partial hit, 2 full-line miss, 3 partial miss.
task automatic single_write(input int c, input int unsigned kind, output int unsigned id);
  logic [LINE_W-1:0] line;
  single_fresh++;
  if (kind < 2 && c == 0) line = single_core_hits[$urandom_range(single_core_hits.size()-1)];
  else if (kind < 2) line = single_stash_hits[$urandom_range(single_stash_hits.size()-1)];
  else line = line_at((c == 0 ? 8 : 12) + single_fresh % 4, 400 + single_fresh);
  single_touched.push_back(line);
  if (c == 0 && kind % 2 == 0) core_write(line, random_line(), '0, id, SRC_W'(single_fresh % 4));
  else if (c == 0)
    core_write_part(line, random_line(), random_be(), '0, id, SRC_W'(single_fresh % 4));
  else stash_write(line, random_line(), random_be(), kind % 2 == 0, '0, 1'b0, '0, id);
endtask

// Sends the writes of both classes and reads of resident lines together, and waits for all.
task automatic single_traffic(input int unsigned writes, input bit reads);
  int unsigned core_ids [$];
  int unsigned stash_ids[$];
  int unsigned id;
  for (int unsigned n = 0; n < writes; n++) begin
    single_write(0, n % 4, id);
    core_ids.push_back(id);
    single_write(1, (n + 1) % 4, id);
    stash_ids.push_back(id);
    if (reads && n % 3 == 0) begin
      core_read(single_read_lines[$urandom_range(single_read_lines.size()-1)], '0, id);
      core_ids.push_back(id);
    end
  end
  foreach (core_ids[i]) wait_core(core_ids[i], STATUS_OK, "core request at one credit");
  foreach (stash_ids[i]) wait_stash(stash_ids[i], STATUS_OK, "stash at one credit");
endtask

task automatic single_read_back(input string what);
  foreach (single_touched[i]) expect_line(single_touched[i], '0, what);
  single_touched.delete();
endtask

task automatic single_data_timing(input string what, input int unsigned lead, input bit same,
                                  input int unsigned lag);
  int unsigned expected[2];
  u_core.wd_lead = lead;
  u_stash.wd_lead = lead;
  u_core.wd_same_cycle = same;
  u_stash.wd_same_cycle = same;
  u_core.wd_lag = lag;
  u_stash.wd_lag = lag;
  single_clear();
  single_traffic(8, 1'b1);
  wait_quiet(30);
  expected = '{8, 8};
  single_phase_check(what, expected);
  if (lead > 0)
    tb_check(single_early_cycles[0] > 0 && single_early_cycles[1] > 0, $sformatf(
             "%s: no write data presented ahead of its request", what));
  u_core.wd_lead = 0;
  u_stash.wd_lead = 0;
  u_core.wd_same_cycle = 1'b1;
  u_stash.wd_same_cycle = 1'b1;
  u_core.wd_lag = 0;
  u_stash.wd_lag = 0;
  single_read_back(what);
endtask

// Holds the completions of one class. Exactly one request of that class goes in and commits, no
// credit of the class comes back, and the other classes keep going.
task automatic single_held_completions(input int c);
  int unsigned ids[$];
  int unsigned other_ids[$];
  int unsigned id;
  int unsigned expected[2];
  string what;
  what = $sformatf("%s completions held", single_name(c));
  single_clear();
  if (c == 0) u_core.cmp_stall_pct = 100;
  else u_stash.cmp_stall_pct = 100;
  for (int n = 0; n < 3; n++) begin
    single_write(c, n % 2, id);
    ids.push_back(id);
  end
  for (int n = 0; n < 4; n++) begin
    single_write(1 - c, n % 4, id);
    if (c == 0) wait_stash(id, STATUS_OK, $sformatf("%s: stash", what));
    else wait_core(id, STATUS_OK, $sformatf("%s: core write", what));
    expect_line(single_read_lines[n], '0, what);
  end
  wait_cycles(SINGLE_HOLD);
  tb_check(single_accepts[c] == 1 && single_commits[c] == 1 && single_credits[c] == 0, $sformatf(
           "%s: %0d accepted, %0d committed and %0d credits back, expected 1, 1 and 0",
           what,
           single_accepts[c],
           single_commits[c],
           single_credits[c]
           ));
  tb_check(single_accepts[1-c] == 4 && single_credits[1-c] == 4, $sformatf(
           "%s: the other class accepted %0d and got %0d credits back, expected 4",
           what,
           single_accepts[1-c],
           single_credits[1-c]
           ));
  u_core.cmp_stall_pct  = 0;
  u_stash.cmp_stall_pct = 0;
  foreach (ids[i]) begin
    if (c == 0) wait_core(ids[i], STATUS_OK, what);
    else wait_stash(ids[i], STATUS_OK, what);
  end
  wait_quiet(30);
  expected[c]   = 3;
  expected[1-c] = 4;
  single_phase_check(what, expected);
  single_read_back(what);
endtask

// Resets the slice in one of three states of the write classes, then sends a write and a stash
// that are queued before the first credits return. Each must be accepted in the cycle after the
// first credit of its class, and each class must hold exactly its one credit afterwards.
task automatic single_reset_round(input int unsigned round);
  logic [LINE_W-1:0] core_line;
  logic [LINE_W-1:0] stash_line;
  int unsigned core_id;
  int unsigned stash_id;
  longint unsigned limit;
  int unsigned id;
  string what;
  what = $sformatf("reset round %0d", round);

  // TRAFFIC BEFORE THE RESET
  case (round)
    0: begin
      // write data still to come
      u_core.wd_lag  = 60;
      u_stash.wd_lag = 60;
      for (int n = 0; n < 4; n++) begin
        single_write(0, n, id);
        single_write(1, n, id);
      end
      limit = cycle + 1000;
      while (!(single_waiting[0] > 0 && single_waiting[1] > 0) && cycle < limit) @(posedge clk);
      tb_check(cycle < limit, $sformatf("%s: no write waiting for its data", what));
      wait_cycles(5);
    end
    1: begin
      // completions held, credits not back
      u_core.cmp_stall_pct  = 100;
      u_stash.cmp_stall_pct = 100;
      single_clear();
      for (int n = 0; n < 4; n++) begin
        single_write(0, n, id);
        single_write(1, n, id);
      end
      limit = cycle + 1000;
      while (!(single_commits[0] > 0 && single_commits[1] > 0) && cycle < limit) @(posedge clk);
      tb_check(cycle < limit, $sformatf("%s: no write committed", what));
      wait_cycles(60);
    end
    default: begin
      // random traffic with data ahead of its request and backpressure everywhere
      u_core.wd_lead  = 6;
      u_stash.wd_lead = 6;
      set_backpressure(30);
      start_traffic(100_000, 12);
      wait_cycles(500);
      stop_traffic();
    end
  endcase

  // RESET
  u_core.req_gap_pct  = 0;
  u_stash.req_gap_pct = 0;
  reset_dut(3 + round);
  set_backpressure(0);
  u_core.wd_lag   = 0;
  u_stash.wd_lag  = 0;
  u_core.wd_lead  = 0;
  u_stash.wd_lead = 0;
  shadow.delete();
  single_touched.delete();

  // FIRST ACCESS AFTER RESET
  single_clear();
  core_line  = line_at(9, 900 + round);
  stash_line = line_at(13, 900 + round);
  core_write(core_line, random_line(), '0, core_id);
  stash_write(stash_line, random_line(), '1, 1'b1, '0, 1'b0, '0, stash_id);
  wait_core(core_id, STATUS_OK, $sformatf("%s: first write", what));
  wait_stash(stash_id, STATUS_OK, $sformatf("%s: first stash", what));
  for (int c = 0; c < 2; c++)
    tb_check(single_first_credit[c] != 0 && single_first_accept[c] == single_first_credit[c] + 1,
             $sformatf(
             "%s: first %s request accepted in cycle %0d, first credit in cycle %0d",
             what,
             single_name(
                 c
             ),
             single_first_accept[c],
             single_first_credit[c]
             ));
  $display(
      "one_credit_slots: %s: first WB credit %0d and first ST credit %0d cycles after the reset, each request accepted %0d and %0d cycles after it",
      what, single_first_credit[0] - release_cycle, single_first_credit[1] - release_cycle,
      single_first_accept[0] - single_first_credit[0],
      single_first_accept[1] - single_first_credit[1]);
  wait_quiet(30);
  tb_check(credit_pulses[1] == WB_CREDITS + 1 && credit_pulses[2] == ST_CREDITS + 1, $sformatf(
           "%s: %0d WB and %0d ST credits returned after the reset, expected %0d and %0d",
           what,
           credit_pulses[1],
           credit_pulses[2],
           WB_CREDITS + 1,
           ST_CREDITS + 1
           ));
  expect_line(core_line, '0, $sformatf("%s: first write", what));
  expect_line(stash_line, '0, $sformatf("%s: first stash", what));

  // traffic resumes on the lines written after the reset
  foreach (single_core_hits[i]) write_line(single_core_hits[i], random_line(), '0);
  foreach (single_stash_hits[i]) begin
    stash_write(single_stash_hits[i], random_line(), '1, 1'b1, '0, 1'b0, '0, id);
    wait_stash(id, STATUS_OK, $sformatf("%s: stash after the reset", what));
  end
  foreach (single_read_lines[i]) write_line(single_read_lines[i], random_line(), '0);
  single_traffic(16, 1'b1);
  wait_quiet(30);
  single_read_back(what);
  quiescent_check();
endtask

task automatic test_one_credit_slots();
  int unsigned expected[2];

  if (WB_CREDITS != 1 || ST_CREDITS != 1) begin
    tb_error($sformatf(
             "needs one WB and one ST credit, built with %0d and %0d", WB_CREDITS, ST_CREDITS));
    return;
  end
  set_ctrl(1'b1, STASH_LLC);

  // RESIDENT LINES
  for (int s = 0; s < 4; s++) begin
    single_core_hits.push_back(line_at(s, 1));
    single_core_hits.push_back(line_at(s, 2));
    single_stash_hits.push_back(line_at(s + 4, 1));
    single_stash_hits.push_back(line_at(s + 4, 2));
    single_read_lines.push_back(line_at(s, 3));
    single_read_lines.push_back(line_at(s + 4, 3));
  end
  foreach (single_core_hits[i]) write_line(single_core_hits[i], random_line(), '0);
  foreach (single_stash_hits[i]) write_line(single_stash_hits[i], random_line(), '0);
  foreach (single_read_lines[i]) write_line(single_read_lines[i], random_line(), '0);
  wait_quiet(30);
  single_watch = 1'b1;

  // BACK TO BACK
  single_clear();
  single_traffic(SINGLE_WRITES, 1'b1);
  wait_quiet(30);
  expected = '{SINGLE_WRITES, SINGLE_WRITES};
  single_phase_check("back to back", expected);
  single_read_back("back to back");

  // DATA BEFORE, WITH AND AFTER ITS REQUEST
  single_data_timing("data 1 cycle ahead", 1, 1'b1, 0);
  single_data_timing("data 3 cycles ahead", 3, 1'b1, 0);
  single_data_timing("data 9 cycles ahead", 9, 1'b1, 0);
  single_data_timing("data with its request", 0, 1'b1, 0);
  single_data_timing("data 1 cycle after", 0, 1'b0, 0);
  single_data_timing("data 3 cycles after", 0, 1'b0, 2);
  single_data_timing("data 8 cycles after", 0, 1'b0, 7);
  single_data_timing("data 41 cycles after", 0, 1'b0, 40);

  // STALLS ON THE WRITE-DATA CHANNELS
  single_clear();
  u_core.wd_gap_pct = 60;
  u_stash.wd_gap_pct = 60;
  u_core.rsp_stall_pct = 30;
  u_core.cmp_stall_pct = 30;
  u_stash.cmp_stall_pct = 30;
  u_core.req_gap_pct = 20;
  u_stash.req_gap_pct = 20;
  single_traffic(32, 1'b1);
  set_backpressure(0);
  wait_quiet(30);
  expected = '{32, 32};
  single_phase_check("write data stalled", expected);
  tb_check(single_gap_cycles[0] > 0 && single_gap_cycles[1] > 0,
           "write data stalled: no cycle without a beat while a write waited for its data");
  single_read_back("write data stalled");

  // COMPLETIONS HELD
  single_held_completions(0);
  single_held_completions(1);

  // RESETS UNDER TRAFFIC
  for (int s = 8; s < 16; s++) begin
    for (int i = 0; i < WAYS + 1; i++) hot_lines.push_back(line_at(s, 600 + i));
  end
  traffic_pids.push_back('0);
  for (int round = 0; round < 3; round++) single_reset_round(round);

  single_watch = 1'b0;
  quiescent_check();
  memory_check();
endtask
