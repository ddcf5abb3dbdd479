// Every way of one set held by a tracker: one more miss to the set waits until a fill closes.
task automatic test_corner_set_all_held();
  localparam int unsigned SET = 9;
  int unsigned ids[$];
  int unsigned id;
  longint unsigned ar_before;
  longint unsigned first_r;

  u_mem.rd_latency = 30;
  u_mem.hold_r = 1'b1;
  ar_before = u_mem.ar_count;
  for (int i = 0; i <= WAYS; i++) begin
    core_read(line_at(SET, 1 + i), '0, id, SRC_W'(i % 4));
    ids.push_back(id);
  end

  // one AR per way, none for the extra miss while the fills are held
  wait_cycles(400);
  tb_check(u_mem.ar_count == ar_before + longint'(WAYS), $sformatf(
           "%0d ARs with every way of the set held, expected %0d", u_mem.ar_count - ar_before, WAYS
           ));

  // released fills let the last miss through
  first_r = cycle;
  u_mem.hold_r = 1'b0;
  foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("read %0d of the full set", i));
  tb_check(u_mem.ar_count == ar_before + longint'(WAYS) + 1, "the waiting miss reads memory once");
  if (u_mem.ar_log.size() > 0)
    tb_check(u_mem.ar_log[$].cycle > first_r, "the waiting miss read memory before a fill");

  // every line reads back
  for (int i = 0; i <= WAYS; i++) expect_line(line_at(SET, 1 + i), '0, "read back");
  quiescent_check();
  memory_check();
endtask
