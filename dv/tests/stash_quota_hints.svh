// Full-line stash misses to a partition at and over its maximum in way-mask and quota modes, a
// read of each stashed line sent as soon as its hint arrives, and traffic that runs to its end
// while the hint channel is held.
task automatic test_stash_quota_hints();
  localparam logic [CORE_W-1:0] CORE = 6'd12;
  logic [LINE_W-1:0] line;
  logic [PID_W-1:0] pid;
  logic [31:0] value;
  logic [31:0] drops_before;
  int unsigned id;
  int unsigned reads_before;
  int unsigned hints_before;
  longint unsigned limit;

  set_ctrl(1'b1, STASH_HINT);

  // AT AND OVER THE MAXIMUM
  for (int mode = int'(ENF_MASK); mode <= int'(ENF_QUOTA); mode++) begin
    pid = PID_W'(8 + mode);
    set_partition(pid, 16'hFFFF, 16'd0, 16'd1, 2'(mode), 1'b0);
    expect_line(line_at(4 * mode, 1), pid, "read that fills the partition");
    wait_quiet(30);
    u_apb.read_check(occ_reg(int'(pid)), 32'd1, '1, "OCC at the maximum");

    line = line_at(4 * mode + 1, 2);
    stash_write(line, random_line(), '1, 1'b1, pid, 1'b1, CORE, id);
    wait_stash(id, STATUS_OK, "stash at the maximum");
    wait_quiet(30);
    tb_check(u_mem.writes_of(line) == 1, $sformatf(
             "stash at the maximum in mode %0d: %0d memory writes", mode, u_mem.writes_of(line)));
    tb_check(u_stash.hint_count(CORE, line) == 0, "hint for a stash at the maximum");
    u_apb.read_check(occ_reg(int'(pid)), 32'd1, '1, "OCC after a stash at the maximum");

    // a second line, then the maximum lowered below the occupancy
    set_partition(pid, 16'hFFFF, 16'd0, 16'd2, 2'(mode), 1'b0);
    expect_line(line_at(4 * mode + 2, 3), pid, "read that fills the raised maximum");
    set_partition(pid, 16'hFFFF, 16'd0, 16'd1, 2'(mode), 1'b0);
    wait_quiet(30);
    u_apb.read_check(occ_reg(int'(pid)), 32'd2, '1, "OCC over the maximum");
    line = line_at(4 * mode + 3, 4);
    stash_write(line, random_line(), '1, 1'b1, pid, 1'b1, CORE, id);
    wait_stash(id, STATUS_OK, "stash over the maximum");
    wait_quiet(30);
    tb_check(u_mem.writes_of(line) == 1, $sformatf(
             "stash over the maximum in mode %0d: %0d memory writes", mode, u_mem.writes_of(line)));
    tb_check(u_stash.hint_count(CORE, line) == 0, "hint for a stash over the maximum");
    u_apb.read_check(occ_reg(int'(pid)), 32'd2, '1, "OCC after a stash over the maximum");
    expect_line(line, pid, "line written through");
  end

  // A READ RIGHT BEHIND THE HINT
  // The hint comes only once the stash data is in the data bank, so the read hits and sends no AR.
  for (int i = 0; i < 8; i++) begin
    line = line_at(i, 40 + i);
    reads_before = u_mem.reads_of(line);
    hints_before = u_stash.hints.size();
    stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, CORE, id);
    limit = cycle + 2000;
    while (u_stash.hints.size() == hints_before && cycle < limit) @(posedge clk);
    if (u_stash.hints.size() == hints_before) begin
      tb_error($sformatf("no hint for the stash of line %h", line));
      continue;
    end
    expect_line(line, '0, "read sent on the hint");
    tb_check(u_mem.reads_of(line) == reads_before, $sformatf(
             "read of line %h sent on its hint went to memory", line));
    wait_stash(id, STATUS_OK, "stash with a hint");
  end

  // A HELD HINT CHANNEL
  // Traffic with hints runs to its end while the channel is held, the queue fills and drops hints,
  // and no more than one queue of hints comes out when the channel is released.
  for (int s = 0; s < 4; s++) for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < 64; i++) hot_lines.push_back(line_at($urandom_range(SETS - 1), 300 + i));
  traffic_pids.push_back('0);
  pct_read = 30;
  pct_full = 15;
  pct_part = 10;
  set_backpressure(20);
  u_stash.hint_stall_pct = 0;
  u_stash.hint_hold = 1'b1;
  reg_read(REG_HINT_DROP_COUNT, drops_before);
  hints_before = u_stash.hints.size();
  start_traffic(2000, 32);
  while (traffic_running > 0) @(posedge clk);
  u_core.wait_idle();
  u_stash.wait_idle();
  tb_check(u_stash.hints.size() == hints_before, "hint taken while the channel was held");
  reg_read(REG_HINT_DROP_COUNT, value);
  $display("stash_quota_hints: %0d hints dropped while the channel was held", value - drops_before);
  tb_check(value > drops_before, "the hint queue never filled while the channel was held");
  u_stash.hint_hold = 1'b0;
  wait_quiet(100);
  tb_check(u_stash.hints.size() - hints_before <= HINT_DEPTH, $sformatf(
           "%0d hints came out of a queue of %0d", u_stash.hints.size() - hints_before, HINT_DEPTH
           ));
  tb_check(u_stash.hints.size() > hints_before, "no hint came out after the release");
  reg_write(REG_IRQ_STATUS, 32'h1FF);
  quiescent_check();
  memory_check();
endtask
