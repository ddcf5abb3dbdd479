// A core write racing a read miss to the same line, in both orders and at distances of 0 to 6
// cycles, from the core port alone and from the stash port against the core port.
task automatic test_corner_wb_read_race();
  int unsigned index;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] old_data;
  logic [LINE_BITS-1:0] new_data;
  logic [LINE_BITS-1:0] seen;
  int unsigned rd_id;
  int unsigned wr_id;

  u_core.strict_order = 1'b1;
  u_mem.rd_latency = 12;
  u_mem.lat_jitter = 8;
  index = 1;
  for (int variant = 0; variant < 3; variant++) begin
    for (int gap = 0; gap <= 6; gap++) begin
      for (int write_first = 0; write_first < 2; write_first++) begin
        line = line_at(index * 7, index);
        index++;
        old_data = u_mem.peek_line(line);
        new_data = random_line();
        // variant 0 core write against a read miss, 1 the same with the line cached clean,
        // 2 a stash write against a read miss
        if (variant == 1) expect_line(line, '0, "warm the line");
        if (variant == 2) begin
          if (write_first != 0) begin
            stash_write(line, new_data, '1, 1'b1, '0, 1'b0, '0, wr_id);
            wait_cycles(gap);
            core_read(line, '0, rd_id);
          end else begin
            core_read(line, '0, rd_id);
            wait_cycles(gap);
            stash_write(line, new_data, '1, 1'b1, '0, 1'b0, '0, wr_id);
          end
          wait_stash(wr_id, STATUS_OK, "racing stash");
        end else begin
          if (write_first != 0) begin
            core_write(line, new_data, '0, wr_id);
            core_read(line, '0, rd_id, '0, gap);
          end else begin
            core_read(line, '0, rd_id);
            core_write(line, new_data, '0, wr_id, '0, gap);
          end
          wait_core(wr_id, STATUS_OK, "racing write");
        end
        wait_core(rd_id, STATUS_OK, "racing read");
        seen = u_core.result_data(rd_id);
        tb_check(seen == old_data || seen == new_data, $sformatf(
                 "racing read of line %h returned neither the old nor the new data", line));
        expect_line(line, '0, "read after the write completed");
      end
    end
  end
  quiescent_check();
  memory_check();
endtask
