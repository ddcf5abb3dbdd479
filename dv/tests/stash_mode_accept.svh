// A full-line stash miss is accepted in one stash mode, sleeps on the tracker of a no-allocate
// read of its line, and commits long after the mode has been changed. Allocation, write-through
// and the hint must follow the mode in force when the stash was accepted.
task automatic test_stash_mode_accept();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  localparam logic [SRC_W-1:0] SLEEPER_SRC = 8'd0;
  localparam int unsigned CASES = 6;
  localparam int unsigned CTRL_SETTLE = 12;  // past the cycles a CTRL write takes to apply
  localparam stash_mode_e ACCEPT_MODE[CASES] = '{
      STASH_LLC,
      STASH_OFF,
      STASH_HINT,
      STASH_OFF,
      STASH_LLC,
      STASH_HINT
  };
  localparam stash_mode_e COMMIT_MODE[CASES] = '{
      STASH_OFF,
      STASH_LLC,
      STASH_OFF,
      STASH_HINT,
      STASH_HINT,
      STASH_LLC
  };
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [CORE_W-1:0] core;
  int unsigned id;
  int unsigned read_id;
  int unsigned writes_before;
  int unsigned reads_before;
  int unsigned reached;
  bit allocates;
  longint unsigned ctrl_cycle;
  string what;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  u_mem.rd_latency = 30;
  reached = 0;

  for (int k = 0; k < CASES; k++) begin
    line = line_at(k + 1, 3600 + k);
    data = random_line();
    core = CORE_W'(10 + k);
    allocates = ACCEPT_MODE[k] != STASH_OFF;
    what = $sformatf("stash accepted in mode %0d, committed in mode %0d", ACCEPT_MODE[k],
                     COMMIT_MODE[k]);
    set_ctrl(1'b1, ACCEPT_MODE[k]);
    wait_cycles(CTRL_SETTLE);

    // the stash sleeps on the read's tracker
    u_mem.hold_r = 1'b1;
    core_read(line, PID_NOALLOC, read_id, SRC_W'(1));
    while (u_mem.reads_in_flight() == 0) @(posedge clk);
    watch_sleeper(CLS_ST, SLEEPER_SRC, RTAG_W'(k), RET_LINE_BUSY, line);
    u_stash.send(OPC_WRITE_FULL, addr_of(line), data, '1, '0, SLEEPER_SRC, k, 1'b1, core, 0, id);
    shadow[line] = data;
    wait_sleep(500);

    // mode changed while it sleeps
    set_ctrl(1'b1, COMMIT_MODE[k]);
    ctrl_cycle = cycle;
    wait_cycles(2 * CTRL_SETTLE);
    u_mem.hold_r = 1'b0;
    wait_stash(id, STATUS_OK, what);
    u_core.wait_done(read_id);
    wait_quiet(30);
    sleep_watch = 1'b0;

    if (sleep_returns == 0 || sleep_commit <= ctrl_cycle + longint'(CTRL_SETTLE)) begin
      tb_error($sformatf(
               "%s: did not sleep across the mode change (%0d returns, commit in cycle %0d, CTRL written in cycle %0d)",
               what,
               sleep_returns,
               sleep_commit,
               ctrl_cycle
               ));
    end else begin
      reached++;
    end

    // outcome of the mode at acceptance
    writes_before = u_mem.writes_of(line);
    tb_check(
        writes_before == (allocates ? 0 : 1), $sformatf(
        "%s: %0d memory writes of the line, expected %0d", what, writes_before, allocates ? 0 : 1));
    tb_check(u_stash.hint_count(core, line) == (ACCEPT_MODE[k] == STASH_HINT ? 1 : 0), $sformatf(
             "%s: %0d hints", what, u_stash.hint_count(core, line)));
    reads_before = u_mem.reads_of(line);
    expect_line(line, '0, what);
    tb_check(u_mem.reads_of(line) == reads_before + (allocates ? 0 : 1), $sformatf(
             "%s: %0d memory reads by the read after it, expected %0d",
             what,
             u_mem.reads_of(
                 line
             ) - reads_before,
             allocates ? 0 : 1
             ));
  end

  $display("tb_top: %0d of %0d stashes slept across the mode change", reached, CASES);
  set_ctrl(1'b1, STASH_HINT);
  u_mem.rd_latency = 20;
  quiescent_check();
  memory_check();
endtask
