// Read IDs in rotation across wraps, after a reset, with one ID held back and with RRESP errors.

localparam int ROT_IDS = (TRACKERS < 16) ? TRACKERS : 16;
localparam int ROT_PER_ID = (TRACKERS + ROT_IDS - 1) / ROT_IDS;

// AR LOG
// Every AR since the last reset, and the reads of each ID from its AR to its last R beat.
int unsigned rot_ar_ids[$];
longint unsigned rot_ar_cycles[$];
int unsigned rot_line_id[logic [LINE_W-1:0]];
int unsigned rot_open[1<<AXI_ID_W];
int unsigned rot_over;  // ARs that left an ID over its limit
bit rot_watch = 1'b0;

// HELD ID
// The R bursts of every AR with ID rot_hold_id are held in the memory until they are let go.
int rot_hold_id = -1;
logic [LINE_W-1:0] rot_held[$];
int rot_release_id = -1;
longint unsigned rot_release_r;  // last R beat of the first held burst after the release

initial begin
  logic [LINE_W-1:0] line;
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      rot_ar_ids.delete();
      rot_ar_cycles.delete();
      foreach (rot_open[i]) rot_open[i] = 0;
    end else if (rot_watch) begin
      if (axi_arvalid && axi_arready) begin
        line = axi_araddr[ADDR_W-1:OFFSET_W];
        rot_ar_ids.push_back(int'(axi_arid));
        rot_ar_cycles.push_back(cycle);
        rot_line_id[line] = int'(axi_arid);
        rot_open[axi_arid]++;
        if (rot_open[axi_arid] > ROT_PER_ID) begin
          rot_over++;
          tb_error($sformatf(
                   "AR of line %h leaves %0d reads of ID %0d outstanding, at most %0d",
                   line,
                   rot_open[axi_arid],
                   axi_arid,
                   ROT_PER_ID
                   ));
        end
        if (int'(axi_arid) == rot_hold_id) begin
          u_mem.hold_r_lines[line] = 1'b1;
          rot_held.push_back(line);
        end
      end
      if (axi_rvalid && axi_rready && axi_rlast && rot_open[axi_rid] > 0) begin
        rot_open[axi_rid]--;
        if (int'(axi_rid) == rot_release_id && rot_release_r == 0) rot_release_r = cycle;
      end
    end
  end
end

// AR k after the reset has ID k mod ROT_IDS. Only the first break from AR first on is reported.
function automatic void rot_check_log(input string what, input int unsigned first);
  foreach (rot_ar_ids[k]) begin
    if (k >= int'(first) && rot_ar_ids[k] != k % ROT_IDS) begin
      tb_error($sformatf(
               "%s: AR %0d after the reset has ARID %0d, expected %0d",
               what,
               k,
               rot_ar_ids[k],
               k % ROT_IDS
               ));
      return;
    end
  end
endfunction

// MISS RUNS

// Sends one read miss to each of count fresh lines, with an RRESP error on every err_every-th.
task automatic rot_send(input int unsigned base, input int unsigned count,
                        input int unsigned err_every, output logic [LINE_W-1:0] lines[$],
                        output int unsigned ids[$]);
  logic [LINE_W-1:0] line;
  int unsigned id;
  for (int unsigned n = 0; n < count; n++) begin
    line = line_at(n % SETS, base + n / SETS);
    if (err_every > 0 && n % err_every == err_every - 1) u_mem.inject_rd_error(line, 1'b1);
    core_read(line, '0, id, SRC_W'(n % 4));
    lines.push_back(line);
    ids.push_back(id);
  end
endtask

// Every read gets its line from memory, or ERR with zero data after an RRESP error.
task automatic rot_check_reads(input string what, input logic [LINE_W-1:0] lines[$],
                               input int unsigned ids[$]);
  logic [1:0] expected;
  foreach (ids[n]) begin
    expected = u_mem.rd_err_lines.exists(lines[n]) ? STATUS_ERR : STATUS_OK;
    wait_core(ids[n], expected, $sformatf("%s, line %h", what, lines[n]));
    if (expected == STATUS_ERR)
      tb_check(u_core.result_data(ids[n]) == '0, $sformatf(
               "%s, line %h: data not zero after an RRESP error", what, lines[n]));
    else
      tb_check(u_core.result_data(ids[n]) == u_mem.peek_line(lines[n]), $sformatf(
               "%s, line %h: data of another line", what, lines[n]));
  end
  foreach (lines[n]) u_mem.inject_rd_error(lines[n], 1'b0);
endtask

task automatic rot_wait_ars(input int unsigned count, input string what);
  longint unsigned limit;
  limit = cycle + 4000;
  while (rot_ar_ids.size() < count && cycle < limit) @(posedge clk);
  tb_check(rot_ar_ids.size() >= count, $sformatf(
           "%s: %0d ARs since the reset, expected %0d", what, rot_ar_ids.size(), count));
endtask

// A run of misses whose ARs wrap the rotation at least twice.
task automatic rot_wrap(input int unsigned base, input int unsigned err_every, input string what);
  logic [LINE_W-1:0] lines[$];
  int unsigned ids[$];
  int unsigned start;
  int unsigned count;
  start = rot_ar_ids.size();
  count = 2 * ROT_IDS + 3;
  rot_send(base, count, err_every, lines, ids);
  rot_check_reads(what, lines, ids);
  wait_quiet(20);
  tb_check(rot_ar_ids.size() == start + count, $sformatf(
           "%s: %0d ARs for %0d misses", what, rot_ar_ids.size() - start, count));
  rot_check_log(what, start);
endtask

// ONE ID HELD

// The bursts of one ID are held. The AR stream must stop at the AR that would take that ID past
// its limit, while the reads of every other ID are answered, and go on once the bursts are let go.
task automatic rot_hold(input int unsigned base);
  logic [LINE_W-1:0] lines[$];
  int unsigned ids[$];
  int unsigned start;
  int unsigned stop_at;
  int unsigned count;
  int unsigned hold;
  int unsigned answered;

  start = rot_ar_ids.size();
  hold = (start + 2) % ROT_IDS;
  stop_at = start + 2 + ROT_PER_ID * ROT_IDS;
  count = stop_at - start + 4;
  rot_held.delete();
  rot_hold_id = hold;
  rot_send(base, count, 0, lines, ids);

  // stream stopped at the held ID
  rot_wait_ars(stop_at, "held ID");
  answered = 0;
  foreach (ids[n]) begin
    if (rot_line_id.exists(lines[n]) && rot_line_id[lines[n]] != hold) begin
      wait_core(ids[n], STATUS_OK, $sformatf(
                "held ID %0d, read of line %h of another ID", hold, lines[n]));
      answered++;
    end
  end
  wait_cycles(300);
  tb_check(rot_ar_ids.size() == stop_at, $sformatf(
           "held ID %0d: %0d ARs with its bursts held, expected %0d",
           hold,
           rot_ar_ids.size() - start,
           stop_at - start
           ));
  tb_check(rot_open[hold] == ROT_PER_ID && rot_held.size() == ROT_PER_ID, $sformatf(
           "held ID %0d: %0d reads outstanding, %0d held, expected %0d",
           hold,
           rot_open[hold],
           rot_held.size(),
           ROT_PER_ID
           ));
  foreach (ids[n]) begin
    if (rot_line_id.exists(lines[n]) && rot_line_id[lines[n]] == hold)
      tb_check(!u_core.done(ids[n]), $sformatf(
               "held ID %0d: line %h answered while its burst was held", hold, lines[n]));
  end
  $display("tb_top: held ID %0d: AR stream stopped after %0d ARs, %0d reads of other IDs answered",
           hold, stop_at - start, answered);

  // bursts let go
  rot_hold_id = -1;
  rot_release_r = 0;
  rot_release_id = int'(hold);
  foreach (rot_held[i]) u_mem.hold_r_lines.delete(rot_held[i]);
  rot_check_reads("held ID", lines, ids);
  wait_quiet(20);
  rot_release_id = -1;
  tb_check(rot_ar_ids.size() == start + count, $sformatf(
           "held ID %0d: %0d ARs for %0d misses", hold, rot_ar_ids.size() - start, count));
  rot_check_log("held ID", start);
  if (rot_ar_ids.size() > stop_at) begin
    tb_check(rot_release_r != 0 && rot_ar_cycles[stop_at] > rot_release_r, $sformatf(
             "held ID %0d: waiting AR sent in cycle %0d, the first held burst ended in cycle %0d",
             hold,
             rot_ar_cycles[stop_at],
             rot_release_r
             ));
    $display("tb_top: held ID %0d: waiting AR sent %0d cycles after the last beat of a held burst",
             hold, longint'(rot_ar_cycles[stop_at]) - longint'(rot_release_r));
  end
endtask

// RESET IN MID-STREAM

// Reset with reads in flight and an AR waiting for ARREADY, then a run that must start again at
// ID 0.
task automatic rot_reset(input int unsigned base);
  logic [LINE_W-1:0] lines[$];
  int unsigned ids[$];
  int unsigned start;
  int unsigned next;
  longint unsigned limit;

  start = rot_ar_ids.size();
  u_mem.rd_latency = 200;
  rot_send(base, 3, 0, lines, ids);
  rot_wait_ars(start + 3, "reset");
  u_mem.hold_ar = 1'b1;
  rot_send(base + 8, 3, 0, lines, ids);
  limit = cycle + 1000;

  // The last AR handshake of the run above is still on the port at the edge where the run ends,
  // so an AR counts as waiting only with ARREADY low. That also keeps the sample clear of the AR
  // log's update at the same edge.
  while (!(axi_arvalid && !axi_arready) && cycle < limit) @(posedge clk);
  next = rot_ar_ids.size() % ROT_IDS;
  tb_check(axi_arvalid && !axi_arready && int'(axi_arid) == next, $sformatf(
           "reset: AR waiting with ARID %0d, expected %0d", axi_arid, next));
  tb_check(next != 0 && u_mem.reads_in_flight() > 0, $sformatf(
           "reset: rotation at ID %0d with %0d reads in flight, the case needs neither 0",
           next,
           u_mem.reads_in_flight()
           ));
  $display("tb_top: reset with ID %0d due and %0d reads in flight", next, u_mem.reads_in_flight());
  reset_dut(4);
  release_holds();
  u_mem.rd_latency = 20;
  wait_ready();

  lines.delete();
  ids.delete();
  rot_send(base + 16, ROT_IDS + 3, 0, lines, ids);
  rot_check_reads("after the reset", lines, ids);
  wait_quiet(20);
  tb_check(rot_ar_ids.size() == ROT_IDS + 3, $sformatf(
           "after the reset: %0d ARs for %0d misses", rot_ar_ids.size(), ROT_IDS + 3));
  rot_check_log("after the reset", 0);
endtask

task automatic test_axi_id_rotation();
  logic [31:0] errors_before;
  logic [31:0] errors_after;

  u_core.keep_results = 1'b1;
  u_mem.rd_latency = 20;
  rot_over = 0;
  rot_watch = 1'b1;

  // wraps in AR order
  rot_wrap(100, 0, "wrap");

  // one ID held
  rot_hold(200);

  // wraps with RRESP errors and bursts answered out of order
  u_mem.reorder = 1'b1;
  u_mem.interleave = 1'b1;
  reg_read(REG_AXI_RD_ERR_COUNT, errors_before);
  rot_wrap(300, 3, "RRESP errors");
  reg_read(REG_AXI_RD_ERR_COUNT, errors_after);
  tb_check(errors_after - errors_before == (2 * ROT_IDS + 3) / 3, $sformatf(
           "RRESP errors: AXI_RD_ERR_COUNT rose by %0d, expected %0d",
           errors_after - errors_before,
           (2 * ROT_IDS + 3) / 3
           ));
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_RD));
  u_mem.reorder = 1'b0;
  u_mem.interleave = 1'b0;

  // reset in mid-stream
  rot_reset(400);

  $display("tb_top: %0d ARs since the last reset, %0d over an ID's limit", rot_ar_ids.size(),
           rot_over);
  rot_watch = 1'b0;
  quiescent_check();
endtask
