// R beats that wait in the memory input stage for a busy fill buffer, and beats that pass them.

// READ BOOKKEEPING
logic [LINE_W-1:0] rstage_lines[$];
int unsigned rstage_ids[$];
bit rstage_err[logic [LINE_W-1:0]];  // lines whose fill carries an RRESP error
int unsigned rstage_weak;  // same-ID bursts that could not be opened while the readers waited
int unsigned rstage_early_falls;  // RREADY falls without a beat taken in the cycle before
int unsigned rstage_refused;  // cycles with RVALID high and RREADY low

task automatic rstage_read(input logic [LINE_W-1:0] line, input int unsigned readers);
  int unsigned id;
  for (int r = 0; r < readers; r++) begin
    core_read(line, '0, id, SRC_W'(r));
    rstage_ids.push_back(id);
    rstage_lines.push_back(line);
  end
endtask

// Every read gets its own line from the memory image, or ERR with zero data after an RRESP error.
task automatic rstage_check(input string what);
  logic [1:0] expected;
  logic [LINE_W-1:0] line;
  foreach (rstage_ids[n]) begin
    line = rstage_lines[n];
    expected = rstage_err.exists(line) ? STATUS_ERR : STATUS_OK;
    wait_core(rstage_ids[n], expected, $sformatf("%s, line %h", what, line));
    if (expected == STATUS_ERR)
      tb_check(u_core.result_data(rstage_ids[n]) == '0, $sformatf(
               "%s, line %h: data not zero after an RRESP error", what, line));
    else
      tb_check(u_core.result_data(rstage_ids[n]) == shadow_of(line), $sformatf(
               "%s, line %h: data of another line or burst", what, line));
  end
  rstage_ids.delete();
  rstage_lines.delete();
  rstage_err.delete();
endtask

// MEMORY QUEUE LOOKUPS

// Position of the open burst of a line in the memory's read queue, or -1.
function automatic int rstage_burst(input logic [LINE_W-1:0] line);
  foreach (u_mem.rq[i]) if (u_mem.rq[i].line == line) return i;
  return -1;
endfunction

