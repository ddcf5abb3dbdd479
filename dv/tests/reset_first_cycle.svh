// Registers in the first cycles after reset, the initialization walk, the initial credits and a
// maintenance command written during the walk.
task automatic test_reset_first_cycle();
  localparam longint unsigned WALK = longint'(SETS) / 4;
  localparam longint unsigned SLACK = 4;  // cycles from the end of the walk to the first credit
  logic [31:0] value;
  logic [31:0] status;
  longint unsigned access_cycle;
  longint unsigned first_done;
  int unsigned rd_id;
  int unsigned st_id;

  // the walk started by the reset at the beginning of the test is repeated here, without traffic
  reset_dut(5);
  u_apb.read(REG_ID, value);
  tb_check(value == 32'h41574C01, $sformatf("ID reads %h in the first cycle after reset", value));
  u_apb.read(REG_STATUS, value);
  tb_check(WALK <= 4 || value[0] == 1'b0, "STATUS.INIT_DONE set at the start of the walk");

  // requests waiting for credits, queued first because the walk of a small slice is shorter than
  // the APB writes of the held maintenance command
  core_read(line_at(1, 1), '0, rd_id);
  stash_write(line_at(2, 1), random_line(), '1, 1'b1, '0, 1'b0, '0, st_id);
  maint_start(1'b0, 1'b1, 5'd31, '0, '0);

  // poll STATUS back to back until INIT_DONE
  first_done = 0;
  while (first_done == 0 && cycle < release_cycle + WALK + 1000) begin
    u_apb.read(REG_STATUS, value);
    access_cycle = cycle - release_cycle;
    if (value[0]) first_done = access_cycle;
    else if (first_crd_rd_cycle != 0 && first_crd_rd_cycle + 1 < cycle)
      tb_error($sformatf("INIT_DONE clear in cycle %0d, after the first credit", access_cycle));
    if (value[0] && access_cycle < WALK)
      tb_error($sformatf(
               "INIT_DONE set in cycle %0d, before the %0d-cycle walk ends", access_cycle, WALK));
  end
  tb_check(first_done != 0, "INIT_DONE never set");
  wait_core(rd_id, STATUS_OK, "read after the walk");
  wait_stash(st_id, STATUS_OK, "stash after the walk");
  wait_quiet(50);

  // credits
  tb_check(
      first_crd_rd_cycle >= release_cycle + WALK &&
           first_crd_rd_cycle <= release_cycle + WALK + SLACK,
      $sformatf(
      "first RD credit in cycle %0d after reset, walk of %0d cycles",
      first_crd_rd_cycle - release_cycle,
      WALK
      ));
  tb_check(
      credit_pulses[0] == RD_CREDITS + 1 && credit_pulses[1] == WB_CREDITS &&
           credit_pulses[2] == ST_CREDITS + 1,
      $sformatf(
      "credits returned RD %0d WB %0d ST %0d", credit_pulses[0], credit_pulses[1], credit_pulses[2]
      ));
  tb_check(first_creq_cycle == first_crd_rd_cycle + 1, $sformatf(
           "core request accepted in cycle %0d, first RD credit in cycle %0d",
           first_creq_cycle,
           first_crd_rd_cycle
           ));
  tb_check(first_sreq_cycle == first_crd_st_cycle + 1, $sformatf(
           "stash request accepted in cycle %0d, first ST credit in cycle %0d",
           first_sreq_cycle,
           first_crd_st_cycle
           ));

  // the held maintenance command runs
  maint_wait(status);
  quiescent_check();
endtask
