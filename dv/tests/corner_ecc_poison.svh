// Polls INJECT as software does, until the given bits are clear. The write that applies them has
// completed and its data went with its request, so its bank write is queued behind at most
// BANK_Q_DEPTH commands of two cycles each. The limit adds the cycle in which the bit clears and
// one APB access.
task automatic inject_wait(input logic [1:0] bits);
  localparam int unsigned LIMIT = 2 * BANK_Q_DEPTH + 4;
  logic [31:0] value;
  longint unsigned start;
  start = cycle;
  do begin
    reg_read(REG_INJECT, value);
  end while ((value[1:0] & bits) != 2'b00 && cycle < start + longint'(LIMIT));
  $display("corner_ecc_poison: INJECT polled for %0d cycles", cycle - start);
  tb_check((value[1:0] & bits) == 2'b00, $sformatf(
           "INJECT reads %h %0d cycles after the completion of the write that applies it",
           value,
           cycle - start
           ));
endtask

// A double-bit error in word 0, then a partial write to the other words, a read that returns
// POISON, and an eviction that still writes the line to memory.
task automatic test_corner_ecc_poison();
  localparam int unsigned SET = 6;
  localparam logic [LINE_BYTES-1:0] NOT_WORD0 = {{(LINE_BYTES - 8) {1'b1}}, 8'h00};
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [1:0] status;
  logic [31:0] value;
  int unsigned extra;

  line = line_at(SET, 1);
  write_line(line, random_line(), '0);
  reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));

  // double-bit error in word 0, then a merge into the other words
  reg_write(REG_INJECT, 32'h2);
  write_line(line, random_line(), '0);
  inject_wait(2'h2);
  write_line_part(line, random_line(), NOT_WORD0, '0);
  expected = shadow_of(line);

  // the read returns POISON with good data in words 1 to 7
  for (int i = 0; i < 2; i++) begin
    read_line(line, '0, data, status);
    tb_check(status == STATUS_POISON, $sformatf("read %0d after the merge: status %0d", i, status));
    tb_check(data[LINE_BITS-1:64] == expected[LINE_BITS-1:64], "words 1 to 7 after the merge");
  end
  reg_read(REG_ECC_UNCORR_COUNT, value);
  tb_check(value >= 1, "ECC_UNCORR_COUNT did not count");
  reg_read(REG_ECC_LOG_H, value);
  tb_check(value[31] && value[30], $sformatf("ECC_LOG_H reads %h", value));
  u_apb.read_check(REG_ECC_LOG_L, line[31:0], '1, "ECC_LOG_L");
  reg_read(REG_IRQ_STATUS, value);
  tb_check(value[IRQ_ECC_UNCORR], "IRQ_STATUS.ECC_UNCORR not set");
  tb_check(irq, "interrupt not raised");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
  reg_write(REG_ECC_LOG_H, 32'h8000_0000);
  tb_check(!irq, "interrupt still raised after the clear");

  // evict the line by filling its set
  extra = 0;
  while (u_mem.writes_of(
      line
  ) == 0 && extra < 4 * WAYS) begin
    write_line(line_at(SET, 100 + extra), random_line(), '0);
    extra++;
    wait_quiet(20);
  end
  tb_check(u_mem.writes_of(line) == 1, "poisoned line not written to memory once on eviction");
  tb_check(u_mem.peek_line(line) >> 64 == expected >> 64, "words 1 to 7 in memory");
  reg_read(REG_ECC_LOG_H, value);
  tb_check(value[31] && value[30], "eviction of the poisoned line not logged");

  // a full write repairs the line
  write_line(line, random_line(), '0);
  expect_line(line, '0, "line rewritten after the poison");
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  quiescent_check();
  memory_check();
endtask
