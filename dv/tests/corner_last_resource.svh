// A miss with a dirty victim right behind an operation that takes the last write-back entry, or
// the last tracker, with a hit to the same set right behind the miss.
task automatic test_corner_last_resource();
  int unsigned set;
  int unsigned other;
  int unsigned ids[$];
  int unsigned id;
  int unsigned first;
  int unsigned miss;
  int unsigned hit;
  logic [LINE_W-1:0] resident[$];

  u_core.strict_order = 1'b1;
  other = 0;
  for (int round = 0; round < 6; round++) begin
    set = 2 * round + 1;

    // a set full of dirty lines, the last one also read so that it stays resident
    resident.delete();
    for (int i = 0; i < WAYS; i++) begin
      resident.push_back(line_at(set, 1 + i + 100 * round));
      write_line(resident[i], random_line(), '0);
    end
    expect_line(resident[WAYS-1], '0, "resident line");

    ids.delete();
    if (round % 2 == 0) begin
      // all but one write-back entry held by write-arounds that cannot send their data
      u_mem.hold_w = 1'b1;
      for (int i = 0; i < WB_ENTRIES - 1; i++) begin
        core_write_part(line_at(set + 1, 1000 + other), random_line(), random_be(), '0, id);
        other++;
        ids.push_back(id);
      end
      foreach (ids[i]) wait_core(ids[i], STATUS_OK, "write-around");
      core_write_part(line_at(set + 1, 1000 + other), random_line(), random_be(), '0, first);
      other++;
    end else begin
      // all but one tracker held by misses whose data is held back
      u_mem.hold_r = 1'b1;
      for (int i = 0; i < TRACKERS - 1; i++) begin
        core_read(line_at(set + 1, 1000 + other), '0, id, SRC_W'(i % 4));
        other++;
        ids.push_back(id);
      end
      wait_cycles(40);
      core_read(line_at(set + 1, 1000 + other), '0, first, SRC_W'(3));
      other++;
      ids.push_back(first);
    end
    core_read(line_at(set, 5000 + round), '0, miss);
    core_read(resident[WAYS-1], '0, hit);
    wait_cycles(60);
    release_holds();
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, "operation holding a resource");
    wait_core(first, STATUS_OK, "operation taking the last resource");
    wait_core(miss, STATUS_OK, "miss with a dirty victim");
    wait_core(hit, STATUS_OK, "hit behind the miss");
    tb_check(u_core.result_data(hit) == shadow_of(resident[WAYS-1]), "hit behind the miss");
    wait_quiet(20);
    foreach (resident[i]) expect_line(resident[i], '0, "resident line after the miss");
  end
  quiescent_check();
  memory_check();
endtask
