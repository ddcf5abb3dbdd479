// The tracker commit path under load. Every tracker is taken by a read miss with R held, four
// readers merge into some of them, a fifth reader and the misses past the pool wait, and then the
// fills land interleaved while more reads of the same lines arrive around each fill. Every line
// must be read from memory exactly once. Then every opcode, legal, reserved and misrouted, is sent
// back to back without backpressure, and each class must return exactly one credit per request.
// The checker fails any credit that comes back before its request has committed (reads) or been
// completed (writes and stashes). In between, every write-back entry is taken by write-throughs
// and write-arounds with B held, reads forward from the first and wait for the B of the second,
// and full-line writes sleep for an entry. The B responses then come back to back while read
// misses keep taking trackers, and the response channel is released around them, so that entries
// are freed in consecutive cycles and, with a forward read out in the cycle of another entry's B,
// in the same cycle.

localparam int unsigned TRK_MERGED = 8;  // lines with four readers
localparam int unsigned TRK_EXTRA = 8;  // misses past the pool
localparam longint unsigned TRK_NEAR = 8;  // cycles after a fill's last R beat
longint unsigned trk_last_r[logic [LINE_W-1:0]];
logic [LINE_W-1:0] trk_ar_lines[1<<AXI_ID_W][$];
logic [LINE_W-1:0] trk_first_beats[$];  // lines whose fill has started, for the reads that chase it
int unsigned trk_returns[8];
int unsigned trk_near_fill;  // reads of a line committed or returned soon after its fill arrived
bit trk_watch = 1'b0;

// WRITE-BACK ENTRY FREES
localparam int unsigned WB_FREE_ROUNDS = 10;
localparam logic [PID_W-1:0] TRK_NO_ALLOC = 5'd1;
bit wbf_watch = 1'b0;
logic [WB_ENTRIES-1:0] wbf_last;
int unsigned wbf_frees;  // entries freed
int unsigned wbf_same;  // cycles that freed two entries or more
int unsigned wbf_next;  // frees one cycle after another free
int unsigned wbf_trk_near;  // tracker allocations committed within 2 cycles of a free
longint unsigned wbf_last_free;
longint unsigned wbf_last_alloc;

initial begin
  int unsigned count;
  forever begin
    @(posedge clk);
    if (wbf_watch && rst_n) begin
      count = $countones(wb_free & ~wbf_last);
      if (count > 0) begin
        wbf_frees += count;
        if (count >= 2) wbf_same++;
        if (wbf_last_free + 1 == cycle) wbf_next++;
        if (wbf_last_alloc + 2 >= cycle) wbf_trk_near++;
        wbf_last_free = cycle;
      end
      if (commit.valid && !commit.ret && commit.trk_alloc) begin
        if (wbf_last_free + 2 >= cycle) wbf_trk_near++;
        wbf_last_alloc = cycle;
      end
    end
    wbf_last = wb_free;
  end
end

