// Credits come back at the points the specification names: a read's at its commit, so held
// responses keep no RD credit, and a write's or stash's only after its completion has been taken.
// While one class waits for its completions, the other classes keep running.
task automatic test_credit_return();
  localparam int unsigned REQS = 8;
  localparam int unsigned WB_REQS = WB_CREDITS < int'(REQS) ? WB_CREDITS : REQS;
  localparam int unsigned ST_REQS = ST_CREDITS < int'(REQS) ? ST_CREDITS : REQS;
  localparam int unsigned OTHERS = 4;
  localparam int unsigned HOLD_CYCLES = 200;
  logic [LINE_W-1:0] read_lines[REQS];
  logic [LINE_W-1:0] write_lines[REQS];
  logic [LINE_W-1:0] stash_lines[REQS];
  int unsigned ids[$];
  int unsigned id;

  for (int i = 0; i < int'(REQS); i++) begin
    read_lines[i]  = line_at(i, 3700);
    write_lines[i] = line_at(i, 3701);
    stash_lines[i] = line_at(i, 3702);
    write_line(read_lines[i], random_line(), '0);
    write_line(write_lines[i], random_line(), '0);
    write_line(stash_lines[i], random_line(), '0);
  end
  wait_quiet(30);

  clear_counts();

  // RD credits return at commit while every response is held
  u_core.rsp_stall_pct = 100;
  for (int i = 0; i < int'(REQS); i++) begin
    core_read(read_lines[i], '0, id);
    ids.push_back(id);
  end
  wait_cycles(HOLD_CYCLES);
  $display("tb_top: responses held: %0d reads committed, %0d RD credits back, %0d responses",
           rd_commits, rd_credits, rsp_taken);
  tb_check(rd_commits == REQS && rsp_taken == 0, $sformatf(
           "%0d reads committed and %0d responses taken with responses held, expected %0d and 0",
           rd_commits,
           rsp_taken,
           REQS
           ));
  tb_check(rd_credits == REQS, $sformatf(
           "%0d RD credits back after %0d committed reads with responses held", rd_credits, REQS));
  u_core.rsp_stall_pct = 0;
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, "read with responses held");
  ids.delete();

  // WB credits wait for the completions, while reads and stashes go on
  u_core.cmp_stall_pct = 100;
  for (int i = 0; i < int'(WB_REQS); i++) begin
    core_write(write_lines[i], random_line(), '0, id);
    ids.push_back(id);
  end
  for (int i = 0; i < int'(OTHERS); i++) begin
    expect_line(read_lines[i], '0, "read while completions are held");
    stash_write(stash_lines[i], random_line(), '1, 1'b1, '0, 1'b0, '0, id);
    wait_stash(id, STATUS_OK, "stash while core completions are held");
  end
  wait_cycles(HOLD_CYCLES);
  $display("tb_top: completions held: %0d writes committed, %0d WB credits back", wb_commits,
           wb_credits);
  tb_check(wb_commits == WB_REQS, $sformatf(
           "%0d of %0d writes committed with completions held", wb_commits, WB_REQS));
  tb_check(
      wb_credits == 0 && cmp_taken == 0, $sformatf(
      "%0d WB credits back and %0d completions taken with completions held", wb_credits, cmp_taken
      ));
  u_core.cmp_stall_pct = 0;
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write with completions held");
  ids.delete();
  wait_quiet(30);
  tb_check(wb_credits == WB_REQS, $sformatf(
           "%0d WB credits back after %0d completions", wb_credits, WB_REQS));

  // ST credits wait for the stash completions, while reads and writes go on
  u_stash.cmp_stall_pct = 100;
  for (int i = 0; i < int'(ST_REQS); i++) begin
    stash_write(stash_lines[i], random_line(), '1, 1'b1, '0, 1'b0, '0, id);
    ids.push_back(id);
  end
  for (int i = 0; i < int'(OTHERS); i++) begin
    expect_line(read_lines[OTHERS+i], '0, "read while stash completions are held");
    write_line(write_lines[i], random_line(), '0);
  end
  wait_cycles(HOLD_CYCLES);
  $display("tb_top: stash completions held: %0d stashes committed, %0d ST credits back",
           st_commits - OTHERS, st_credits - OTHERS);
  tb_check(st_commits == OTHERS + ST_REQS, $sformatf(
           "%0d of %0d stashes committed with completions held", st_commits - OTHERS, ST_REQS));
  tb_check(st_credits == OTHERS && scmp_taken == OTHERS, $sformatf(
           "%0d ST credits back and %0d stash completions taken with completions held",
           st_credits - OTHERS,
           scmp_taken - OTHERS
           ));
  u_stash.cmp_stall_pct = 0;
  foreach (ids[i]) wait_stash(ids[i], STATUS_OK, "stash with completions held");
  ids.delete();
  wait_quiet(30);
  tb_check(st_credits == OTHERS + ST_REQS, $sformatf(
           "%0d ST credits back after %0d stash completions", st_credits, OTHERS + ST_REQS));

  tb_check(early_credits == 0, $sformatf(
           "a WB or ST credit came back ahead of its completion in %0d cycles", early_credits));
  quiescent_check();
  memory_check();
endtask
