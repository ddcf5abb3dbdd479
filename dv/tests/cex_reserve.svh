// A read miss whose victim is dirty waits for a write-back entry while write-arounds of a
// no-allocate partition keep arriving in the WB class. The freed entry is kept for the read, so it
// completes while the write-arounds go on.
task automatic test_cex_reserve();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  // test window, not a bound of the specification
  localparam longint unsigned READ_WINDOW = 3_000;
  logic [LINE_W-1:0] line;
  int unsigned ids[$];
  int unsigned id;
  int unsigned read_id;
  int unsigned other;
  int unsigned set;
  longint unsigned released;
  longint unsigned stop_at;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, 2'd0, 1'b1);
  u_mem.w_stall_pct = 30;

  other = 0;
  for (int round = 0; round < 4; round++) begin
    set = round;

    // set full of dirty lines
    for (int way = 0; way < WAYS; way++)
    write_line(line_at(set, 2400 + 16 * round + way), random_line(), '0);

    // every write-back entry taken by a write-around
    u_mem.hold_w = 1'b1;
    ids.delete();
    for (int i = 0; i < WB_ENTRIES; i++) begin
      core_write_part(line_at(8 + (other % 8), 2600 + other), random_line(), random_be(),
                      PID_NOALLOC, id);
      other++;
      ids.push_back(id);
    end
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write-around");

    // the read needs an entry for its dirty victim
    line = line_at(set, 2500 + round);
    core_read(line, '0, read_id, SRC_W'(1));
    wait_cycles(30);

    // younger write-arounds compete for every freed entry
    u_mem.hold_w = 1'b0;
    released = cycle;
    stop_at = cycle + READ_WINDOW;
    while (!u_core.done(
        read_id
    ) && cycle < stop_at) begin
      if (u_core.outstanding() < WB_CREDITS) begin
        core_write_part(line_at(8 + (other % 8), 2600 + other), random_line(), random_be(),
                        PID_NOALLOC, id);
        other++;
      end
      @(posedge clk);
    end
    tb_check(u_core.done(read_id), $sformatf(
             "read of line %h not answered %0d cycles after W was released", line, READ_WINDOW));
    if (u_core.done(read_id)) begin
      $display("tb_top: read answered %0d cycles after W was released", cycle - released);
      tb_check(u_core.result_status(read_id) == STATUS_OK && u_core.result_data(read_id
               ) == shadow_of(line), $sformatf("read of line %h returns wrong data", line));
    end
    u_core.wait_idle();
  end
  u_mem.w_stall_pct = 0;
  quiescent_check();
  memory_check();
endtask
