// An invalidate by range whose walk meets a way held by a read miss with its R held back. The
// command stays busy until the fill closes the tracker, then drops the filled line.
task automatic test_maint_held_way();
  localparam int unsigned SET = 7;
  localparam logic [PID_W-1:0] PID = 5'd6;
  localparam int unsigned HOLD = 600;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] dirty;
  logic [31:0] status;
  int unsigned id;
  longint unsigned limit;
  bit busy;

  line  = line_at(SET, 1);
  dirty = line_at(SET, 2);
  write_line(dirty, random_line(), PID);
  wait_quiet(30);

  // read miss with R held, then the command over both lines
  u_mem.hold_r = 1'b1;
  core_read(line, PID, id);
  limit = cycle + 200;
  while (u_mem.reads_of(line) == 0 && cycle < limit) @(posedge clk);
  tb_check(u_mem.reads_of(line) == 1, "read miss sent no AR");
  maint_start(1'b1, 1'b0, '0, line, dirty);

  // The held way is retried, and the rest of the walk goes on.
  busy  = 1'b1;
  limit = cycle + HOLD;
  while (cycle < limit) begin
    reg_read(REG_MAINT_STATUS, status);
    busy &= status[1:0] == 2'b01;
  end
  tb_check(busy, $sformatf("MAINT_STATUS reads %h while a way of the range is held", status));
  tb_check(u_mem.writes_of(dirty) == 1, $sformatf(
           "dirty line of the range written %0d times while a way is held", u_mem.writes_of(dirty)
           ));
  tb_check(!u_core.done(id), "read answered while its R is held");

  // the fill closes the tracker, then the way is invalidated
  u_mem.hold_r = 1'b0;
  wait_core(id, STATUS_OK, "read with a held R");
  tb_check(u_core.result_data(id) == u_mem.peek_line(line), "data of the held read");
  maint_wait(status);
  tb_check(status[2] == 1'b0, "maintenance command reports a write error");
  wait_quiet(30);
  u_apb.read_check(occ_reg(int'(PID)), 32'd0, '1, "OCC after the invalidate");
  expect_line(line, PID, "line read after the invalidate");
  tb_check(
      u_mem.reads_of(line) == 2, $sformatf(
      "filled line %h not dropped by the invalidate (%0d memory reads)", line, u_mem.reads_of(line)
      ));
  quiescent_check();
  memory_check();
endtask
