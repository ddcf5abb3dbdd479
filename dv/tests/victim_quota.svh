// Victim choice by partition occupancy. Each case fills one set with the lines of two partitions,
// sets their minimum and maximum, hits the lines that the rule must not pick, and sends one
// full-line write miss into the set.

typedef struct packed {
  logic [15:0] mask;
  logic [15:0] min_lines;
  logic [15:0] max_lines;
  logic [1:0]  mode;
} victim_entry_t;

// A fills the low half of the ways and B the high half. The requester is A or a third partition
// R. The victim is expected from A, from B, or not at all, in which case the write goes through to
// memory.
typedef enum int {
  VICTIM_FROM_A,
  VICTIM_FROM_B,
  VICTIM_NONE
} victim_from_e;

typedef enum int {
  REQUESTER_A,
  REQUESTER_R
} victim_requester_e;

typedef struct {
  string              name;
  victim_entry_t      entry_a;
  victim_entry_t      entry_b;
  victim_entry_t      entry_r;
  victim_requester_e  requester;
  bit                 hit_a;
  victim_from_e from;
} victim_case_t;

localparam logic [PID_W-1:0] VICTIM_OBSERVER = 5'd31;  // no-allocate reader of the sets
localparam logic [PID_W-1:0] VICTIM_REQUESTER = 5'd30;

function automatic victim_entry_t victim_entry(
    input logic [15:0] mask, input int unsigned min_lines, input int unsigned max_lines,
    input logic [1:0] mode);
  /* verilator no_inline_task */
  return '{mask: mask, min_lines: 16'(min_lines), max_lines: 16'(max_lines), mode: mode};
endfunction