// Next open burst of an ID after a position, or -1.
function automatic int rstage_next_of(input int id, input int after);
  foreach (u_mem.rq[i]) if (i > after && int'(u_mem.rq[i].id) == id) return i;
  return -1;
endfunction

// Oldest burst of an ID that has a second burst open, or the oldest burst when none has.
function automatic int rstage_pair_head();
  foreach (u_mem.rq[i]) if (rstage_next_of(int'(u_mem.rq[i].id), i) >= 0) return i;
  return 0;
endfunction

task automatic rstage_wait_ars(input int unsigned count, input string what);
  longint unsigned limit;
  limit = cycle + 4000;
  while (u_mem.reads_in_flight() < count && cycle < limit) @(posedge clk);
  tb_check(u_mem.reads_in_flight() >= count, $sformatf(
           "%s: %0d of %0d read bursts issued", what, u_mem.reads_in_flight(), count));
endtask

task automatic rstage_wait_gone(input logic [LINE_W-1:0] line, input string what);
  longint unsigned limit;
  limit = cycle + 4000;
  while (rstage_burst(line) >= 0 && cycle < limit) @(posedge clk);
  tb_check(rstage_burst(line) < 0, $sformatf("%s: burst of line %h not taken", what, line));
endtask

task automatic rstage_drain(input string what);
  longint unsigned limit;
  limit = cycle + 4000;
  while ((u_mem.r_script.size() > 0 || axi_rvalid) && cycle < limit) @(posedge clk);
  tb_check(u_mem.r_script.size() == 0 && !axi_rvalid, $sformatf(
           "%s: %0d scripted R beats not taken", what, u_mem.r_script.size()));
endtask

// Opens a second burst of an ID by a new miss once the first has closed its tracker. This is
// needed only with 16 trackers or fewer, where the open bursts are the last TRACKERS ARs with one
// burst per read ID. The rotation then gives the new miss the ID of the oldest, which is the one
// freed, while every other ID stays held. Where the tracker does not close while its readers wait,
// the response channel is let go until the AR is seen, and the case then runs without a busy fill
// buffer.
task automatic rstage_reuse(input logic [LINE_W-1:0] line, input int id, input int unsigned readers,
                            input string what);
  longint unsigned limit;
  rstage_read(line, readers);
  limit = cycle + 1000;
  while (rstage_burst(line) < 0 && cycle < limit) @(posedge clk);
  if (rstage_burst(line) < 0) begin
    $display("tb_top: %s: no AR for line %h while the readers of ID %0d waited", what, line, id);
    rstage_weak++;
    u_core.rsp_stall_pct = 0;
    rstage_wait_ars(1, what);
    u_core.rsp_stall_pct = 100;
  end
  tb_check(rstage_burst(line) >= 0 && int'(u_mem.rq[rstage_burst(line)].id) == id, $sformatf(
           "%s: line %h was not read with the freed ID %0d", what, line, id));
endtask

// RREADY FALLS
task automatic rstage_watch_rready();
  logic ready_before;
  logic taken_before;
  ready_before = 1'b0;
  taken_before = 1'b0;
  forever begin
    @(posedge clk);
    if (rst_n && ready_before && !axi_rready && !taken_before) rstage_early_falls++;
    if (rst_n && axi_rvalid && !axi_rready) rstage_refused++;
    ready_before = rst_n && axi_rready;
    taken_before = axi_rvalid && axi_rready;
  end
endtask

// SAME-ID FILLS BACK TO BACK

// Burst k of one ID fills its buffer while the response channel is stalled, then both beats of
// burst k+1 of that ID come, followed by bursts of other IDs. With pass_first the other bursts
// come between the two beats of k+1.
task automatic rstage_same_id(input int unsigned base, input bit pass_first);
  int unsigned count;
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] next_line;
  logic [LINE_W-1:0] others[$];
  bit seen[1<<AXI_ID_W];
  int head;
  int id;
  int pos;
  string what;

  what = pass_first ? "same ID, other IDs between the beats" : "same ID, beats back to back";
  count = (TRACKERS > 16) ? 32 : TRACKERS;
  u_mem.r_scripted = 1'b1;
  u_core.rsp_stall_pct = 100;

  // OPEN BURSTS
  for (int n = 0; n < int'(count); n++) lines.push_back(line_at(n, base));
  foreach (lines[n]) rstage_read(lines[n], 1);
  rstage_wait_ars(count, what);
  head = rstage_pair_head();
  first_line = u_mem.rq[head].line;
  id = int'(u_mem.rq[head].id);
  pos = rstage_next_of(id, head);
  rstage_read(first_line, 2);
  if (pos >= 0) begin
    next_line = u_mem.rq[pos].line;
    rstage_read(next_line, 1);
  end
  seen[id] = 1'b1;
  foreach (u_mem.rq[i]) begin
    if (!seen[u_mem.rq[i].id] && others.size() < 4) begin
      seen[u_mem.rq[i].id] = 1'b1;
      others.push_back(u_mem.rq[i].line);
    end
  end

  // FIRST FILL WITH ITS READERS STALLED
  repeat (20) @(posedge clk);
  u_mem.r_script = '{first_line, first_line};
  rstage_wait_gone(first_line, what);

  // SECOND BURST OF THE ID
  if (pos < 0) begin
    next_line = line_at(count, base);
    rstage_reuse(next_line, id, 2, what);
  end

  // BEATS INTO THE STAGE
  u_mem.r_script.push_back(next_line);
  if (!pass_first) u_mem.r_script.push_back(next_line);
  foreach (others[n]) begin
    u_mem.r_script.push_back(others[n]);
    u_mem.r_script.push_back(others[n]);
  end
  if (pass_first) u_mem.r_script.push_back(next_line);
  repeat (150) @(posedge clk);
  u_core.rsp_stall_pct = 0;
  rstage_drain(what);
  u_mem.r_scripted = 1'b0;
  rstage_check(what);
  $display("tb_top: %s: ID %0d, %0d R cycles refused so far", what, id, rstage_refused);
  wait_quiet(20);
endtask

// RRESP ERROR ON THE BURST AFTER A GOOD ONE

// Beats go as k0, j0, k1, e0 (SLVERR), e1, j1, where k and e are bursts k and k+1 of one ID and j
// a burst of another ID. Where the configuration cannot hold k and k+1 open together, e is opened
// after k has closed.
task automatic rstage_error_order(input int unsigned base, input bit stall);
  int unsigned count;
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] err_line;
  logic [LINE_W-1:0] other_line;
  logic [31:0] errors_before;
  int head;
  int id;
  int other_id;
  int pos;
  string what;

  what  = stall ? "RRESP error with the response channel stalled" : "RRESP error";
  count = (TRACKERS > 16) ? 32 : TRACKERS;
  reg_read(REG_AXI_RD_ERR_COUNT, errors_before);
  u_mem.r_scripted = 1'b1;

  // OPEN BURSTS
  for (int n = 0; n < int'(count); n++) lines.push_back(line_at(n, base));
  foreach (lines[n]) rstage_read(lines[n], 1);
  rstage_wait_ars(count, what);
  head = rstage_pair_head();
  first_line = u_mem.rq[head].line;
  id = int'(u_mem.rq[head].id);
  pos = rstage_next_of(id, head);
  other_line = '0;
  other_id = -1;
  foreach (u_mem.rq[i]) begin
    if (int'(u_mem.rq[i].id) != id) begin
      other_line = u_mem.rq[i].line;
      other_id   = int'(u_mem.rq[i].id);
      break;
    end
  end
  rstage_read(first_line, 1);
  if (stall) u_core.rsp_stall_pct = 100;
  repeat (20) @(posedge clk);

  // BEATS
  if (pos >= 0) begin
    err_line = u_mem.rq[pos].line;
    rstage_read(err_line, 1);
    rstage_err[err_line] = 1'b1;
    u_mem.rd_err_first_lines[err_line] = 1'b1;
    repeat (20) @(posedge clk);
    u_mem.r_script = '{first_line, other_line, first_line, err_line, err_line, other_line};
  end else begin
    u_mem.r_script = '{first_line, other_line, first_line};
    rstage_wait_gone(first_line, what);
    err_line = line_at(count, base);
    rstage_err[err_line] = 1'b1;
    u_mem.rd_err_first_lines[err_line] = 1'b1;
    rstage_reuse(err_line, id, 2, what);
    u_mem.r_script = '{err_line, err_line, other_line};
  end
  if (stall) begin
    repeat (100) @(posedge clk);
    u_core.rsp_stall_pct = 0;
  end
  rstage_drain(what);
  u_mem.r_scripted = 1'b0;
  rstage_check(what);
  $display("tb_top: %s: ID %0d and ID %0d, %0d R cycles refused so far", what, id, other_id,
           rstage_refused);
  u_mem.rd_err_first_lines.delete(err_line);
  u_apb.read_check(REG_AXI_RD_ERR_COUNT, errors_before + 1, '1, "AXI_RD_ERR_COUNT");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_RD));
  wait_quiet(20);
  expect_line(err_line, '0, "line read again after its RRESP error");
  expect_line(first_line, '0, "line filled just before the RRESP error");
endtask

// ALL IDS, FIRST BEATS AHEAD

// Every read ID in use at once, first beats of all ready bursts before any second beat, with the
// response channel stalled while later bursts of the same IDs arrive.
task automatic rstage_all_ids(input int unsigned base, input int unsigned rounds);
  int unsigned count;
  int unsigned open_now;
  int unsigned ids_used;
  bit seen[1<<AXI_ID_W];

  count = (TRACKERS > 16) ? TRACKERS : TRACKERS + TRACKERS / 2;
  open_now = (count < TRACKERS) ? count : TRACKERS;
  u_mem.r_scripted = 1'b0;
  u_mem.interleave = 1'b1;
  u_mem.first_beats_first = 1'b1;
  u_mem.reorder = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    u_mem.hold_r = 1'b1;
    u_core.rsp_stall_pct = 100;
    for (int n = 0; n < int'(count); n++)
    rstage_read(line_at(n % SETS, base + round * 4 + n / SETS), (n % 4 == 0) ? 2 : 1);
    rstage_wait_ars(open_now, "all IDs");
    foreach (seen[i]) seen[i] = 1'b0;
    ids_used = 0;
    foreach (u_mem.rq[i]) begin
      if (!seen[u_mem.rq[i].id]) ids_used++;
      seen[u_mem.rq[i].id] = 1'b1;
    end
    tb_check(ids_used == ((TRACKERS < 16) ? TRACKERS : 16), $sformatf(
             "all IDs: %0d read IDs in use", ids_used));
    u_mem.hold_r = 1'b0;
    repeat (300) @(posedge clk);
    u_core.rsp_stall_pct = 0;
    rstage_check("all IDs");
  end
  u_mem.interleave = 1'b0;
  u_mem.first_beats_first = 1'b0;
  u_mem.reorder = 1'b0;
  wait_quiet(20);
endtask

task automatic test_corner_r_stage();
  rstage_weak = 0;
  rstage_early_falls = 0;
  u_core.keep_results = 1'b1;
  fork
    rstage_watch_rready();
  join_none

  rstage_same_id(200, 1'b0);
  rstage_same_id(210, 1'b1);
  rstage_error_order(220, 1'b0);
  rstage_error_order(230, 1'b1);
  rstage_all_ids(240, 3);

  $display("tb_top: same-ID bursts opened only after the response channel was let go: %0d",
           rstage_weak);
  $display("tb_top: R cycles refused: %0d", rstage_refused);
  tb_check(rstage_early_falls == 0, $sformatf(
           "RREADY fell %0d times without a beat taken in the cycle before", rstage_early_falls));
  quiescent_check();
endtask
