// Misses A and B to one set, 1 to 5 issue slots apart, with the slots between them filled by
// operations to other sets of the same tag bank or of other banks. B must decide from a row that
// holds A's allocation whatever the distance: both lines stay resident and are read again without
// an AR.
task automatic test_cex_window_depth();
  logic [LINE_W-1:0] line_a;
  logic [LINE_W-1:0] line_b;
  logic [LINE_W-1:0] filler;
  int unsigned id_a;
  int unsigned id_b;
  int unsigned id;
  int unsigned set;
  int unsigned index;

  index = 3800;
  for (int distance = 1; distance <= 5; distance++) begin
    for (int pattern = 0; pattern < 4; pattern++) begin
      set = (4 * distance + pattern) % SETS;
      line_a = line_at(set, index);
      line_b = line_at(set, index + 1);
      index += 2;

      // empty the cache
      maint_run(1'b1, 1'b0, '0, '0, LAST_LINE);
      wait_quiet(20);

      // A, fillers, B
      core_read(line_a, '0, id_a, SRC_W'(1));
      for (int slot = 1; slot < distance; slot++) begin
        filler = line_at(pattern[0] ? set ^ 5 : (set + slot) % SETS, index);
        index++;
        if (pattern[1]) core_write(filler, random_line(), '0, id, SRC_W'(2));
        else core_read(filler, '0, id, SRC_W'(2));
      end
      core_read(line_b, '0, id_b, SRC_W'(3));
      wait_core(id_a, STATUS_OK, "A");
      wait_core(id_b, STATUS_OK, "B");
      u_core.wait_idle();

      // both resident
      u_mem.clear_stats();
      expect_line(line_a, '0, "A again");
      expect_line(line_b, '0, "B again");
      tb_check(u_mem.ar_count == 0, $sformatf(
               "distance %0d pattern %0d: %0d ARs reading A and B again",
               distance,
               pattern,
               u_mem.ar_count
               ));
    end
  end
  quiescent_check();
  memory_check();
endtask
