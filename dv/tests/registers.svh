// Register reset values and access types, illegal accesses, back-to-back transfers, the four
// maintenance commands under traffic, and error injection seen in counters, logs and the interrupt.
typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0]           value;
  string                 name;
} reg_value_t;

task automatic test_registers();
  reg_value_t resets[$];
  reg_value_t fields[$];
  logic [APB_ADDR_W-1:0] illegal[$];
  logic [APB_ADDR_W-1:0] read_only[$];
  logic [LINE_W-1:0] line;
  logic [31:0] value;
  logic [31:0] status;
  longint unsigned aw_before;

  // RESET VALUES
  resets = '{
      '{REG_ID, 32'h41574C01, "ID"},
      '{REG_CTRL, 32'h5, "CTRL"},
      '{REG_ARB_WEIGHT, 32'h1224, "ARB_WEIGHT"},
      '{REG_STATUS, 32'h1, "STATUS"},
      '{REG_IRQ_STATUS, 32'h0, "IRQ_STATUS"},
      '{REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE"},
      '{REG_PART_SEL, 32'h0, "PART_SEL"},
      '{REG_PART_MASK, 32'hFFFF, "PART_MASK"},
      '{REG_PART_MIN, 32'h0, "PART_MIN"},
      '{REG_PART_MAX, 32'hFFFF, "PART_MAX"},
      '{REG_PART_CFG, 32'h0, "PART_CFG"},
      '{REG_PART_COMMIT, 32'h0, "PART_COMMIT"},
      '{REG_MAINT_CMD, 32'h0, "MAINT_CMD"},
      '{REG_MAINT_LO_L, 32'h0, "MAINT_LO_L"},
      '{REG_MAINT_LO_H, 32'h0, "MAINT_LO_H"},
      '{REG_MAINT_HI_L, 32'h0, "MAINT_HI_L"},
      '{REG_MAINT_HI_H, 32'h0, "MAINT_HI_H"},
      '{REG_MAINT_STATUS, 32'h0, "MAINT_STATUS"},
      '{REG_ECC_CORR_COUNT, 32'h0, "ECC_CORR_COUNT"},
      '{REG_ECC_UNCORR_COUNT, 32'h0, "ECC_UNCORR_COUNT"},
      '{REG_TAG_PARITY_COUNT, 32'h0, "TAG_PARITY_COUNT"},
      '{REG_AXI_RD_ERR_COUNT, 32'h0, "AXI_RD_ERR_COUNT"},
      '{REG_AXI_WR_ERR_COUNT, 32'h0, "AXI_WR_ERR_COUNT"},
      '{REG_MISROUTE_COUNT, 32'h0, "MISROUTE_COUNT"},
      '{REG_HINT_DROP_COUNT, 32'h0, "HINT_DROP_COUNT"},
      '{REG_LOST_DIRTY_COUNT, 32'h0, "LOST_DIRTY_COUNT"},
      '{REG_ECC_LOG_L, 32'h0, "ECC_LOG_L"},
      '{REG_ECC_LOG_H, 32'h0, "ECC_LOG_H"},
      '{REG_TAG_PARITY_LOG, 32'h0, "TAG_PARITY_LOG"},
      '{REG_AXI_ERR_LOG_L, 32'h0, "AXI_ERR_LOG_L"},
      '{REG_AXI_ERR_LOG_H, 32'h0, "AXI_ERR_LOG_H"},
      '{REG_MISROUTE_LOG_L, 32'h0, "MISROUTE_LOG_L"},
      '{REG_MISROUTE_LOG_H, 32'h0, "MISROUTE_LOG_H"},
      '{REG_INJECT, 32'h0, "INJECT"},
      '{REG_HIT_COUNT, 32'h0, "HIT_COUNT"},
      '{REG_MISS_COUNT, 32'h0, "MISS_COUNT"},
      '{REG_EVICT_COUNT, 32'h0, "EVICT_COUNT"},
      '{REG_WB_COUNT, 32'h0, "WB_COUNT"}
  };
  foreach (resets[i]) u_apb.read_check(resets[i].addr, resets[i].value, '1, resets[i].name);
  for (int p = 0; p < PARTS; p++) begin
    u_apb.read_check(occ_reg(p), 32'h0, '1, $sformatf("OCC[%0d]", p));
    u_apb.read_check(REG_LIVE_BASE + APB_ADDR_W'(16 * p), 32'hFFFF, '1, "PART_LIVE_MASK");
    u_apb.read_check(REG_LIVE_BASE + APB_ADDR_W'(16 * p + 4), 32'h0, '1, "PART_LIVE_MIN");
    u_apb.read_check(REG_LIVE_BASE + APB_ADDR_W'(16 * p + 8), 32'hFFFF, '1, "PART_LIVE_MAX");
    u_apb.read_check(REG_LIVE_BASE + APB_ADDR_W'(16 * p + 12), 32'h0, '1, "PART_LIVE_CFG");
  end

  // READ-WRITE FIELDS, BACK TO BACK
  fields = '{
      '{REG_CTRL, 32'h7, "CTRL"},
      '{REG_ARB_WEIGHT, 32'hFFFF, "ARB_WEIGHT"},
      '{REG_IRQ_ENABLE, 32'h1FF, "IRQ_ENABLE"},
      '{REG_PART_SEL, 32'h1F, "PART_SEL"},
      '{REG_PART_MASK, 32'hFFFF, "PART_MASK"},
      '{REG_PART_MIN, 32'hFFFF, "PART_MIN"},
      '{REG_PART_MAX, 32'hFFFF, "PART_MAX"},
      '{REG_PART_CFG, 32'h7, "PART_CFG"},
      '{REG_MAINT_CMD, 32'h7F, "MAINT_CMD"},
      '{REG_MAINT_LO_L, 32'hFFFF_FFFF, "MAINT_LO_L"},
      '{REG_MAINT_LO_H, 32'hFFFF, "MAINT_LO_H"},
      '{REG_MAINT_HI_L, 32'hFFFF_FFFF, "MAINT_HI_L"},
      '{REG_MAINT_HI_H, 32'hFFFF, "MAINT_HI_H"}
  };
  // MAINT_CMD bit 31 starts a command, so it is left clear here
  foreach (fields[i]) begin
    value = (fields[i].addr == REG_MAINT_CMD) ? 32'h7FFF_FFFF : 32'hFFFF_FFFF;
    reg_write(fields[i].addr, value);
    u_apb.read_check(fields[i].addr, fields[i].value, '1, fields[i].name);
    reg_write(fields[i].addr, 32'h0);
    u_apb.read_check(fields[i].addr, 32'h0, '1, fields[i].name);
    reg_write(fields[i].addr, 32'h25A5_5A5A);
    u_apb.read_check(fields[i].addr, 32'h25A5_5A5A & fields[i].value, '1, fields[i].name);
  end
  reg_write(REG_INJECT, 32'h7);
  u_apb.read_check(REG_INJECT, 32'h7, '1, "INJECT");
  reg_write(REG_INJECT, 32'h0);
  u_apb.read_check(REG_INJECT, 32'h0, '1, "INJECT");

  // staging reaches the live entry only through the commit
  reg_write(REG_PART_SEL, 32'd3);
  reg_write(REG_PART_MASK, 32'h00F0);
  reg_write(REG_PART_MIN, 32'd5);
  reg_write(REG_PART_MAX, 32'd100);
  reg_write(REG_PART_CFG, 32'h5);
  u_apb.read_check(REG_LIVE_BASE + 12'h30, 32'hFFFF, '1, "PART_LIVE_MASK[3] before the commit");
  reg_write(REG_PART_COMMIT, 32'h1);
  u_apb.read_check(REG_PART_COMMIT, 32'h0, '1, "PART_COMMIT");
  u_apb.read_check(REG_LIVE_BASE + 12'h30, 32'h00F0, '1, "PART_LIVE_MASK[3]");
  u_apb.read_check(REG_LIVE_BASE + 12'h34, 32'd5, '1, "PART_LIVE_MIN[3]");
  u_apb.read_check(REG_LIVE_BASE + 12'h38, 32'd100, '1, "PART_LIVE_MAX[3]");
  u_apb.read_check(REG_LIVE_BASE + 12'h3C, 32'h5, '1, "PART_LIVE_CFG[3]");
  u_apb.read_check(REG_LIVE_BASE + 12'h20, 32'hFFFF, '1, "PART_LIVE_MASK[2]");
  set_partition(5'd3, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
  reg_write(REG_CTRL, 32'h5);
  reg_write(REG_ARB_WEIGHT, 32'h1224);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_MAINT_CMD, 32'h0);

  // ILLEGAL ACCESSES
  illegal = '{
      12'h018,
      12'h01C,
      12'h038,
      12'h03C,
      12'h058,
      12'h05C,
      12'h08C,
      12'h0A4,
      12'h0D0,
      12'h100,
      12'h280,
      12'h600,
      12'hFFC
  };
  foreach (illegal[i]) begin
    u_apb.read(illegal[i], value, 1'b1);
    u_apb.write(illegal[i], 32'hFFFF_FFFF, 1'b1);
  end
  read_only = '{
      REG_ID,
      REG_ECC_CORR_COUNT,
      REG_HIT_COUNT,
      REG_ECC_LOG_L,
      REG_OCC_BASE,
      REG_LIVE_BASE
  };
  foreach (read_only[i]) begin
    u_apb.read(read_only[i], status);
    u_apb.write(read_only[i], ~status, 1'b1);
    u_apb.read_check(read_only[i], status, '1, "read-only register after a write");
  end
  u_apb.write(REG_CTRL, 32'h0, 1'b1, 4'b0001);
  u_apb.write(REG_IRQ_ENABLE, 32'h1FF, 1'b1, 4'b0111);
  u_apb.read_check(REG_CTRL, 32'h5, '1, "CTRL after a write with partial strobes");
  u_apb.read_check(REG_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE after a write with partial strobes");

  // a second command while one runs is refused
  maint_start(1'b0, 1'b1, 5'd30, '0, '0);
  u_apb.write(REG_MAINT_CMD, 32'h8000_0001, 1'b1);
  maint_wait(status);

  // MAINTENANCE UNDER TRAFFIC
  for (int s = 0; s < 8; s++)
    for (int i = 0; i < WAYS + 1; i++) hot_lines.push_back(line_at(s, 1 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));
  set_backpressure(15);
  for (int kind = 0; kind < 4; kind++) begin
    start_traffic(600, 16);
    wait_cycles(100);
    case (kind)
      0: maint_run(1'b0, 1'b0, '0, line_at(0, 1), line_at(3, WAYS + 1));
      1: maint_run(1'b1, 1'b0, '0, line_at(2, 1), line_at(6, WAYS + 1));
      2: maint_run(1'b0, 1'b1, 5'd1, '0, '0);
      default: maint_run(1'b1, 1'b1, 5'd2, '0, '0);
    endcase
    while (traffic_running > 0) @(posedge clk);
    quiescent_check();
  end
  set_backpressure(0);

  // without traffic the outcome is exact
  maint_run(1'b1, 1'b1, 5'd2, '0, '0);
  u_apb.read_check(occ_reg(2), 32'h0, '1, "OCC[2] after an invalidate by partition");
  maint_run(1'b0, 1'b1, 5'd1, '0, '0);
  wait_quiet(30);
  aw_before = u_mem.aw_count;
  maint_run(1'b1, 1'b1, 5'd1, '0, '0);
  tb_check(u_mem.aw_count == aw_before, "invalidate after a clean wrote lines back");
  u_apb.read_check(occ_reg(1), 32'h0, '1, "OCC[1] after an invalidate by partition");
  quiescent_check();

  // ERROR INJECTION
  reg_write(REG_IRQ_ENABLE, 32'h1FF);
  reg_write(REG_IRQ_STATUS, 32'h1FF);

  // single-bit data error, corrected
  line = line_at(9, 1);
  reg_write(REG_INJECT, 32'h1);
  write_line(line, random_line(), '0);
  expect_line(line, '0, "line with a single-bit error");
  u_apb.read_check(REG_ECC_CORR_COUNT, 32'd1, '1, "ECC_CORR_COUNT");
  u_apb.read_check(REG_ECC_LOG_L, line[31:0], '1, "ECC_LOG_L");
  u_apb.read_check(REG_ECC_LOG_H, {2'b10, 20'd0, line[LINE_W-1:32]}, '1, "ECC_LOG_H");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_CORR), 32'(1 << IRQ_ECC_CORR),
                   "IRQ_STATUS.ECC_CORR");
  tb_check(irq, "no interrupt for a corrected error");
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  reg_write(REG_ECC_LOG_H, 32'h8000_0000);
  u_apb.read_check(REG_ECC_LOG_H, 32'h0, 32'h8000_0000, "ECC_LOG_H.VALID after its clear");
  tb_check(!irq, "interrupt after the clear");

  // tag parity error on a clean line: a miss, no loss
  line = line_at(10, 1);
  reg_write(REG_INJECT, 32'h4);
  expect_line(line, '0, "line allocated with a tag parity error");
  expect_line(line, '0, "line read again after its tag parity error");
  tb_check(u_mem.reads_of(line) == 2, "way with a tag parity error still hit");
  u_apb.read_check(REG_TAG_PARITY_COUNT, 32'd1, '1, "TAG_PARITY_COUNT");
  u_apb.read_check(REG_TAG_PARITY_LOG, 32'h8000_0000 | 32'(set_of(line)), 32'h8000_07FF,
                   "TAG_PARITY_LOG");
  u_apb.read_check(REG_LOST_DIRTY_COUNT, 32'd0, '1, "LOST_DIRTY_COUNT after a clean line");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_TAG_PARITY), 32'(1 << IRQ_TAG_PARITY),
                   "IRQ_STATUS.TAG_PARITY");
  reg_write(REG_IRQ_STATUS, 32'h1FF);

  // tag parity error on a dirty line: the data is lost and counted
  line = line_at(11, 1);
  reg_write(REG_INJECT, 32'h4);
  write_line(line, random_line(), '0);
  shadow.delete(line);
  expect_line(line, '0, "dirty line lost to a tag parity error reads memory");
  u_apb.read_check(REG_LOST_DIRTY_COUNT, 32'd1, '1, "LOST_DIRTY_COUNT");
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOST_DIRTY), 32'(1 << IRQ_LOST_DIRTY),
                   "IRQ_STATUS.LOST_DIRTY");
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  tb_check(!irq, "interrupt with every enable clear");

  quiescent_check();
  memory_check();
endtask
