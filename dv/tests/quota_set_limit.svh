// Read misses of a quota partition held at its maximum occupancy, into a set that holds its own
// lines, into a set that holds none, and into a set whose only own line is held by a tracker.

localparam logic [PID_W-1:0] QUOTA_OBSERVER = 5'd31;  // no-allocate reader of the sets
localparam int unsigned QUOTA_SETTLE = 40;

// Reads a line as the observer and compares it with the shadow. The observer never allocates,
// so a miss shows as an AR and leaves the set as it was.
task automatic quota_probe(input logic [LINE_W-1:0] line, input string what, output bit missed);
  int unsigned reads_before;
  reads_before = u_mem.reads_of(line);
  expect_line(line, QUOTA_OBSERVER, what);
  missed = u_mem.reads_of(line) != reads_before;
endtask

task automatic quota_expect_hits(input logic [LINE_W-1:0] lines[$], input bit exp_miss,
                                 input string what);
  bit missed;
  foreach (lines[i]) begin
    quota_probe(lines[i], what, missed);
    tb_check(missed == exp_miss, $sformatf(
             "%s: line %h %s", what, lines[i], missed ? "missed" : "hit"));
  end
endtask

function automatic int unsigned quota_writes(input logic [LINE_W-1:0] lines[$]);
  int unsigned n;
  n = 0;
  foreach (lines[i]) n += u_mem.writes_of(lines[i]);
  return n;
endfunction

