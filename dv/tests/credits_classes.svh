// Credit classes: a full RD class does not stop write-backs, misrouted requests with the check on
// and off, and reserved opcodes on both ports.
task automatic test_credits_classes();
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] foreign;
  logic [31:0] value;
  int unsigned reads[$];
  int unsigned writes[$];
  int unsigned id;
  int unsigned wr_id;
  int unsigned st_id;
  int set_writes;

  // every tracker busy with a miss whose data is held back, and every RD credit held by a read
  // waiting for a tracker
  u_mem.hold_r = 1'b1;
  for (int i = 0; i < TRACKERS + RD_CREDITS + 8; i++) begin
    core_read(line_at(i, 10 + i), '0, id, SRC_W'(i % 4));
    reads.push_back(id);
  end
  wait_cycles(200);
  tb_check(u_core.rd_credits == 0 && u_core.queued_reads() > 0, "RD class not exhausted");

  // At few WB credits, 3 x WB_CREDITS writes would fit in the set and evict nothing, so WAYS more
  // are sent to keep the write-back floor above zero.
  set_writes = 3 * WB_CREDITS > WAYS ? 3 * WB_CREDITS : 3 * WB_CREDITS + WAYS;

  // full-line writes to one set still complete, and their dirty victims reach memory
  for (int i = 0; i < set_writes; i++) begin
    core_write(line_at(SETS - 1, 40 + i), random_line(), '0, id);
    writes.push_back(id);
  end
  foreach (writes[i]) wait_core(writes[i], STATUS_OK, "write with the RD class full");
  wait_cycles(200);
  tb_check(longint'(u_mem.b_count) >= longint'(set_writes) - longint'(WAYS), $sformatf(
           "%0d write-backs reached memory with the RD class full, expected %0d",
           u_mem.b_count,
           set_writes - WAYS
           ));
  u_mem.hold_r = 1'b0;
  foreach (reads[i]) wait_core(reads[i], STATUS_OK, "read after the RD class drained");

  // misrouted requests with the check on
  foreign = foreign_line(3, 77);
  core_read(foreign, '0, id);
  wait_core(id, STATUS_ERR, "misrouted read");
  tb_check(u_core.result_data(id) == '0, "misrouted read data not zero");
  core_write(foreign, random_line(), '0, wr_id);
  wait_core(wr_id, STATUS_ERR, "misrouted write");
  stash_write(foreign, random_line(), '1, 1'b1, '0, 1'b1, '0, st_id);
  wait_stash(st_id, STATUS_ERR, "misrouted stash");
  shadow.delete(foreign);
  reg_read(REG_MISROUTE_COUNT, value);
  tb_check(value == 3, $sformatf("MISROUTE_COUNT reads %0d after three misroutes", value));
  u_apb.read_check(REG_MISROUTE_LOG_L, foreign[31:0], '1, "MISROUTE_LOG_L");
  u_apb.read_check(REG_MISROUTE_LOG_H, {1'b1, 21'd0, foreign[LINE_W-1:32]}, '1, "MISROUTE_LOG_H");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_MISROUTE), 32'(1 << IRQ_MISROUTE),
                   "IRQ_STATUS.MISROUTE");
  tb_check(u_mem.reads_of(foreign) == 0 && u_mem.writes_of(foreign) == 0,
           "misrouted request reached memory");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_MISROUTE));
  reg_write(REG_MISROUTE_LOG_H, 32'h8000_0000);

  // with the check off the same line is served
  set_ctrl(1'b0, STASH_HINT);
  expect_line(foreign, '0, "read of a foreign line with the check off");
  write_line(foreign, random_line(), '0);
  expect_line(foreign, '0, "foreign line after a write");
  u_apb.read_check(REG_MISROUTE_COUNT, 32'd3, '1, "MISROUTE_COUNT with the check off");
  set_ctrl(1'b1, STASH_HINT);

  // reserved opcodes: RD credit and ERR response on the core port, ST credit and ERR completion
  // on the stash port, no count
  line = line_at(4, 88);
  u_core.send(OPC_RESERVED, addr_of(line), '0, '0, '0, '0, -1, 0, id);
  wait_core(id, STATUS_ERR, "reserved core opcode");
  tb_check(u_core.result_data(id) == '0, "reserved opcode response data not zero");
  u_stash.send(OPC_READ, addr_of(line), '0, '0, '0, '0, -1, 1'b0, '0, 0, st_id);
  wait_stash(st_id, STATUS_ERR, "read on the stash port");
  u_stash.send(OPC_RESERVED, addr_of(line), '0, '0, '0, '0, -1, 1'b0, '0, 0, st_id);
  wait_stash(st_id, STATUS_ERR, "reserved stash opcode");
  u_apb.read_check(REG_MISROUTE_COUNT, 32'd3, '1, "MISROUTE_COUNT after reserved opcodes");
  tb_check(u_mem.reads_of(line) == 0, "reserved opcode reached memory");
  expect_line(line, '0, "line after the reserved opcodes");

  // every credit is back
  wait_quiet(50);
  tb_check(
      u_core.rd_credits == RD_CREDITS && u_core.wb_credits == WB_CREDITS &&
           u_stash.st_credits == ST_CREDITS,
      "credits not all returned");
  quiescent_check();
  memory_check();
endtask
