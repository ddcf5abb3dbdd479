// Partial stash hits in every stash mode, stashes that ask for no hint, and the reserved stash mode
// 3, which acts as LLC plus hint.
task automatic test_stash_hit_hints();
  localparam logic [CORE_W-1:0] CORE = 6'd21;
  localparam int unsigned KINDS = 5;
  // partial hit, partial hit, full-line miss, full-line miss, partial miss
  localparam bit HIT[KINDS] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
  localparam bit FULL[KINDS] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  localparam bit ASK[KINDS] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
  logic [LINE_W-1:0] line;
  logic [31:0] value;
  int unsigned id;
  int unsigned index;
  int unsigned exp_hints;
  int unsigned exp_writes;
  int unsigned exp_reads;
  string what;

  index = 1;
  for (int mode = 0; mode < 4; mode++) begin
    set_ctrl(1'b1, 2'(mode));
    reg_read(REG_CTRL, value);
    tb_check(value[2:1] == 2'(mode), $sformatf(
             "CTRL.STASH_MODE reads %0d, written %0d", value[2:1], mode));
    for (int kind = 0; kind < KINDS; kind++) begin
      what = $sformatf(
          "mode %0d, %s %s that %s a hint",
          mode,
          FULL[kind] ? "full-line" : "partial",
          HIT[kind] ? "hit" : "miss",
          ASK[kind] ? "asked for" : "did not ask for"
      );
      line = line_at(index % SETS, index);
      index++;
      if (HIT[kind]) write_line(line, random_line(), '0);
      wait_quiet(30);

      // A hit in modes 2 and 3 sends the hint it asks for, and so does a full-line miss, which
      // allocates in modes 1 to 3. A partial miss is written around without a hint.
      exp_hints  = (mode >= 2 && ASK[kind] && (HIT[kind] || FULL[kind])) ? 1 : 0;
      exp_writes = (!HIT[kind] && (mode == 0 || !FULL[kind])) ? 1 : 0;
      exp_reads  = (!HIT[kind] && exp_writes == 1) ? 1 : 0;
      stash_write(line, random_line(), FULL[kind] ? '1 : random_be(), FULL[kind], '0, ASK[kind],
                  CORE, id);
      wait_stash(id, STATUS_OK, what);
      wait_quiet(30);
      tb_check(u_stash.hint_count(CORE, line) == exp_hints, $sformatf(
               "%s: %0d hints, expected %0d", what, u_stash.hint_count(CORE, line), exp_hints));
      tb_check(u_mem.writes_of(line) == exp_writes, $sformatf(
               "%s: %0d memory writes, expected %0d", what, u_mem.writes_of(line), exp_writes));
      expect_line(line, '0, what);
      tb_check(
          u_mem.reads_of(line) == exp_reads, $sformatf(
          "%s: the read after it sent %0d ARs, expected %0d", what, u_mem.reads_of(line), exp_reads
          ));
    end
  end
  set_ctrl(1'b1, STASH_HINT);
  quiescent_check();
  memory_check();
endtask
