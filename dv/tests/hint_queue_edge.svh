// With the hint channel held and the queue full, the hint ready is raised for one cycle before, in
// or after the cycle in which a new hint joins the queue, the release of its stash's ST slot. A
// distinct hint must be dropped when the head leaves in that cycle, and a hint equal to the leaving
// head merged and not sent again. A hint that comes one cycle after the head left is queued.

localparam int unsigned HINT_ENTRIES = 32;
localparam int unsigned HINT_LINES = 4;

// Sampled with the checker, before the edge, because the hint ready of an armed test is one cycle
// wide.
longint unsigned hint_release_cycle;
longint unsigned hint_take_cycle;
int unsigned hint_takes = 0;

always @(posedge clk) begin
  if (slot_release && slot_release_cls == CLS_ST) hint_release_cycle <= cycle;
  if (hint_take) begin
    hint_take_cycle <= cycle;
    hint_takes <= hint_takes + 1;
  end
end

// Sends one stash hit with a hint and waits until its ST slot has been released.
task automatic hint_stash(input logic [LINE_W-1:0] line, input logic [CORE_W-1:0] core,
                          input string what);
  int unsigned id;
  longint unsigned limit;
  stash_write(line, random_line(), '1, 1'b1, '0, 1'b1, core, id);
  wait_stash(id, STATUS_OK, what);
  limit = cycle + 2000;
  while (u_chk.u_model.hint_pending.size() > 0 && cycle < limit) @(posedge clk);
  tb_check(u_chk.u_model.hint_pending.size() == 0, $sformatf(
           "%s: ST slot not released 2,000 cycles after the completion", what));
endtask

task automatic test_hint_queue_edge();
  localparam int unsigned ROUNDS = 3;
  logic [LINE_W-1:0] lines[HINT_LINES];
  int unsigned expected[logic [CORE_W+LINE_W-1:0]];
  logic [CORE_W+LINE_W-1:0] key;
  logic [CORE_W+LINE_W-1:0] head;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int unsigned drops_expected;
  int unsigned next_core;
  int unsigned next_line;
  int unsigned seen;
  int offset;
  bit equal_head;
  longint unsigned take_cycle;
  bit stash_done;
  int unsigned takes_before;
  longint unsigned limit;
  string what;

  // resident lines, so every stash hits
  for (int i = 0; i < int'(HINT_LINES); i++) begin
    lines[i] = line_at(1 + 3 * i, 40);
    write_line(lines[i], random_line(), '0);
  end
  set_ctrl(1'b1, 2'd2);
  reg_read(REG_HINT_DROP_COUNT, drops_before);
  drops_expected = 0;
  next_core = 0;
  next_line = 0;
  u_stash.hint_hold = 1'b1;

  for (int round = 0; round < int'(ROUNDS); round++) begin
    for (int c = 0; c < 6; c++) begin
      offset = c % 3 - 1;
      equal_head = c >= 3;

      // fill the queue with distinct hints
      while (u_chk.u_model.hint_q.size() < HINT_ENTRIES) begin
        key = {CORE_W'(next_core % 64), lines[next_line%HINT_LINES]};
        next_core++;
        if (next_core % 64 == 0) next_line++;
        if (expected.exists(key)) continue;
        expected[key] = 1;
        hint_stash(key[LINE_W-1:0], key[CORE_W+LINE_W-1:LINE_W], "filling hint");
      end
      head = u_chk.u_model.hint_q[0];

      // the new hint, distinct or equal to the head
      if (equal_head) begin
        key = head;
      end else begin
        do begin
          key = {CORE_W'(next_core % 64), lines[next_line%HINT_LINES]};
          next_core++;
          if (next_core % 64 == 0) next_line++;
        end while (expected.exists(
            key
        ));
        expected[key] = 0;
      end
      what = $sformatf("round %0d, %s hint, head taken at offset %0d", round,
                       equal_head ? "head" : "new", offset);

      // one cycle of hint ready at the chosen offset from the release
      takes_before = hint_takes;
      hint_take_offset <= offset;
      hint_take_armed  <= 1'b1;
      stash_done = 1'b0;
      fork
        begin
          hint_stash(key[LINE_W-1:0], key[CORE_W+LINE_W-1:LINE_W], what);
          stash_done = 1'b1;
        end
      join_none
      limit = cycle + 3000;
      @(posedge clk);
      while (hint_takes == takes_before && cycle < limit) @(posedge clk);
      hint_take_armed <= 1'b0;
      take_cycle = (hint_takes == takes_before) ? 0 : hint_take_cycle;
      while (!stash_done) @(posedge clk);
      if (take_cycle == 0) begin
        tb_error($sformatf("%s: no release of an ST slot seen", what));
        continue;
      end
      tb_check(longint'(take_cycle) == longint'(hint_release_cycle) + longint'(offset), $sformatf(
               "%s: head taken in cycle %0d, slot released in cycle %0d",
               what,
               take_cycle,
               hint_release_cycle
               ));

      // expected outcome by the queue rules
      if (offset < 0) begin
        // the head left first, so the queue had room
        expected[key]++;
      end else if (!equal_head) begin
        drops_expected++;
      end
    end
  end

  // release the channel and count every hint
  u_stash.hint_hold = 1'b0;
  wait_quiet();
  foreach (expected[k]) begin
    seen = u_stash.hint_count(k[CORE_W+LINE_W-1:LINE_W], k[LINE_W-1:0]);
    tb_check(seen == expected[k], $sformatf(
             "line %h core %0d: %0d hints, expected %0d",
             k[LINE_W-1:0],
             k[CORE_W+LINE_W-1:LINE_W],
             seen,
             expected[k]
             ));
  end
  reg_read(REG_HINT_DROP_COUNT, drops_after);
  tb_check(drops_after - drops_before == drops_expected, $sformatf(
           "HINT_DROP_COUNT rose by %0d, expected %0d", drops_after - drops_before, drops_expected
           ));
  $display(
      "tb_top: %0d hints, %0d dropped, model: %0d merged into the leaving head, %0d dropped as the head left",
      expected.size(), drops_expected, u_chk.u_model.hint_edge_merges,
      u_chk.u_model.hint_edge_drops);
  tb_check(u_chk.u_model.hint_edge_merges >= ROUNDS && u_chk.u_model.hint_edge_drops >= ROUNDS,
           "the model did not see both cases in the cycle the head left");
  quiescent_check();
endtask
