// Pairs of operations to one set accepted 1 to 5 cycles apart: a write hit then a miss that evicts
// the written line, two misses, and a miss then a read of its dirty victim.
task automatic test_corner_same_set_pairs();
  int unsigned set;
  int unsigned ids[$];
  int unsigned id;
  int unsigned first;
  int unsigned second;
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] miss_a;
  logic [LINE_W-1:0] miss_b;

  u_core.strict_order = 1'b1;
  u_mem.rd_latency = 8;
  set = 20;
  for (int pattern = 0; pattern < 3; pattern++) begin
    for (int distance = 1; distance <= 5; distance++) begin
      set += 3;
      lines.delete();
      for (int i = 0; i < WAYS; i++) lines.push_back(line_at(set, 1 + i));
      miss_a = line_at(set, 100);
      miss_b = line_at(set, 101);

      // line 0 goes into the empty set first, then every line is hit once so that the victim of
      // the next miss is line 0
      expect_line(lines[0], '0, "first fill");
      ids.delete();
      for (int i = 1; i < WAYS; i++) begin
        core_read(lines[i], '0, id);
        ids.push_back(id);
      end
      foreach (ids[i]) wait_core(ids[i], STATUS_OK, "fill");
      ids.delete();
      for (int i = 0; i < WAYS; i++) begin
        core_read(lines[i], '0, id);
        ids.push_back(id);
      end
      foreach (ids[i]) wait_core(ids[i], STATUS_OK, "hit");

      case (pattern)
        0: begin
          core_write(lines[0], random_line(), '0, first);
          core_read(miss_a, '0, second, '0, distance - 1);
          wait_core(first, STATUS_OK, "write hit");
          wait_core(second, STATUS_OK, "miss behind a write hit");
          expect_line(lines[0], '0, "line written just before its eviction");
        end
        1: begin
          core_read(miss_a, '0, first);
          core_read(miss_b, '0, second, '0, distance - 1);
          wait_core(first, STATUS_OK, "first miss");
          wait_core(second, STATUS_OK, "second miss");
          expect_line(miss_a, '0, "first miss again");
          expect_line(miss_b, '0, "second miss again");
          tb_check(u_mem.reads_of(miss_a) == 1 && u_mem.reads_of(miss_b) == 1, $sformatf(
                   "two misses %0d cycles apart did not both stay in the set", distance));
        end
        default: begin
          write_line(lines[0], random_line(), '0);
          core_read(miss_a, '0, first);
          core_read(lines[0], '0, second, '0, distance - 1);
          wait_core(first, STATUS_OK, "miss");
          wait_core(second, STATUS_OK, "read of the dirty victim");
          tb_check(u_core.result_data(second) == shadow_of(lines[0]), $sformatf(
                   "dirty victim read %0d cycles behind its eviction", distance));
        end
      endcase
    end
  end
  quiescent_check();
  memory_check();
endtask
