// Clean and invalidate by address range at the edges of the range. The range registers carry
// nonzero offset bits, and they and the command are rewritten right after each start.

// A line of this slice whose successor hashes to the same slice: bits 0 to 8 set and bit 9 clear,
// so the carry into bit 9 flips every slice bit twice. Bits 10 to 14 fix the hash.
function automatic logic [LINE_W-1:0] edge_line(input int unsigned index);
  logic [LINE_W-1:0] line;
  line = (LINE_W'(index) << 15) | LINE_W'(10'h1FF);
  line |= LINE_W'(slice_of(line) ^ SLICE_ID) << 10;
  return line;
endfunction

// Starts a command over [lo, hi] with the offset bits of both range registers set to nonzero
// values, then rewrites the range and MAINT_CMD (without START) and tries a second start while the
// command runs. Waits for DONE and checks BUSY, DONE and the interrupt bit. With keep_done, DONE is
// left set for the next start to clear.
task automatic edge_maint(input bit invalidate, input logic [LINE_W-1:0] lo,
                          input logic [LINE_W-1:0] hi, input logic [31:0] later_cmd,
                          input bit keep_done);
  logic [ADDR_W-1:0] lo_addr;
  logic [ADDR_W-1:0] hi_addr;
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned limit;
  lo_addr = addr_of(lo) | ADDR_W'(6'h3F);
  hi_addr = addr_of(hi) | ADDR_W'(6'h15);
  reg_write(REG_MAINT_LO_L, lo_addr[31:0]);
  reg_write(REG_MAINT_LO_H, 32'(lo_addr[ADDR_W-1:32]));
  reg_write(REG_MAINT_HI_L, hi_addr[31:0]);
  reg_write(REG_MAINT_HI_H, 32'(hi_addr[ADDR_W-1:32]));
  reg_write(REG_MAINT_CMD, {1'b1, 30'd0, invalidate});
  u_apb.read_check(REG_MAINT_STATUS, 32'h1, '1, "MAINT_STATUS after the start");

  // the command runs on the copies taken at its start
  reg_write(REG_MAINT_LO_L, 32'h0);
  reg_write(REG_MAINT_LO_H, 32'h0);
  reg_write(REG_MAINT_HI_L, 32'hFFFF_FFFF);
  reg_write(REG_MAINT_HI_H, 32'hFFFF);
  reg_write(REG_MAINT_CMD, later_cmd);
  u_apb.read_check(REG_MAINT_CMD, later_cmd, '1, "MAINT_CMD written while the command runs");

  // A walk of SETS x WAYS operations outlasts these accesses, so the command is still busy.
  u_apb.write(REG_MAINT_CMD, 32'h8000_0003, 1'b1);
  u_apb.read_check(REG_MAINT_CMD, later_cmd, '1, "MAINT_CMD after a refused start");

  limit = cycle + 64 * longint'(SETS * WAYS) + 100_000;
  do begin
    reg_read(REG_MAINT_STATUS, status);
  end while (!status[1] && cycle < limit);
  tb_check(status[1:0] == 2'b10, $sformatf("MAINT_STATUS reads %h at the end of the command", status
           ));
  reg_read(REG_IRQ_STATUS, value);
  tb_check(value[IRQ_MAINT_DONE], "IRQ_STATUS.MAINT_DONE not set with DONE");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_MAINT_DONE));
  if (!keep_done) begin
    reg_write(REG_MAINT_STATUS, 32'h6);
    u_apb.read_check(REG_MAINT_STATUS, 32'h0, '1, "MAINT_STATUS after the clear");
  end
endtask

task automatic test_maint_range_edges();
  localparam logic [PID_W-1:0] PID = 5'd4;
  localparam logic [PID_W-1:0] OTHER = 5'd5;
  logic [LINE_W-1:0] lines[6];
  bit in_range[6];
  logic [31:0] later_cmd;
  int unsigned reads_before;
  bit invalidate;
  bit missed;

  // below, first, middle, its successor, last, above
  lines[0] = edge_line(1);
  lines[1] = lines[0] + 1;
  lines[2] = edge_line(2);
  lines[3] = lines[2] + 1;
  lines[4] = edge_line(3);
  lines[5] = lines[4] + 1;
  in_range = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
  foreach (lines[i]) tb_check(slice_of(lines[i]) == SLICE_ID, "edge line of another slice");

  // a clean, then an invalidate, each after every line has been written
  for (int op = 0; op < 2; op++) begin
    invalidate = op == 1;
    foreach (lines[i]) write_line(lines[i], random_line(), PID);
    wait_quiet(40);
    later_cmd = invalidate ? 32'h0 : {25'd0, OTHER, 1'b1, 1'b1};
    edge_maint(invalidate, lines[1], lines[4], later_cmd, !invalidate);
    wait_quiet(40);
    u_apb.read_check(occ_reg(int'(PID)), invalidate ? 32'd2 : 32'd6, '1, $sformatf(
                     "OCC after the %s", invalidate ? "invalidate" : "clean"));
    foreach (lines[i]) begin
      tb_check(u_mem.writes_of(lines[i]) == (in_range[i] ? op + 1 : 0), $sformatf(
               "%s: line %h written to memory %0d times in all",
               invalidate ? "invalidate" : "clean",
               lines[i],
               u_mem.writes_of(
                   lines[i]
               )
               ));
      reads_before = u_mem.reads_of(lines[i]);
      expect_line(lines[i], PID, "line after the command");
      missed = u_mem.reads_of(lines[i]) != reads_before;
      tb_check(
          missed == (invalidate && in_range[i]), $sformatf(
          "%s: line %h %s", invalidate ? "invalidate" : "clean", lines[i], missed ? "missed" : "hit"
          ));
    end
  end
  quiescent_check();
  memory_check();
endtask
