// Every WB and ST credit cycling while one data bank is kept busy by partial writes, with a
// scoreboard on every line. A write slot reused before its data reached the bank shows up as
// another request's data in a line.
task automatic test_corner_credit_cycling();
  localparam int unsigned OPS = 1500;
  logic [LINE_W-1:0] core_lines[$];
  logic [LINE_W-1:0] stash_lines[$];
  logic [LINE_W-1:0] line;
  int unsigned id;
  int unsigned pick;

  // lines of data bank 0, all resident
  for (int s = 0; s < SETS && core_lines.size() < 12; s += 4) begin
    for (int i = 0; i < WAYS - 1 && i < 3; i++) core_lines.push_back(line_at(s, 1 + i));
    stash_lines.push_back(line_at(s, 50));
  end
  foreach (core_lines[i]) write_line(core_lines[i], random_line(), '0);
  foreach (stash_lines[i]) write_line(stash_lines[i], random_line(), '0);
  wait_quiet(20);

  u_core.wd_gap_pct  = 30;
  u_stash.wd_gap_pct = 30;
  for (int n = 0; n < OPS; n++) begin
    pick = $urandom_range(99);
    if (pick < 60) begin
      line = core_lines[$urandom_range(core_lines.size()-1)];
      core_write_part(line, random_line(), random_be(), '0, id, SRC_W'(n % 4));
    end else if (pick < 80) begin
      line = core_lines[$urandom_range(core_lines.size()-1)];
      core_write(line, random_line(), '0, id, SRC_W'(n % 4));
    end else begin
      line = stash_lines[$urandom_range(stash_lines.size()-1)];
      stash_write(line, random_line(), random_be(), $urandom_range(1) == 1, '0, 1'b0, '0, id);
    end
    while (u_core.outstanding() + u_stash.outstanding() > 40) @(posedge clk);
  end
  u_core.wait_idle();
  u_stash.wait_idle();
  u_core.wd_gap_pct  = 0;
  u_stash.wd_gap_pct = 0;

  foreach (core_lines[i]) expect_line(core_lines[i], '0, "core line after credit cycling");
  foreach (stash_lines[i]) expect_line(stash_lines[i], '0, "stash line after credit cycling");
  quiescent_check();
  memory_check();
endtask
