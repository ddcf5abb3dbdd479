// Every way of a set is held by a read miss while the memory is slow, and a miss to the set is
// returned with RET_SET_FULL. Younger read misses, full-line writes and full-line stashes of the set
// keep arriving while it sleeps. None of them may allocate a way of the set before it replays, and
// it must commit within the issue bound once a fill of the set is back. The followed miss is a
// full-line write, a read, a full-line stash and a read again in turn.
task automatic test_p2_set_sleeper();
  localparam logic [SRC_W-1:0] SLEEPER_SRC = 8'd0;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned HOLD_CYCLES = 60;  // R held while the younger misses pile up
  // test window, not a bound of the specification
  localparam longint unsigned TRAFFIC_WINDOW = 3_000;
  logic [LINE_W-1:0] line;
  logic [RTAG_W-1:0] tag;
  int unsigned id;
  int unsigned sleeper_id;
  int unsigned next_index;
  int unsigned set;
  int unsigned pick;
  int unsigned slept_rounds;
  bit slept;
  longint unsigned ars;
  longint unsigned stop_at;
  cls_e cls;

  u_mem.rd_latency = 60;
  next_index = 3400;
  slept_rounds = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    set = 2 * round + 8;
    tag = RTAG_W'(round);

    // every way of the set held by a read miss, R held
    u_mem.hold_r = 1'b1;
    ars = u_mem.ar_count;
    for (int way = 0; way < WAYS; way++) begin
      core_read(line_at(set, next_index), '0, id, SRC_W'(1));
      next_index++;
    end
    while (u_mem.ar_count < ars + longint'(WAYS)) @(posedge clk);

    // the followed miss
    line = line_at(set, next_index);
    next_index++;
    cls = round == 0 ? CLS_WB : (round == 2 ? CLS_ST : CLS_RD);
    watch_sleeper(cls, SLEEPER_SRC, tag, RET_SET_FULL, line);
    case (round)
      0:
      u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SLEEPER_SRC, int'(tag), 0,
                  sleeper_id);
      2:
      u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, '0, SLEEPER_SRC, int'(tag),
                   1'b0, '0, 0, sleeper_id);
      default:
      u_core.send(OPC_READ, addr_of(line), '0, '0, '0, SLEEPER_SRC, int'(tag), 0, sleeper_id);
    endcase
    wait_sleep(500);

    // younger misses of the set, then slow fills with R backpressure
    stop_at = cycle + longint'(HOLD_CYCLES) + TRAFFIC_WINDOW;
    while (sleep_commit == 0 && cycle < stop_at) begin
      if (cycle + TRAFFIC_WINDOW >= stop_at && u_mem.hold_r) begin
        u_mem.r_stall_pct = 50;
        u_mem.hold_r = 1'b0;
      end
      if (u_core.outstanding() + u_stash.outstanding() < 12 && $urandom_range(1) == 0) begin
        pick = $urandom_range(9);
        if (pick < 6) core_read(line_at(set, next_index), '0, id, SRC_W'(1 + $urandom_range(2)));
        else if (pick < 8)
          u_stash.send(OPC_WRITE_FULL, addr_of(line_at(set, next_index)), random_line(), '1, '0,
                       SRC_W'(1 + $urandom_range(1)), -1, 1'b0, '0, 0, id);
        else
          u_core.send(OPC_WRITE_FULL, addr_of(line_at(set, next_index)), random_line(), '1, '0,
                      SRC_W'(1 + $urandom_range(2)), -1, 0, id);
        next_index++;
      end
      @(posedge clk);
    end
    u_mem.hold_r = 1'b0;

    // its answer, then the rest drains
    if (cls == CLS_ST) u_stash.wait_done(sleeper_id);
    else u_core.wait_done(sleeper_id);
    u_core.wait_idle();
    u_stash.wait_idle();
    u_mem.r_stall_pct = 0;
    check_sleeper($sformatf("round %0d, class %0d", round, cls), slept);
    if (slept) slept_rounds++;
  end

  $display("tb_top: %0d of %0d rounds reached the set-full sleep", slept_rounds, ROUNDS);
  tb_check(slept_rounds == ROUNDS, $sformatf(
           "only %0d of %0d rounds reached the set-full sleep", slept_rounds, ROUNDS));
  u_mem.rd_latency = 20;
  quiescent_check();
  memory_check();
endtask
