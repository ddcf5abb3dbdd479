// The RD class gets weight 1 against 15 for each of WB, ST and MT, with the RD, WB and ST classes
// kept waiting by reads, full-line writes and stashes that hit on distinct lines. Without the
// urgency rule a read would wait about 16 x 46 picks. Each request's wait from acceptance to its
// first issue must stay within the issue bound of the specification, and some reads must wait past
// the urgency threshold so that the bound is what holds them. The second test adds back-to-back
// maintenance walks, so that the MT class waits as well and the checker holds each walk to the
// completion bound of the register map.

// STARVATION MONITOR
// Kept at module scope, because the load and the monitor run in forked processes.
localparam int unsigned STARVE_CLASSES = 3;
localparam int unsigned STARVE_URGENT = 128;
localparam int unsigned STARVE_P0_TO_P4 = 4;
// The specification gives no figure for the cycles from acceptance to the first eligible cycle,
// so the test allows 4 for them and for the pick ahead of the issue.
localparam int unsigned STARVE_SLACK = 4;
longint unsigned starve_measured[logic [REQ_KEY_W-1:0]];
longint unsigned starve_wait_max[STARVE_CLASSES];
longint unsigned starve_wait_sum[STARVE_CLASSES];
int unsigned starve_issues[STARVE_CLASSES];
int unsigned starve_urgent[STARVE_CLASSES];
logic [LINE_W-1:0] starve_lines[STARVE_CLASSES][$];
bit starve_stop;

// Counts the first commit record of each accepted request, four cycles after its issue.
function automatic void note_starve(input commit_t c);
  logic [REQ_KEY_W-1:0] key;
  longint unsigned wait_now;
  int k;
  if (!(c.op.cls inside {CLS_RD, CLS_WB, CLS_ST})) return;
  key = req_key(c.op.cls, c.op.src, c.op.rtag);
  if (!accept_cycle.exists(key)) return;
  if (starve_measured.exists(key) && starve_measured[key] == accept_cycle[key]) return;
  starve_measured[key] = accept_cycle[key];
  k = int'(c.op.cls);
  wait_now = cycle - accept_cycle[key] - longint'(STARVE_P0_TO_P4);
  starve_issues[k]++;
  starve_wait_sum[k] += wait_now;
  if (wait_now > starve_wait_max[k]) starve_wait_max[k] = wait_now;
  if (wait_now > longint'(STARVE_URGENT)) starve_urgent[k]++;
endfunction

// Requests go round the lines of their class, so no two requests in the ingress share a line and
// none waits for an older one of its line.
task automatic run_starve_load();
  int unsigned next[STARVE_CLASSES];
  next = '{0, 0, 0};
  while (!starve_stop) begin
    if (u_core.queued_reads() < 4) begin
      u_core.send(OPC_READ, addr_of(starve_lines[0][next[0]]), '0, '0, '0, SRC_W'(next[0] % 4), -1,
                  0, last_id);
      next[0] = (next[0] + 1) % starve_lines[0].size();
    end
    if (u_core.wb_q.size() < 4) begin
      u_core.send(OPC_WRITE_FULL, addr_of(starve_lines[1][next[1]]), random_line(), '1, '0,
                  SRC_W'(next[1] % 4), -1, 0, last_id);
      next[1] = (next[1] + 1) % starve_lines[1].size();
    end
    if (u_stash.req_q.size() < 4) begin
      u_stash.send(OPC_WRITE_FULL, addr_of(starve_lines[2][next[2]]), random_line(), '1, '0,
                   SRC_W'(next[2] % 4), -1, 1'b0, '0, 0, last_id);
      next[2] = (next[2] + 1) % starve_lines[2].size();
    end
    @(posedge clk);
  end
endtask

task automatic run_starve_monitor();
  while (!starve_stop) begin
    @(posedge clk);
    if (commit.valid) note_starve(commit);
  end
endtask

task automatic run_starvation(input bit with_walks);
  localparam logic [15:0] WEIGHTS = 16'hFFF1;  // MT, ST and WB 15, RD 1
  localparam longint unsigned RUN_CYCLES = 20_000;
  logic [LINE_W-1:0] unused;
  longint unsigned end_at;
  logic [31:0] status;

  // every way of every set holds a line of one class, so every request hits
  for (int s = 0; s < SETS; s++) begin
    starve_lines[0].push_back(line_at(s, 3800));
    starve_lines[0].push_back(line_at(s, 3801));
    starve_lines[1].push_back(line_at(s, 3802));
    starve_lines[2].push_back(line_at(s, 3803));
  end
  for (int k = 0; k < int'(STARVE_CLASSES); k++) begin
    foreach (starve_lines[k][i])
    u_core.send(OPC_WRITE_FULL, addr_of(starve_lines[k][i]), random_line(), '1, '0, '0, -1, 0,
                last_id);
    starve_wait_max[k] = 0;
    starve_wait_sum[k] = 0;
    starve_issues[k]   = 0;
    starve_urgent[k]   = 0;
  end
  u_core.wait_idle();
  unused = line_at(0, 3900);
  reg_write(REG_ARB_WEIGHT, 32'(WEIGHTS));

  starve_stop = 1'b0;
  fork
    run_starve_load();
    run_starve_monitor();
  join_none

  // back-to-back walks that match nothing keep the MT class waiting
  wait_cycles(200);
  end_at = cycle + RUN_CYCLES;
  while (cycle < end_at) begin
    if (with_walks) begin
      maint_start(1'b0, 1'b0, '0, unused, unused);
      maint_wait(status);
    end else begin
      @(posedge clk);
    end
  end
  starve_stop = 1'b1;
  u_core.wait_idle();
  u_stash.wait_idle();

  for (int k = 0; k < int'(STARVE_CLASSES); k++) begin
    $display(
        "ingress_starvation: class %0d: %0d requests, wait to issue mean %0.1f, most %0d cycles, %0d past %0d (bound %0d)",
        k, starve_issues[k],
        starve_issues[k] == 0 ? 0.0 : real'(starve_wait_sum[k]) / real'(starve_issues[k]),
        starve_wait_max[k], starve_urgent[k], STARVE_URGENT, ISSUE_BOUND);
    tb_check(starve_issues[k] > 0, $sformatf("class %0d never issued", k));
    tb_check(starve_wait_max[k] <= longint'(ISSUE_BOUND) + longint'(STARVE_SLACK), $sformatf(
             "class %0d waited %0d cycles to issue, bound %0d", k, starve_wait_max[k], ISSUE_BOUND
             ));
  end
  tb_check(starve_urgent[0] > 0, "no read waited past the urgency threshold");
  reg_write(REG_ARB_WEIGHT, 32'h0000_1224);
  quiescent_check();
endtask

task automatic test_ingress_starvation();
  run_starvation(1'b0);
endtask

task automatic test_maint_bound_urgent();
  run_starvation(1'b1);
endtask
