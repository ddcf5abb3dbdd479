// A request is returned with RET_LINE_BUSY while a no-allocate read miss holds its line, and
// younger reads, writes and stashes of the line keep arriving while it sleeps. None of them may
// issue before it replays, and it must commit within the issue bound once the fill is back. The
// followed request is a full-line write, a partial write, a fifth read and a full-line stash in
// turn.
task automatic test_p1_line_sleeper();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  localparam logic [SRC_W-1:0] SLEEPER_SRC = 8'd0;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned HOLD_CYCLES = 60;  // R held while the younger requests pile up
  // test window, not a bound of the specification
  localparam longint unsigned TRAFFIC_WINDOW = 3_000;
  logic [LINE_W-1:0] line;
  logic [RTAG_W-1:0] tag;
  int unsigned id;
  int unsigned sleeper_id;
  int unsigned pick;
  int unsigned slept_rounds;
  bit slept;
  longint unsigned stop_at;
  cls_e cls;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  u_mem.rd_latency = 30;
  slept_rounds = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    line = line_at(2 * round + 1, 3200 + round);
    tag = RTAG_W'(round);

    // tracker for the line, R held
    u_mem.hold_r = 1'b1;
    core_read(line, PID_NOALLOC, id, SRC_W'(1));
    if (round == 2) begin
      for (int i = 1; i < MAX_READERS; i++) core_read(line, PID_NOALLOC, id, SRC_W'(1));
    end
    while (u_mem.reads_in_flight() == 0) @(posedge clk);

    // the followed request
    cls = round == 2 ? CLS_RD : (round == 3 ? CLS_ST : CLS_WB);
    watch_sleeper(cls, SLEEPER_SRC, tag, RET_LINE_BUSY, line);
    case (round)
      0:
      u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SLEEPER_SRC, int'(tag), 0,
                  sleeper_id);
      1:
      u_core.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), '0, SLEEPER_SRC,
                  int'(tag), 0, sleeper_id);
      2:
      u_core.send(OPC_READ, addr_of(line), '0, '0, PID_NOALLOC, SLEEPER_SRC, int'(tag), 0,
                  sleeper_id);
      default:
      u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SLEEPER_SRC, int'(tag),
                   1'b0, '0, 0, sleeper_id);
    endcase
    wait_sleep(500);

    // younger requests of the line, R released after a while
    stop_at = cycle + longint'(HOLD_CYCLES) + TRAFFIC_WINDOW;
    while (sleep_commit == 0 && cycle < stop_at) begin
      if (cycle + TRAFFIC_WINDOW >= stop_at) u_mem.hold_r = 1'b0;
      if (u_core.outstanding() + u_stash.outstanding() < 12 && $urandom_range(1) == 0) begin
        pick = $urandom_range(9);
        if (pick < 5) core_read(line, PID_NOALLOC, id, SRC_W'(1 + $urandom_range(2)));
        else if (pick < 7)
          u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0,
                       SRC_W'(1 + $urandom_range(1)), -1, 1'b0, '0, 0, id);
        else if (pick < 9)
          u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0,
                      SRC_W'(1 + $urandom_range(2)), -1, 0, id);
        else
          u_core.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), '0,
                      SRC_W'(1 + $urandom_range(2)), -1, 0, id);
      end
      @(posedge clk);
    end
    u_mem.hold_r = 1'b0;

    // its answer, then the rest drains
    if (cls == CLS_ST) u_stash.wait_done(sleeper_id);
    else u_core.wait_done(sleeper_id);
    u_core.wait_idle();
    u_stash.wait_idle();
    check_sleeper($sformatf("round %0d, class %0d", round, cls), slept);
    if (slept) slept_rounds++;
  end

  $display("tb_top: %0d of %0d rounds reached the line-busy sleep", slept_rounds, ROUNDS);
  tb_check(slept_rounds == ROUNDS, $sformatf(
           "only %0d of %0d rounds reached the line-busy sleep", slept_rounds, ROUNDS));
  u_mem.rd_latency = 20;
  quiescent_check();
  memory_check();
endtask