// A and B fill the low and high halves of the set with dirty lines. A is then held at its
// maximum, and B is put over its own, so that the tiers alone would take a line of B. Every line
// that A holds is dirty, so each victim shows as exactly one write-back.
task automatic quota_own_victims(input int unsigned set, input logic [PID_W-1:0] pid_a,
                                 input logic [PID_W-1:0] pid_b);
  localparam int unsigned HALF = WAYS / 2;
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  localparam logic [15:0] LOW = 16'((1 << HALF) - 1);
  localparam logic [15:0] HIGH = 16'(((1 << WAYS) - 1) & ~((1 << HALF) - 1));
  localparam int unsigned MISSES = 2 * WAYS;
  logic [LINE_W-1:0] lines_a[$];  // every line that A has had in the set
  logic [LINE_W-1:0] lines_b[$];
  logic [LINE_W-1:0] resident[$];
  logic [LINE_W-1:0] gone[$];
  int unsigned written_a[logic [LINE_W-1:0]];
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] victim;
  int unsigned victims;
  int held[$];
  string what;

  // FILL
  set_partition(pid_a, LOW, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(pid_b, HIGH, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  for (int i = 0; i < WAYS; i++) begin
    line = line_at(set, 1 + i);
    write_line(line, random_line(), i < HALF ? pid_a : pid_b);
    if (i < HALF) begin
      lines_a.push_back(line);
      resident.push_back(line);
      written_a[line] = 0;
    end else begin
      lines_b.push_back(line);
    end
  end
  wait_quiet(QUOTA_SETTLE);

  // A AT ITS MAXIMUM
  set_partition(pid_a, ALL, 16'd0, 16'(HALF), ENF_QUOTA, 1'b0);
  set_partition(pid_b, HIGH, 16'd0, 16'(WAYS - HALF - 1), ENF_QUOTA, 1'b0);
  wait_cycles(20);
  u_apb.read_check(occ_reg(int'(pid_a)), 32'(HALF), '1, "own victims: OCC of A after the fill");
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS - HALF), '1,
                   "own victims: OCC of B after the fill");

  // Hit A's lines, so that RRIP alone would take a line of B.
  quota_expect_hits(lines_a, 1'b0, "own victims: hit of A before the misses");
  wait_quiet(QUOTA_SETTLE);

  // MISSES
  for (int k = 0; k < MISSES; k++) begin
    line = line_at(set, 1 + WAYS + k);
    what = $sformatf("own victims, miss %0d", k);
    expect_line(line, pid_a, what);
    wait_quiet(QUOTA_SETTLE);
    tb_check(u_mem.reads_of(line) == 1, $sformatf(
             "%s: line %h read %0d times from memory", what, line, u_mem.reads_of(line)));

    victims = 0;
    victim  = '0;
    foreach (lines_a[i]) begin
      if (u_mem.writes_of(lines_a[i]) != written_a[lines_a[i]]) begin
        victims += u_mem.writes_of(lines_a[i]) - written_a[lines_a[i]];
        victim = lines_a[i];
        written_a[lines_a[i]] = u_mem.writes_of(lines_a[i]);
      end
    end
    tb_check(quota_writes(lines_b) == 0, $sformatf(
             "%s: %0d lines of B written back", what, quota_writes(lines_b)));
    tb_check(victims == 1, $sformatf("%s: %0d lines of A written back, expected 1", what, victims));
    if (victims == 1) begin
      held = resident.find_first_index(x) with (x == victim);
      tb_check(held.size() == 1, $sformatf(
               "%s: line %h written back, which A no longer held", what, victim));
      if (held.size() == 1) resident.delete(held[0]);
      gone.push_back(victim);
    end
    resident.push_back(line);
    lines_a.push_back(line);
    written_a[line] = 0;

    // A write hit makes the new line dirty, so that its own eviction shows too.
    write_line(line, random_line(), pid_a);
    wait_quiet(QUOTA_SETTLE);
    foreach (lines_a[i]) begin
      tb_check(u_mem.writes_of(lines_a[i]) == written_a[lines_a[i]], $sformatf(
               "%s: write of line %h by A wrote back line %h", what, line, lines_a[i]));
      written_a[lines_a[i]] = u_mem.writes_of(lines_a[i]);
    end
    u_apb.read_check(occ_reg(int'(pid_a)), 32'(HALF), '1, $sformatf("%s: OCC of A", what));
  end

  // The lines that A still holds hit, the ones it replaced miss, and B keeps every line.
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS - HALF), '1, "own victims: OCC of B");
  quota_expect_hits(resident, 1'b0, "own victims: line of A still held");
  quota_expect_hits(gone, 1'b1, "own victims: line of A replaced");
  quota_expect_hits(lines_b, 1'b0, "own victims: line of B");
  $display("quota_set_limit: own victims, %0d misses of A, %0d of its lines replaced", MISSES,
           gone.size());
endtask

// B fills the set, and A holds its maximum in lines of another set. A's misses are served without
// allocating, first in the full set and then with one way invalidated.
task automatic quota_no_own_line(input int unsigned set_a, input int unsigned set,
                                 input logic [PID_W-1:0] pid_a, input logic [PID_W-1:0] pid_b);
  localparam int unsigned HALF = WAYS / 2;
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  logic [LINE_W-1:0] lines_b[$];
  logic [LINE_W-1:0] kept_b[$];
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] through;
  logic [LINE_W-1:0] around;
  string what;

  // FILL
  set_partition(pid_a, ALL, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(pid_b, ALL, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  for (int i = 0; i < HALF; i++) write_line(line_at(set_a, 1 + i), random_line(), pid_a);
  for (int i = 0; i < WAYS; i++) begin
    lines_b.push_back(line_at(set, 1 + i));
    write_line(lines_b[i], random_line(), pid_b);
  end
  wait_quiet(QUOTA_SETTLE);
  set_partition(pid_a, ALL, 16'd0, 16'(HALF), ENF_QUOTA, 1'b0);
  wait_cycles(20);
  u_apb.read_check(occ_reg(int'(pid_a)), 32'(HALF), '1, "no own line: OCC of A after the fill");
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS), '1, "no own line: OCC of B after the fill");

  // READ MISSES, EACH SENT TWICE
  for (int k = 0; k < 2; k++) begin
    line = line_at(set, 1 + WAYS + k);
    for (int r = 0; r < 2; r++) begin
      what = $sformatf("no own line, line %0d read %0d", k, r);
      expect_line(line, pid_a, what);
      wait_quiet(QUOTA_SETTLE);
      tb_check(u_mem.reads_of(line) == r + 1, $sformatf(
               "%s: line %h read %0d times from memory, expected %0d",
               what,
               line,
               u_mem.reads_of(
                   line
               ),
               r + 1
               ));
    end
  end

  // A full-line write goes through to memory, and a partial write around the cache.
  through = line_at(set, 3 + WAYS);
  around  = line_at(set, 4 + WAYS);
  write_line(through, random_line(), pid_a);
  write_line_part(around, random_line(), random_be(), pid_a);
  wait_quiet(QUOTA_SETTLE);
  tb_check(u_mem.writes_of(through) == 1, $sformatf(
           "no own line: full-line write of A reached memory %0d times", u_mem.writes_of(through)));
  tb_check(u_mem.writes_of(around) == 1, $sformatf(
           "no own line: partial write of A reached memory %0d times", u_mem.writes_of(around)));
  expect_line(through, pid_a, "no own line: read of the written-through line");
  expect_line(around, pid_a, "no own line: read of the written-around line");
  wait_quiet(QUOTA_SETTLE);
  tb_check(u_mem.reads_of(through) == 1 && u_mem.reads_of(around) == 1, $sformatf(
           "no own line: written lines read %0d and %0d times from memory, expected once",
           u_mem.reads_of(
               through
           ),
           u_mem.reads_of(
               around
           )
           ));
  tb_check(quota_writes(lines_b) == 0, $sformatf(
           "no own line: %0d lines of B written back", quota_writes(lines_b)));
  u_apb.read_check(occ_reg(int'(pid_a)), 32'(HALF), '1, "no own line: OCC of A after the misses");
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS), '1, "no own line: OCC of B after the misses");

  // An invalid way is a candidate, but not a line of A, so A still does not allocate.
  maint_run(1'b1, 1'b0, '0, lines_b[0], lines_b[0]);
  wait_quiet(QUOTA_SETTLE);
  line = line_at(set, 5 + WAYS);
  for (int r = 0; r < 2; r++) begin
    what = $sformatf("no own line, invalid way, read %0d", r);
    expect_line(line, pid_a, what);
    wait_quiet(QUOTA_SETTLE);
    tb_check(u_mem.reads_of(line) == r + 1, $sformatf(
             "%s: line %h read %0d times from memory, expected %0d",
             what,
             line,
             u_mem.reads_of(
                 line
             ),
             r + 1
             ));
  end
  u_apb.read_check(occ_reg(int'(pid_a)), 32'(HALF), '1,
                   "no own line: OCC of A with an invalid way in the set");
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS - 1), '1,
                   "no own line: OCC of B after the invalidate");

  kept_b = lines_b[1:$];
  tb_check(u_mem.writes_of(lines_b[0]) == 1 && quota_writes(kept_b) == 0, $sformatf(
           "no own line: invalidated line of B written %0d times, other lines of B %0d",
           u_mem.writes_of(
               lines_b[0]
           ),
           quota_writes(
               kept_b
           )
           ));
  quota_expect_hits(kept_b, 1'b0, "no own line: line of B");
  $display("quota_set_limit: no own line, 3 lines read twice, each from memory twice");
endtask

// A holds one way of the set and B the others. A's first miss replaces that line with its R held,
// so that the tracker keeps the way. A's second miss to the set must wait for the close and then
// replace the filled line, never a line of B.
task automatic quota_held_own_line(input int unsigned set, input logic [PID_W-1:0] pid_a,
                                   input logic [PID_W-1:0] pid_b);
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  localparam int unsigned HOLD = 400;
  logic [LINE_W-1:0] lines_b[$];
  logic [LINE_W-1:0] own;
  logic [LINE_W-1:0] first;
  logic [LINE_W-1:0] second;
  int unsigned id_first;
  int unsigned id_second;
  longint unsigned limit;
  longint unsigned bursts_before;
  longint unsigned fill_end;  // memory cycle of the first fill's last R beat
  longint unsigned second_ar;
  longint unsigned first_done;
  longint unsigned second_done;
  bit missed;

  // FILL
  set_partition(pid_a, 16'h0001, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(pid_b, ALL & ~16'h0001, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  own = line_at(set, 1);
  write_line(own, random_line(), pid_a);
  for (int i = 1; i < WAYS; i++) begin
    lines_b.push_back(line_at(set, 1 + i));
    write_line(lines_b[i-1], random_line(), pid_b);
  end
  wait_quiet(QUOTA_SETTLE);
  set_partition(pid_a, ALL, 16'd0, 16'd1, ENF_QUOTA, 1'b0);
  set_partition(pid_b, ALL & ~16'h0001, 16'd0, 16'd0, ENF_QUOTA, 1'b0);
  wait_cycles(20);
  u_apb.read_check(occ_reg(int'(pid_a)), 32'd1, '1, "held own line: OCC of A after the fill");

  // FIRST MISS, R HELD
  first = line_at(set, 1 + WAYS);
  second = line_at(set, 2 + WAYS);
  u_mem.hold_r = 1'b1;
  core_read(first, pid_a, id_first);
  limit = cycle + 200;
  while ((u_mem.reads_of(first) == 0 || u_mem.writes_of(own) == 0) && cycle < limit) @(posedge clk);
  tb_check(u_mem.reads_of(first) == 1, "held own line: first miss sent no AR");
  tb_check(u_mem.writes_of(own) == 1, $sformatf(
           "held own line: own line written back %0d times by the first miss", u_mem.writes_of(own)
           ));

  // SECOND MISS WHILE THE WAY IS HELD
  core_read(second, pid_a, id_second);
  wait_cycles(HOLD);
  tb_check(u_mem.reads_of(second) == 0, $sformatf(
           "held own line: second miss sent %0d ARs while the only way of A was held",
           u_mem.reads_of(
               second
           )
           ));
  tb_check(!u_core.done(id_first) && !u_core.done(id_second),
           "held own line: a read answered while R is held");
  tb_check(
      quota_writes(lines_b) == 0, $sformatf(
      "held own line: %0d lines of B written back while the way was held", quota_writes(lines_b)));

  // RELEASE
  bursts_before = u_mem.r_bursts;
  u_mem.hold_r  = 1'b0;
  fork
    begin
      u_core.wait_done(id_first);
      first_done = cycle;
    end
    begin
      u_core.wait_done(id_second);
      second_done = cycle;
    end
    begin
      while (u_mem.r_bursts == bursts_before) @(posedge clk);
      fill_end = u_mem.cycle;
    end
  join
  wait_quiet(QUOTA_SETTLE);
  tb_check(u_core.result_status(id_first) == STATUS_OK, "held own line: status of the first read");
  tb_check(u_core.result_status(id_second) == STATUS_OK,
           "held own line: status of the second read");
  tb_check(second_done > first_done, $sformatf(
           "held own line: second miss answered in cycle %0d, the first in cycle %0d",
           second_done,
           first_done
           ));
  second_ar = 0;
  foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].line == second) second_ar = u_mem.ar_log[i].cycle;
  tb_check(u_mem.reads_of(second) == 1 && second_ar > fill_end, $sformatf(
           "held own line: second miss read from memory %0d times, AR in cycle %0d, first fill ended in cycle %0d",
           u_mem.reads_of(
               second
           ),
           second_ar,
           fill_end
           ));

  // The second line replaced the first, and B kept every line.
  u_apb.read_check(occ_reg(int'(pid_a)), 32'd1, '1, "held own line: OCC of A after the misses");
  u_apb.read_check(occ_reg(int'(pid_b)), 32'(WAYS - 1), '1,
                   "held own line: OCC of B after the misses");
  tb_check(quota_writes(lines_b) == 0, $sformatf(
           "held own line: %0d lines of B written back", quota_writes(lines_b)));
  quota_probe(second, "held own line: second line", missed);
  tb_check(!missed, "held own line: second line missed, it was not allocated");
  quota_probe(first, "held own line: first line", missed);
  tb_check(missed, "held own line: first line hit, it was not replaced by the second");
  quota_expect_hits(lines_b, 1'b0, "held own line: line of B");
  $display("quota_set_limit: held own line, first fill ended in cycle %0d, second AR in cycle %0d",
           fill_end, second_ar);
endtask

task automatic test_quota_set_limit();
  set_partition(QUOTA_OBSERVER, 16'((1 << WAYS) - 1), 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  quota_own_victims(1, 5'd1, 5'd2);
  quota_no_own_line(2, 3, 5'd3, 5'd4);
  quota_held_own_line(5, 5'd5, 5'd6);
  quiescent_check();
  memory_check();
endtask