initial begin
  forever begin
    @(posedge clk);
    if (trk_watch && rst_n) begin
      if (axi_arvalid && axi_arready)
        trk_ar_lines[axi_arid].push_back(axi_araddr[ADDR_W-1:OFFSET_W]);
      if (axi_rvalid && axi_rready && !axi_rlast && trk_ar_lines[axi_rid].size() > 0)
        trk_first_beats.push_back(trk_ar_lines[axi_rid][0]);
      if (axi_rvalid && axi_rready && axi_rlast && trk_ar_lines[axi_rid].size() > 0)
        trk_last_r[trk_ar_lines[axi_rid].pop_front()] = cycle;
      if (commit.valid && commit.ret) trk_returns[int'(commit.reason)]++;
      if (commit.valid && commit.op.cls == CLS_RD && trk_last_r.exists(
              commit.op.line
          ) && cycle <= trk_last_r[commit.op.line] + TRK_NEAR && (commit.trk_merge || commit.ret))
        trk_near_fill++;
    end
  end
end

// Sends count requests of one kind back to back and checks the credits returned per class.
task automatic credit_burst(input int unsigned kind, input int unsigned count,
                            input int unsigned base);
  int unsigned pulses_before[3];
  int unsigned sent[3];
  logic [LINE_W-1:0] line;
  string name;
  pulses_before = credit_pulses;
  sent = '{0, 0, 0};
  for (int unsigned i = 0; i < count; i++) begin
    line = line_at(i % SETS, base + i / SETS);
    case (kind)
      0: begin
        u_core.send(OPC_READ, addr_of(line), '0, '0, '0, SRC_W'(i % 4), -1, 0, last_id);
        sent[0]++;
        name = "read";
      end
      1: begin
        u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SRC_W'(i % 4), -1, 0,
                    last_id);
        sent[1]++;
        name = "full-line write";
      end
      2: begin
        u_core.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), '0, SRC_W'(i % 4),
                    -1, 0, last_id);
        sent[1]++;
        name = "partial write";
      end
      3: begin
        u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SRC_W'(i % 4), -1, 1'b1,
                     CORE_W'(i), 0, last_id);
        sent[2]++;
        name = "full-line stash";
      end
      4: begin
        u_stash.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), '0, SRC_W'(i % 4),
                     -1, 1'b1, CORE_W'(i), 0, last_id);
        sent[2]++;
        name = "partial stash";
      end
      5: begin
        u_core.send(OPC_RESERVED, addr_of(line), '0, '0, '0, SRC_W'(i % 4), -1, 0, last_id);
        sent[0]++;
        name = "reserved core opcode";
      end
      6: begin
        u_stash.send(i % 2 == 0 ? OPC_READ : OPC_RESERVED, addr_of(line), '0, '0, '0, SRC_W'(i % 4),
                     -1, 1'b0, '0, 0, last_id);
        sent[2]++;
        name = "read or reserved stash opcode";
      end
      default: begin
        line = foreign_line(i % SETS, base + i / SETS);
        case (i % 3)
          0: begin
            u_core.send(OPC_READ, addr_of(line), '0, '0, '0, SRC_W'(i % 4), -1, 0, last_id);
            sent[0]++;
          end
          1: begin
            u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SRC_W'(i % 4), -1, 0,
                        last_id);
            sent[1]++;
          end
          default: begin
            u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SRC_W'(i % 4), -1,
                         1'b0, '0, 0, last_id);
            sent[2]++;
          end
        endcase
        name = "misrouted request";
      end
    endcase
  end
  u_core.wait_idle();
  while (!u_stash.idle()) @(posedge clk);
  wait_cycles(100);
  for (int k = 0; k < 3; k++)
    tb_check(credit_pulses[k] - pulses_before[k] == sent[k], $sformatf(
             "%s burst: %0d credits of class %0d returned for %0d requests",
             name,
             credit_pulses[k] - pulses_before[k],
             k,
             sent[k]
             ));
endtask

