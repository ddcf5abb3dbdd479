// Misses that the partition rules keep from allocating, beside misses that must allocate. Each case
// gives a fresh partition its entry and sends a read, a full-line write and a full-line stash to new
// lines of a set of its own, then reads each line again as a no-allocate observer. A line that was
// allocated hits on that read, and one that was not goes to memory again. A write or stash that was
// not allocated has reached memory once by then.

typedef struct {
  string       name;
  logic [15:0] mask;
  logic [15:0] max_lines;
  logic [1:0]  mode;
  bit          no_alloc;
  bit          allocates[3];  // read, write, stash
} bypass_case_t;

localparam logic [PID_W-1:0] BYPASS_PID_BASE = 5'd8;
localparam logic [PID_W-1:0] BYPASS_OBSERVER = 5'd31;
localparam logic [15:0] UNLIMITED = 16'hFFFF;

task automatic bypass_case(input bypass_case_t c, input int unsigned index);
  localparam string KINDS[3] = '{"read", "write", "stash"};
  logic [PID_W-1:0] pid;
  logic [LINE_W-1:0] lines[3];
  int unsigned id;
  int unsigned reads_before;
  int unsigned expected;
  logic [31:0] occ_before;
  logic [31:0] occ;
  bit missed;

  pid = BYPASS_PID_BASE + PID_W'(index);
  set_partition(pid, c.mask, 16'd0, c.max_lines, c.mode, c.no_alloc);
  wait_cycles(20);
  reg_read(occ_reg(int'(pid)), occ_before);
  for (int k = 0; k < 3; k++) lines[k] = line_at(1 + index, 200 + k);

  // THE MISSES
  core_read(lines[0], pid, id);
  wait_core(id, STATUS_OK, $sformatf("%s: read miss", c.name));
  write_line(lines[1], random_line(), pid);
  stash_write(lines[2], random_line(), '1, 1'b1, pid, 1'b0, '0, id);
  wait_stash(id, STATUS_OK, $sformatf("%s: stash miss", c.name));
  wait_quiet(40);

  // OUTCOMES
  expected = 0;
  for (int k = 0; k < 3; k++) begin
    if (c.allocates[k]) expected++;
    if (k > 0)
      tb_check(u_mem.writes_of(lines[k]) == (c.allocates[k] ? 0 : 1), $sformatf(
               "%s: %s miss %s, and reached memory %0d times",
               c.name,
               KINDS[k],
               c.allocates[k] ? "allocates" : "does not allocate",
               u_mem.writes_of(
                   lines[k]
               )
               ));
    reads_before = u_mem.reads_of(lines[k]);
    expect_line(lines[k], BYPASS_OBSERVER, c.name);
    missed = u_mem.reads_of(lines[k]) != reads_before;
    tb_check(missed != c.allocates[k], $sformatf(
             "%s: %s miss %s, and the line %s afterwards",
             c.name,
             KINDS[k],
             c.allocates[k] ? "allocates" : "does not allocate",
             missed ? "missed" : "hit"
             ));
  end
  reg_read(occ_reg(int'(pid)), occ);
  tb_check(
      int'(occ) == int'(occ_before) + int'(expected), $sformatf(
      "%s: OCC went from %0d to %0d, expected %0d allocations", c.name, occ_before, occ, expected));
  $display("part_no_allocation: %s, read %0d write %0d stash %0d allocated", c.name,
           c.allocates[0], c.allocates[1], c.allocates[2]);
endtask

task automatic test_part_no_allocation();
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  localparam logic [15:0] ALL_BUT_ONE = ALL & ~16'd1;  // room for the three lines of a case
  bypass_case_t cases[$];

  set_ctrl(1'b1, STASH_LLC);
  set_partition(BYPASS_OBSERVER, ALL, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);

  // Empty masks. A stash follows the mask as well, and mode 3 acts as quota mode.
  cases.push_back('{"empty mask, way mask", 16'h0000, UNLIMITED, ENF_MASK, 1'b0, '{0, 0, 0}});
  cases.push_back('{"empty mask, quota", 16'h0000, UNLIMITED, ENF_QUOTA, 1'b0, '{0, 0, 0}});
  cases.push_back('{"empty mask, mode 3", 16'h0000, UNLIMITED, 2'd3, 1'b0, '{0, 0, 0}});

  // No-allocate policy, which a stash ignores.
  cases.push_back('{"no-allocate, way mask", ALL_BUT_ONE, UNLIMITED, ENF_MASK, 1'b1, '{0, 0, 1}});
  cases.push_back('{"no-allocate, quota", ALL_BUT_ONE, UNLIMITED, ENF_QUOTA, 1'b1, '{0, 0, 1}});
  cases.push_back('{"no-allocate, off", ALL, UNLIMITED, ENF_OFF, 1'b1, '{0, 0, 1}});

  // At the maximum of 0 with no own line in the set. Only quota mode keeps reads and writes out,
  // and a stash at or over its maximum is written through in every mode.
  cases.push_back('{"at maximum, quota", ALL, 16'd0, ENF_QUOTA, 1'b0, '{0, 0, 0}});
  cases.push_back('{"at maximum, way mask", ALL_BUT_ONE, 16'd0, ENF_MASK, 1'b0, '{1, 1, 0}});

  // Controls that must allocate.
  cases.push_back('{"way mask", ALL_BUT_ONE, UNLIMITED, ENF_MASK, 1'b0, '{1, 1, 1}});
  cases.push_back('{"quota under maximum", ALL_BUT_ONE, 16'd16, ENF_QUOTA, 1'b0, '{1, 1, 1}});

  tb_check(cases.size() < SETS && int'(BYPASS_PID_BASE) + cases.size() <= int'(BYPASS_OBSERVER),
           "more cases than sets or partitions");
  foreach (cases[i]) bypass_case(cases[i], i);
  quiescent_check();
  memory_check();
endtask
