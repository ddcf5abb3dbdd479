// The four main paths end to end: read miss, read hit, full-line write hit, and a full-line write
// miss whose dirty victim goes to memory.
task automatic test_smoke_paths();
  localparam int unsigned SET = 5;
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] victim;
  logic [LINE_BITS-1:0] data;
  logic [1:0] status;
  longint unsigned ar_before;
  longint unsigned aw_before;
  bit found;

  // read miss, then hit
  lines.push_back(line_at(SET, 1));
  ar_before = u_mem.ar_count;
  read_line(lines[0], '0, data, status);
  tb_check(status == STATUS_OK && data == u_mem.peek_line(lines[0]), "read miss data");
  tb_check(u_mem.ar_count == ar_before + 1, "read miss sends one AR");
  read_line(lines[0], '0, data, status);
  tb_check(status == STATUS_OK && data == u_mem.peek_line(lines[0]), "read hit data");
  tb_check(u_mem.ar_count == ar_before + 1, "read hit sends no AR");

  // full-line write hit
  write_line(lines[0], random_line(), '0);
  expect_line(lines[0], '0, "write hit");
  tb_check(u_mem.ar_count == ar_before + 1, "write hit sends no AR");

  // fill the set with dirty lines, no memory reads
  for (int i = 1; i < WAYS; i++) begin
    lines.push_back(line_at(SET, 1 + i));
    write_line(lines[i], random_line(), '0);
  end
  tb_check(u_mem.ar_count == ar_before + 1, "full-line write misses send no AR");
  wait_quiet(50);
  tb_check(u_mem.aw_count == 0, "no write-back before the set overflows");

  // one more line evicts a dirty victim
  aw_before = u_mem.aw_count;
  lines.push_back(line_at(SET, 1 + WAYS));
  write_line(lines[WAYS], random_line(), '0);
  wait_quiet(50);
  tb_check(u_mem.aw_count == aw_before + 1, "the overflowing write sends one write-back");
  if (u_mem.aw_log.size() > 0) begin
    victim = u_mem.aw_log[$].line;
    found  = 1'b0;
    foreach (lines[i]) if (lines[i] == victim && i < WAYS) found = 1'b1;
    tb_check(found, $sformatf("write-back of line %h, which is not in the full set", victim));
    tb_check(u_mem.peek_line(victim) == shadow_of(victim), "victim data in memory");
    tb_check(u_mem.writes_of(victim) == 1, "victim written once");
  end

  // every line reads back
  foreach (lines[i]) expect_line(lines[i], '0, "read back");
  quiescent_check();
  memory_check();
  foreach (lines[i]) begin
    tb_check(u_mem.peek_line(lines[i]) == shadow_of(lines[i]), $sformatf(
             "line %h in memory after the clean", lines[i]));
  end
endtask