// Every write-back entry taken with B held: write-throughs that later reads forward from, and
// write-arounds that later reads wait on. Full-line writes sleep for an entry. The B responses are
// released back to back, and the held responses of the forwards at an offset from them, while
// read misses take trackers.
task automatic wb_free_round(input int unsigned round, input int offset, inout int unsigned fresh);
  logic [LINE_W-1:0] through[$];
  logic [LINE_W-1:0] around[$];
  logic [LINE_W-1:0] waiting[$];
  logic [LINE_W-1:0] line;
  int unsigned ids[$];
  int unsigned id;
  longint unsigned aw_before;
  longint unsigned limit;

  u_mem.hold_b = 1'b1;
  aw_before = u_mem.aw_count;
  for (int e = 0; e < WB_ENTRIES; e++) begin
    line = line_at(fresh % SETS, 1200 + fresh / SETS);
    fresh++;
    if (e % 2 == 0) begin
      through.push_back(line);
      core_write(line, random_line(), TRK_NO_ALLOC, id, SRC_W'(e % 4));
    end else begin
      around.push_back(line);
      core_write_part(line, random_line(), random_be(), TRK_NO_ALLOC, id, SRC_W'(e % 4));
    end
    ids.push_back(id);
  end
  limit = cycle + 2000;
  while (u_mem.aw_count < aw_before + longint'(WB_ENTRIES) && cycle < limit) @(posedge clk);
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("write %0d of free round %0d", i, round));
  wait_cycles(20);

  // forwards with the responses held, reads waiting for B, writes waiting for an entry
  u_core.rsp_stall_pct = 100;
  foreach (through[i]) begin
    core_read(through[i], TRK_NO_ALLOC, id, SRC_W'(i % 4));
    ids.push_back(id);
  end
  foreach (around[i]) begin
    core_read(around[i], TRK_NO_ALLOC, id, SRC_W'(4 + i % 4));
    ids.push_back(id);
  end
  for (int i = 0; i < 2; i++) begin
    line = line_at(fresh % SETS, 1200 + fresh / SETS);
    fresh++;
    waiting.push_back(line);
    core_write(line, random_line(), TRK_NO_ALLOC, id, SRC_W'(i));
    ids.push_back(id);
  end
  wait_cycles(60);
  tb_check(u_mem.aw_count == aw_before + longint'(WB_ENTRIES), $sformatf(
           "free round %0d: %0d AXI writes with every entry held, expected %0d",
           round,
           u_mem.aw_count - aw_before,
           WB_ENTRIES
           ));

  // B back to back, the forwards read out at the offset, and read misses taking trackers
  for (int i = 0; i < TRACKERS; i++) begin
    core_read(line_at(fresh % SETS, 1200 + fresh / SETS), TRK_NO_ALLOC, id, SRC_W'(8 + i % 4));
    fresh++;
    ids.push_back(id);
  end
  if (offset < 0) begin
    u_core.rsp_stall_pct = 0;
    wait_cycles(-offset);
    u_mem.hold_b = 1'b0;
  end else begin
    u_mem.hold_b = 1'b0;
    wait_cycles(offset);
    u_core.rsp_stall_pct = 0;
  end
  foreach (ids[i])
    wait_core(ids[i], STATUS_OK, $sformatf("request %0d of free round %0d", i, round));
  wait_quiet(20);

  // every line written to memory once, and each write-around read from memory once after it
  foreach (through[i])
    tb_check(u_mem.writes_of(through[i]) == 1, $sformatf(
             "line %h written %0d times, expected once", through[i], u_mem.writes_of(through[i])));
  foreach (waiting[i])
    tb_check(u_mem.writes_of(waiting[i]) == 1, $sformatf(
             "line %h written %0d times, expected once", waiting[i], u_mem.writes_of(waiting[i])));
  foreach (around[i]) begin
    tb_check(u_mem.writes_of(around[i]) == 1, $sformatf(
             "line %h written %0d times, expected once", around[i], u_mem.writes_of(around[i])));
    tb_check(u_mem.reads_of(around[i]) == 1, $sformatf(
             "line %h read %0d times, expected once", around[i], u_mem.reads_of(around[i])));
  end
  tb_check(wb_free == '1, $sformatf("free round %0d: write-back entries %b not free", round, wb_free
           ));
endtask

// Every write-back entry can be taken again: with B held, exactly WB_ENTRIES writes reach AXI.
task automatic wb_all_usable(inout int unsigned fresh);
  int unsigned ids[$];
  int unsigned id;
  longint unsigned aw_before;
  longint unsigned limit;
  u_mem.hold_b = 1'b1;
  aw_before = u_mem.aw_count;
  for (int e = 0; e < WB_ENTRIES + 2; e++) begin
    core_write(line_at(fresh % SETS, 1200 + fresh / SETS), random_line(), TRK_NO_ALLOC, id,
               SRC_W'(e % 4));
    fresh++;
    ids.push_back(id);
  end
  limit = cycle + 400;
  while (u_mem.aw_count < aw_before + longint'(WB_ENTRIES) && cycle < limit) @(posedge clk);
  wait_cycles(100);
  tb_check(u_mem.aw_count == aw_before + longint'(WB_ENTRIES), $sformatf(
           "%0d AXI writes with B held after the frees, expected %0d",
           u_mem.aw_count - aw_before,
           WB_ENTRIES
           ));
  u_mem.hold_b = 1'b0;
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write after the frees");
endtask

task automatic test_trk_commit_load();
  localparam int unsigned FILL_LATENCY = 100;
  logic [LINE_W-1:0] lines[$];
  int unsigned ids[$];
  int unsigned id;
  int unsigned total;
  longint unsigned ar_before;
  longint unsigned limit;
  int unsigned near_fill;
  int unsigned first_burst;
  int unsigned fresh;

  total = TRACKERS + TRK_EXTRA;
  for (int unsigned i = 0; i < total; i++) lines.push_back(line_at(i % SETS, 700 + i / SETS));
  trk_watch = 1'b1;
  u_mem.rd_latency = FILL_LATENCY;
  u_mem.hold_r = 1'b1;
  ar_before = u_mem.ar_count;

  // one miss per tracker, then merges, a fifth reader and misses past the pool
  for (int unsigned i = 0; i < TRACKERS; i++) begin
    core_read(lines[i], '0, id, SRC_W'(i % 4));
    ids.push_back(id);
  end
  limit = cycle + 3000;
  while (u_mem.ar_count < ar_before + longint'(TRACKERS) && cycle < limit) @(posedge clk);
  for (int unsigned i = 0; i < TRK_MERGED; i++) begin
    for (int r = 0; r < 3; r++) begin
      core_read(lines[i], '0, id, SRC_W'(4 + r));
      ids.push_back(id);
    end
  end
  core_read(lines[0], '0, id, SRC_W'(7));
  ids.push_back(id);
  for (int unsigned i = TRACKERS; i < total; i++) begin
    core_read(lines[i], '0, id, SRC_W'(i % 4));
    ids.push_back(id);
  end
  wait_cycles(400);
  tb_check(
      u_mem.ar_count == ar_before + longint'(TRACKERS), $sformatf(
      "%0d AXI reads with every tracker busy, expected %0d", u_mem.ar_count - ar_before, TRACKERS));
  tb_check(u_mem.reads_in_flight() == TRACKERS, $sformatf(
           "%0d reads in flight, expected %0d", u_mem.reads_in_flight(), TRACKERS));
  tb_check(trk_returns[int'(RET_TRK_FULL)] > 0, "no miss returned for a full tracker pool");
  foreach (ids[i]) tb_check(!u_core.done(ids[i]), "a read answered while every fill was held");

  // fills land interleaved, with reads of their lines arriving around each one
  u_mem.interleave = 1'b1;
  u_mem.reorder = 1'b1;
  u_mem.first_beats_first = 1'b1;
  u_mem.hold_r = 1'b0;
  for (int unsigned i = 0; i < 2 * TRACKERS; i++) begin
    limit = cycle + 200;
    while (trk_first_beats.size() == 0 && cycle < limit) @(posedge clk);
    if (trk_first_beats.size() == 0) break;
    core_read(trk_first_beats.pop_front(), '0, id, SRC_W'(8 + i % 4));
    ids.push_back(id);
  end
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("read %0d", i));
  wait_quiet();
  foreach (lines[i])
    tb_check(u_mem.reads_of(lines[i]) == 1, $sformatf(
             "line %h read %0d times from memory, expected once", lines[i], u_mem.reads_of(lines[i])
             ));
  near_fill = trk_near_fill;
  $display(
      "tb_top: %0d RET_TRK_FULL, %0d RET_LINE_BUSY, %0d RET_REPLAY returns, %0d merges or returns of reads within 8 cycles after the last R beat of their fill",
      trk_returns[int'(RET_TRK_FULL)], trk_returns[int'(RET_LINE_BUSY)],
      trk_returns[int'(RET_REPLAY)], near_fill);
  tb_check(near_fill > 0, "no read merged or returned right after its fill arrived");
  quiescent_check();

  // write-back entries freed back to back and in one cycle, with trackers committing
  set_partition(TRK_NO_ALLOC, '1, 0, 16'hFFFF, 2'd0, 1'b1);
  u_mem.rd_latency = 20;
  fresh = 0;
  wbf_watch = 1'b1;
  for (int unsigned round = 0; round < WB_FREE_ROUNDS; round++)
    wb_free_round(round, int'(round) - int'(WB_FREE_ROUNDS / 2), fresh);
  wbf_watch = 1'b0;
  wb_all_usable(fresh);
  $display(
      "tb_top: %0d write-back entries freed, %0d cycles freeing two or more, %0d frees right after another, %0d tracker allocations within 2 cycles of a free",
      wbf_frees, wbf_same, wbf_next, wbf_trk_near);
  tb_check(wbf_next >= WB_FREE_ROUNDS, $sformatf(
           "%0d frees in the cycle after another, expected at least %0d", wbf_next, WB_FREE_ROUNDS
           ));
  tb_check(wbf_same > 0, "no two write-back entries freed in one cycle");
  tb_check(wbf_trk_near > 0, "no tracker allocation next to a write-back entry free");
  quiescent_check();

  // every opcode back to back, then the same again with the responses held for a while
  u_mem.rd_latency = 20;
  first_burst = 3 * (RD_CREDITS + WB_CREDITS + ST_CREDITS);
  for (int unsigned kind = 0; kind < 8; kind++) credit_burst(kind, first_burst, 900 + 8 * kind);
  u_core.rsp_stall_pct  = 60;
  u_core.cmp_stall_pct  = 60;
  u_stash.cmp_stall_pct = 60;
  for (int unsigned kind = 0; kind < 8; kind++) credit_burst(kind, first_burst, 900 + 8 * kind);
  u_core.rsp_stall_pct = 0;
  u_core.cmp_stall_pct = 0;
  u_stash.cmp_stall_pct = 0;
  trk_watch = 1'b0;
  quiescent_check();
  memory_check();
endtask