// A and B are fresh partitions, and R is shared by the cases, so its occupancy is compared by
// difference.
task automatic victim_case(input victim_case_t c, input int unsigned set,
                           input logic [PID_W-1:0] pid_a);
  localparam int unsigned HALF = WAYS / 2;
  localparam logic [15:0] LOW = 16'((1 << HALF) - 1);
  localparam logic [15:0] HIGH = 16'(((1 << WAYS) - 1) & ~((1 << HALF) - 1));
  logic [PID_W-1:0] pid[3];  // A, B, R
  victim_entry_t entry[3];
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] victim;
  logic [31:0] occ;
  logic [31:0] occ_before[3];
  int exp_delta[3];
  int unsigned written[2];
  int unsigned reads_before;
  longint unsigned ar_before;
  bit missed;
  bit exp_miss;
  int r;

  pid = '{pid_a, pid_a + 5'd1, VICTIM_REQUESTER};
  r = c.requester == REQUESTER_A ? 0 : 2;

  // FILL
  entry = '{
      victim_entry(LOW, 0, 65535, ENF_MASK),
      victim_entry(HIGH, 0, 65535, ENF_MASK),
      victim_entry(16'hFFFF, 0, 65535, ENF_OFF)
  };
  for (int p = 0; p < 3; p++)
    set_partition(pid[p], entry[p].mask, entry[p].min_lines, entry[p].max_lines, entry[p].mode,
                  1'b0);
  for (int i = 0; i < WAYS; i++) begin
    lines.push_back(line_at(set, 1 + i));
    write_line(lines[i], random_line(), pid[i/HALF]);
  end
  wait_quiet(40);

  // ENTRIES OF THE CASE
  entry = '{c.entry_a, c.entry_b, c.entry_r};
  for (int p = 0; p < 3; p++)
    set_partition(pid[p], entry[p].mask, entry[p].min_lines, entry[p].max_lines, entry[p].mode,
                  1'b0);
  wait_cycles(20);

  // Hit the lines that the rule must spare, so that RRIP alone would take them last.
  ar_before = u_mem.ar_count;
  if (c.hit_a) for (int i = 0; i < HALF; i++) expect_line(lines[i], VICTIM_OBSERVER, c.name);
  tb_check(u_mem.ar_count == ar_before, $sformatf("%s: a hit of the full set sent an AR", c.name));
  wait_quiet(40);

  // THE MISS
  for (int p = 0; p < 3; p++) reg_read(occ_reg(int'(pid[p])), occ_before[p]);
  tb_check(
      occ_before[0] == 32'(HALF) && occ_before[1] == 32'(WAYS - HALF), $sformatf(
      "%s: OCC of A and B read %0d and %0d after the fill", c.name, occ_before[0], occ_before[1]));
  lines.push_back(line_at(set, 1 + WAYS));
  write_line(lines[WAYS], random_line(), pid[r]);
  wait_quiet(40);

  written = '{0, 0};
  victim  = '0;
  for (int i = 0; i < WAYS; i++) begin
    if (u_mem.writes_of(lines[i]) != 0) begin
      written[i/HALF] += u_mem.writes_of(lines[i]);
      victim = lines[i];
    end
  end
  exp_delta = '{0, 0, 0};
  if (c.from == VICTIM_NONE) begin
    tb_check(written[0] == 0 && written[1] == 0, $sformatf(
             "%s: no allocation expected, but %0d lines of A and %0d of B were written back",
             c.name,
             written[0],
             written[1]
             ));
    tb_check(u_mem.writes_of(lines[WAYS]) == 1, $sformatf(
             "%s: the write that does not allocate reached memory %0d times",
             c.name,
             u_mem.writes_of(
                 lines[WAYS]
             )
             ));
  end else begin
    tb_check(u_mem.writes_of(lines[WAYS]) == 0, $sformatf(
             "%s: the allocating write reached memory", c.name));
    tb_check(written[0] + written[1] == 1 && written[int'(c.from)] == 1, $sformatf(
             "%s: victim expected from %s, written back: %0d lines of A, %0d of B",
             c.name,
             c.from == VICTIM_FROM_A ? "A" : "B",
             written[0],
             written[1]
             ));
    exp_delta[int'(c.from)]--;
    exp_delta[r]++;
  end

  // OCCUPANCY
  for (int p = 0; p < 3; p++) begin
    reg_read(occ_reg(int'(pid[p])), occ);
    tb_check(int'(occ) == int'(occ_before[p]) + exp_delta[p], $sformatf(
             "%s: OCC of %s went from %0d to %0d, expected a change of %0d",
             c.name,
             p == 0 ? "A" : p == 1 ? "B" : "R",
             occ_before[p],
             occ,
             exp_delta[p]
             ));
  end

  // Every resident line but the victim still hits, and the new line hits when it was allocated.
  for (int i = 0; i <= WAYS; i++) begin
    exp_miss = i == WAYS ? c.from == VICTIM_NONE : written[i/HALF] == 1 && lines[i] == victim;
    reads_before = u_mem.reads_of(lines[i]);
    expect_line(lines[i], VICTIM_OBSERVER, c.name);
    missed = u_mem.reads_of(lines[i]) != reads_before;
    tb_check(missed == exp_miss, $sformatf(
             "%s: line %h %s", c.name, lines[i], missed ? "missed" : "hit"));
  end
  $display("victim_quota: %s, written back %0d lines of A and %0d of B", c.name, written[0],
           written[1]);
endtask

task automatic test_victim_quota();
  localparam int unsigned HALF = WAYS / 2;
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  localparam logic [15:0] LOW = 16'((1 << HALF) - 1);
  localparam logic [15:0] HIGH = 16'(((1 << WAYS) - 1) & ~((1 << HALF) - 1));
  localparam int unsigned NO_LIMIT = 65535;
  victim_entry_t under_max;
  victim_entry_t over_max;
  victim_entry_t above_min;
  victim_entry_t under_min;
  victim_entry_t at_min;
  victim_entry_t a_at_max;
  victim_entry_t b_over_max;
  victim_case_t cases[$];

  set_partition(VICTIM_OBSERVER, ALL, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  under_max = victim_entry(LOW, 0, NO_LIMIT, ENF_QUOTA);
  over_max = victim_entry(LOW, 0, HALF - 1, ENF_QUOTA);
  above_min = victim_entry(HIGH, 0, NO_LIMIT, ENF_QUOTA);
  under_min = victim_entry(HIGH, WAYS - HALF + 1, NO_LIMIT, ENF_QUOTA);
  at_min = victim_entry(HIGH, WAYS - HALF, NO_LIMIT, ENF_QUOTA);
  a_at_max = victim_entry(ALL, 0, HALF, ENF_QUOTA);
  b_over_max = victim_entry(HIGH, 0, WAYS - HALF - 1, ENF_QUOTA);

  // Control: both partitions in one tier, so RRIP alone decides and takes a line that was not hit.
  cases.push_back('{"same tier", under_max, above_min, victim_entry(ALL, 0, NO_LIMIT, ENF_MASK),
                  REQUESTER_R, 1'b1, VICTIM_FROM_B});

  // A is over its maximum, so its lines go before those of B, unless the mask leaves them out. In
  // mode off the requester's mask is ignored.
  cases.push_back('{"over maximum, way mask", over_max, above_min,
                  victim_entry(ALL, 0, NO_LIMIT, ENF_MASK), REQUESTER_R, 1'b1, VICTIM_FROM_A});
  cases.push_back('{"over maximum, mode off", over_max, above_min,
                  victim_entry(HIGH, 0, NO_LIMIT, ENF_OFF), REQUESTER_R, 1'b1, VICTIM_FROM_A});
  cases.push_back('{"over maximum outside the mask", over_max, above_min,
                  victim_entry(HIGH, 0, NO_LIMIT, ENF_MASK), REQUESTER_R, 1'b1, VICTIM_FROM_B});

  // B holds no more than its minimum, so its lines are spared.
  cases.push_back('{"under minimum", under_max, under_min,
                  victim_entry(ALL, 0, NO_LIMIT, ENF_QUOTA), REQUESTER_R, 1'b1, VICTIM_FROM_A});
  cases.push_back('{"at minimum", under_max, at_min, victim_entry(ALL, 0, NO_LIMIT, ENF_OFF),
                  REQUESTER_R, 1'b1, VICTIM_FROM_A});
  cases.push_back('{"over maximum against under minimum", over_max, under_min,
                  victim_entry(ALL, 0, NO_LIMIT, ENF_QUOTA), REQUESTER_R, 1'b1, VICTIM_FROM_A});

  // A at its maximum in quota mode replaces only its own lines, although B is over its maximum.
  // Mode 3 acts as quota mode, and in way-mask mode the quota does not apply.
  cases.push_back('{"requester at maximum, quota", a_at_max, b_over_max, '0, REQUESTER_A, 1'b1,
                  VICTIM_FROM_A});
  cases.push_back('{"requester at maximum, mode 3", victim_entry(ALL, 0, HALF, 2'd3), b_over_max,
                  '0, REQUESTER_A, 1'b1, VICTIM_FROM_A});
  cases.push_back('{"requester at maximum, way mask", victim_entry(ALL, 0, HALF, ENF_MASK),
                  b_over_max, '0, REQUESTER_A, 1'b1, VICTIM_FROM_B});

  // No allocation: a requester at its maximum with no line of its own in the set, and an empty mask.
  cases.push_back('{"requester at maximum without own lines", over_max, above_min,
                  victim_entry(ALL, 0, 0, ENF_QUOTA), REQUESTER_R, 1'b0, VICTIM_NONE});
  cases.push_back('{"empty mask", over_max, above_min,
                  victim_entry(16'h0000, 0, NO_LIMIT, ENF_MASK), REQUESTER_R, 1'b0, VICTIM_NONE});

  // Each case has a set and partitions A and B of its own.
  tb_check(2 * cases.size() <= int'(VICTIM_REQUESTER) && cases.size() < SETS,
           "more cases than partitions or sets");
  foreach (cases[i]) victim_case(cases[i], 1 + i, PID_W'(2 * i));
  quiescent_check();
  memory_check();
endtask
