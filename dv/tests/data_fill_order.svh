// Fills of one data bank from several fill buffers, popped back to back. Every tracker takes a
// read miss to a set of data bank 1, most with a dirty victim and some with merged readers, while
// R is held. A partial write and a full-line stash to some of the lines wait behind their
// trackers. R is then released with the first beats of every burst ahead of the second beats, so
// that the fills reach the bank queue together. In a second part the bank queue is backed up with
// read hits while the responses are held, and a miss with a dirty victim follows, so that its fill
// waits behind the read of its victim and the queue then pops back to back. Every line is read
// back and the checker compares every answer and write-back with the model.

localparam int unsigned FILL_ROUNDS = 12;
localparam int unsigned FILL_BANK = 1;
localparam int unsigned QUEUED_ROUNDS = 24;

int unsigned fill_bank_writes;  // fill commits of the bank, as trackers installing a way
int unsigned fill_close_runs;  // tracker closes in consecutive cycles
longint unsigned fill_last_close;
bit fill_watch = 1'b0;
logic [TRACKERS-1:0] fill_trk_free_last;

initial begin
  forever begin
    @(posedge clk);
    if (fill_watch && rst_n) begin
      if (commit.valid && !commit.ret && commit.trk_alloc && commit.trk_has_way &&
          int'(commit.set) % 4 == int'(FILL_BANK))
        fill_bank_writes++;
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_free[t] && !fill_trk_free_last[t]) begin
          if (fill_last_close + 2 >= cycle && fill_last_close != cycle) fill_close_runs++;
          fill_last_close = cycle;
        end
      end
    end
    fill_trk_free_last = trk_free;
  end
end

task automatic test_data_fill_order();
  logic [LINE_W-1:0] sets_lines[$];
  logic [LINE_W-1:0] misses[$];
  logic [LINE_W-1:0] line;
  int unsigned bank_sets[$];
  int unsigned ids[$];
  int unsigned id;
  int unsigned fresh;
  longint unsigned ar_before;
  longint unsigned limit;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BYTES-1:0] be;

  for (int s = 0; s < SETS; s++)
    if (s % 4 == int'(FILL_BANK) && bank_sets.size() < 4) bank_sets.push_back(s);
  set_ctrl(1'b1, 2'd1);
  u_mem.rd_latency = 30;
  fresh = 0;
  fill_watch = 1'b1;

  for (int unsigned round = 0; round < FILL_ROUNDS; round++) begin
    // dirty lines in every way of the bank's sets, so that the misses have dirty victims
    sets_lines.delete();
    foreach (bank_sets[i]) begin
      for (int w = 0; w < WAYS; w++) begin
        line = line_at(bank_sets[i], 3000 + fresh);
        fresh++;
        sets_lines.push_back(line);
        core_write(line, random_line(), '0, id, SRC_W'(w % 4));
      end
    end
    u_core.wait_idle();

    // one miss per tracker, spread over the sets of the bank, and readers merged into some
    u_mem.hold_r = 1'b1;
    ar_before = u_mem.ar_count;
    misses.delete();
    ids.delete();
    for (int t = 0; t < TRACKERS; t++) begin
      line = line_at(bank_sets[t%bank_sets.size()], 3000 + fresh);
      fresh++;
      misses.push_back(line);
      core_read(line, '0, id, SRC_W'(t % 4));
      ids.push_back(id);
    end
    limit = cycle + 3000;
    while (u_mem.ar_count < ar_before + longint'(TRACKERS) && cycle < limit) @(posedge clk);
    tb_check(u_mem.ar_count == ar_before + longint'(TRACKERS), $sformatf(
             "round %0d: %0d AXI reads, expected %0d", round, u_mem.ar_count - ar_before, TRACKERS
             ));
    for (int t = 0; t < TRACKERS; t += 2) begin
      for (int r = 0; r <= t % 3; r++) begin
        core_read(misses[t], '0, id, SRC_W'(4 + r));
        ids.push_back(id);
      end
    end

    // writes that land behind the fills of their lines
    for (int t = 1; t < TRACKERS; t += 3) begin
      data = random_line();
      be   = random_be();
      if (t % 2 == 1) core_write_part(misses[t], data, be, '0, id, SRC_W'(t % 4));
      else stash_write(misses[t], data, '1, 1'b1, '0, 1'b0, '0, id);
    end
    wait_cycles(50);

    // every fill at once, in random ID order, first beats ahead of second beats
    u_core.rsp_stall_pct = (round % 3) * 30;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.first_beats_first = round % 2 == 0;
    u_mem.hold_r = 1'b0;
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("round %0d read %0d", round, i));
    u_core.rsp_stall_pct = 0;
    u_core.wait_idle();
    while (!u_stash.idle()) @(posedge clk);

    // every line of the round read back, resident or not
    foreach (misses[i]) expect_line(misses[i], '0, $sformatf("round %0d filled line", round));
    foreach (sets_lines[i])
    expect_line(sets_lines[i], '0, $sformatf("round %0d victim line", round));
  end

  // fills behind the reads of their victims in a backed-up bank queue
  u_mem.interleave = 1'b0;
  u_mem.reorder = 1'b0;
  u_mem.rd_latency = 16;
  for (int unsigned round = 0; round < QUEUED_ROUNDS; round++) begin
    sets_lines.delete();
    foreach (bank_sets[i]) begin
      for (int w = 0; w < WAYS; w++) begin
        line = line_at(bank_sets[i], 3000 + fresh);
        fresh++;
        sets_lines.push_back(line);
        core_write(line, random_line(), '0, id, SRC_W'(w % 4));
      end
    end
    u_core.wait_idle();
    ids.delete();
    u_core.rsp_stall_pct = 100;
    for (int k = 0; k < 2 + int'(round % 3); k++) begin
      core_read(sets_lines[(round+k)%sets_lines.size()], '0, id, SRC_W'(k % 4));
      ids.push_back(id);
    end
    line = line_at(bank_sets[round%bank_sets.size()], 3000 + fresh);
    fresh++;
    core_read(line, '0, id, SRC_W'(4));
    ids.push_back(id);
    wait_cycles(40 + round % 8);
    u_core.rsp_stall_pct = 0;
    foreach (ids[i]) wait_core(ids[i], STATUS_OK, $sformatf("queued round %0d read %0d", round, i));
    foreach (sets_lines[i])
    expect_line(sets_lines[i], '0, $sformatf("queued round %0d victim line", round));
  end
  fill_watch = 1'b0;
  u_mem.reorder = 1'b0;
  u_mem.first_beats_first = 1'b0;
  $display(
      "tb_top: %0d fills allocated in data bank %0d, %0d tracker closes within 2 cycles of the one before",
      fill_bank_writes, FILL_BANK, fill_close_runs);
  tb_check(fill_bank_writes >= FILL_ROUNDS * TRACKERS + QUEUED_ROUNDS, $sformatf(
           "%0d fills allocated in data bank %0d, expected %0d",
           fill_bank_writes,
           FILL_BANK,
           FILL_ROUNDS * TRACKERS + QUEUED_ROUNDS
           ));
  tb_check(fill_close_runs >= FILL_ROUNDS * 2, "too few fills closed back to back");
  quiescent_check();
  memory_check();
endtask
