// Memory errors: an RRESP error answers every merged reader with ERR and drops the allocated way,
// and a BRESP error loses the written data and is reported.
task automatic test_axi_errors();
  logic [LINE_W-1:0] line;
  logic [31:0] status;
  logic [31:0] value;
  int unsigned ids[$];
  int unsigned id;

  reg_write(REG_IRQ_ENABLE, 32'((1 << IRQ_AXI_RD) | (1 << IRQ_AXI_WR)));

  // read error with three merged readers
  line = line_at(7, 1);
  u_mem.inject_rd_error(line, 1'b1);
  u_mem.rd_latency = 40;
  for (int i = 0; i < 3; i++) begin
    core_read(line, '0, id, SRC_W'(i));
    ids.push_back(id);
  end
  foreach (ids[i]) begin
    wait_core(ids[i], STATUS_ERR, "read with an RRESP error");
    tb_check(u_core.result_data(ids[i]) == '0, "data of a read with an RRESP error not zero");
  end
  u_mem.inject_rd_error(line, 1'b0);
  u_apb.read_check(REG_AXI_RD_ERR_COUNT, 32'd1, '1, "AXI_RD_ERR_COUNT");
  u_apb.read_check(REG_AXI_ERR_LOG_L, line[31:0], '1, "AXI_ERR_LOG_L");
  u_apb.read_check(REG_AXI_ERR_LOG_H, {1'b1, 1'b0, 20'd0, line[LINE_W-1:32]}, '1,
                   "AXI_ERR_LOG_H after a read error");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_RD), 32'(1 << IRQ_AXI_RD), "IRQ_STATUS.AXI_RD");
  tb_check(irq, "no interrupt for a read error");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_RD));
  reg_write(REG_AXI_ERR_LOG_H, 32'h8000_0000);
  tb_check(!irq, "interrupt after clearing the read error");
  wait_quiet(30);
  u_chk.check_quiescent();
  expect_line(line, '0, "line read again after its read error");
  tb_check(u_mem.reads_of(line) == 2, "line with a read error was kept in the cache");

  // write error on the write-back of an invalidated line
  line = line_at(8, 2);
  write_line(line, random_line(), '0);
  u_mem.inject_wr_error(line, 1'b1);
  maint_start(1'b1, 1'b0, '0, line, line);
  maint_wait(status);
  tb_check(status[2], "MAINT_STATUS.WR_ERR not set after a BRESP error");
  u_mem.inject_wr_error(line, 1'b0);
  shadow.delete(line);
  u_apb.read_check(REG_AXI_WR_ERR_COUNT, 32'd1, '1, "AXI_WR_ERR_COUNT");
  u_apb.read_check(REG_AXI_ERR_LOG_L, line[31:0], '1, "AXI_ERR_LOG_L");
  u_apb.read_check(REG_AXI_ERR_LOG_H, {1'b1, 1'b1, 20'd0, line[LINE_W-1:32]}, '1,
                   "AXI_ERR_LOG_H after a write error");
  reg_read(REG_IRQ_STATUS, value);
  tb_check(value[IRQ_AXI_WR], "IRQ_STATUS.AXI_WR not set");
  tb_check(irq, "no interrupt for a write error");
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  expect_line(line, '0, "line whose write-back failed reads the old memory data");

  reg_write(REG_IRQ_ENABLE, 32'h0);
  quiescent_check();
  memory_check();
endtask
