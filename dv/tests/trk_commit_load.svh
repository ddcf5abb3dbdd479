// The tracker commit path under load. Every tracker is taken by a read miss with R held, four
// readers merge into some of them, a fifth reader and the misses past the pool wait, and then the
// fills land interleaved while more reads of the same lines arrive around each fill. Every line
// must be read from memory exactly once. Then every opcode, legal, reserved and misrouted, is sent
// back to back without backpressure, and each class must return exactly one credit per request.
// The checker fails any credit that comes back before its request has committed (reads) or been
// completed (writes and stashes).

localparam int unsigned TRK_MERGED = 8;  // lines with four readers
localparam int unsigned TRK_EXTRA = 8;  // misses past the pool
localparam longint unsigned TRK_NEAR = 8;  // cycles after a fill's last R beat
longint unsigned trk_last_r[logic [LINE_W-1:0]];
logic [LINE_W-1:0] trk_ar_lines[1<<AXI_ID_W][$];
logic [LINE_W-1:0] trk_first_beats[$];  // lines whose fill has started, for the reads that chase it
int unsigned trk_returns[8];
int unsigned trk_near_fill;  // reads of a line committed or returned soon after its fill arrived
bit trk_watch = 1'b0;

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
