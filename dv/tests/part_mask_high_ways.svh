// Way masks with bits at or above WAYS, set through the partition registers while other
// partitions keep up random traffic on sets of their own. Those bits are ignored: a mask without a
// bit below WAYS is an empty mask in way-mask and quota mode, a mask with bits on both sides
// allocates only into its ways below WAYS, and mode off ignores the mask. Hits and misses are read
// by a no-allocate observer, whose misses show as ARs and leave the set unchanged.

localparam logic [PID_W-1:0] HIGH_PID_BASE = 5'd8;
localparam logic [PID_W-1:0] HIGH_OBSERVER = 5'd31;
localparam logic [PID_W-1:0] HIGH_CHANGING = 5'd30;  // entry changed under its own traffic
localparam int unsigned HIGH_WAIT = 2000;  // cycles allowed for a write-through to reach memory

int unsigned high_next_pid = 0;

function automatic logic [PID_W-1:0] high_pid();
  high_next_pid++;
  return HIGH_PID_BASE + PID_W'(high_next_pid - 1);
endfunction

// Reads a line as the observer and returns whether it went to memory.
task automatic high_observe(input logic [LINE_W-1:0] line, input string what, output bit missed);
  int unsigned reads_before;
  reads_before = u_mem.reads_of(line);
  expect_line(line, HIGH_OBSERVER, what);
  missed = u_mem.reads_of(line) != reads_before;
endtask

task automatic high_wait_writes(input logic [LINE_W-1:0] line, input int unsigned count);
  longint unsigned limit;
  limit = cycle + longint'(HIGH_WAIT);
  while (u_mem.writes_of(line) < count && cycle < limit) @(posedge clk);
endtask

// A fresh partition with the mask sends a read, a full-line write, a partial write and a full-line
// stash to new lines of a set of its own. Without allocation the writes reach memory once and
// every line misses again. With allocation the read, the full-line write and the stash hit.
task automatic high_empty_case(input string name, input logic [15:0] mask, input logic [1:0] mode,
                               input bit allocates, input int unsigned set);
  localparam string KINDS[4] = '{"read", "full-line write", "partial write", "stash"};
  logic [PID_W-1:0] pid;
  logic [LINE_W-1:0] lines[4];
  logic [31:0] value;
  logic [31:0] occ_before;
  int unsigned id;
  bit missed;
  pid = high_pid();
  set_partition(pid, mask, 16'd0, 16'hFFFF, mode, 1'b0);
  u_apb.read_check(REG_PART_MASK, 32'(mask), '1, $sformatf("%s: PART_MASK", name));
  wait_cycles(20);
  reg_read(occ_reg(int'(pid)), occ_before);
  for (int k = 0; k < 4; k++) lines[k] = line_at(set, 300 + k);

  // THE MISSES
  core_read(lines[0], pid, id);
  wait_core(id, STATUS_OK, $sformatf("%s: read miss", name));
  write_line(lines[1], random_line(), pid);
  write_line_part(lines[2], random_line(), random_be(), pid);
  stash_write(lines[3], random_line(), '1, 1'b1, pid, 1'b0, '0, id);
  wait_stash(id, STATUS_OK, $sformatf("%s: stash miss", name));
  if (!allocates) for (int k = 1; k < 4; k++) high_wait_writes(lines[k], 1);
  wait_cycles(40);

  // OUTCOMES
  for (int k = 0; k < 4; k++) begin
    if (!allocates && k > 0)
      tb_check(u_mem.writes_of(lines[k]) == 1, $sformatf(
               "%s: %s miss reached memory %0d times, expected once without allocation",
               name,
               KINDS[k],
               u_mem.writes_of(
                   lines[k]
               )
               ));
    if (allocates && k != 2)
      tb_check(
          u_mem.writes_of(lines[k]) == 0, $sformatf(
          "%s: allocated %s reached memory %0d times", name, KINDS[k], u_mem.writes_of(lines[k])));
    high_observe(lines[k], name, missed);
    if (allocates && k == 2) continue;
    tb_check(missed != allocates, $sformatf(
             "%s: %s %s, and the line %s afterwards",
             name,
             KINDS[k],
             allocates ? "must allocate" : "must not allocate",
             missed ? "missed" : "hit"
             ));
  end
  reg_read(occ_reg(int'(pid)), value);
  if (allocates)
    tb_check(value >= occ_before + 3 && value <= occ_before + 4, $sformatf(
             "%s: OCC went from %0d to %0d, expected 3 or 4 allocations", name, occ_before, value));
  else
    tb_check(value == occ_before, $sformatf(
             "%s: OCC went from %0d to %0d without allocation", name, occ_before, value));
  if (allocates) $display("part_mask_high_ways: %s, mask %h mode %0d, allocated", name, mask, mode);
  else $display("part_mask_high_ways: %s, mask %h mode %0d, not allocated", name, mask, mode);
endtask

// Another partition holds every way of the set but one, and a fresh partition whose mask has that
// way and bits at or above WAYS sends misses one at a time. Each must replace its own previous line
// in that way, so at the end only its last line and the other partition's lines hit.
task automatic high_one_way_case(input string name, input logic [15:0] high_bits, input int way,
                                 input logic [1:0] mode, input logic [15:0] max_lines,
                                 input int unsigned set);
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  logic [PID_W-1:0] pid;
  logic [PID_W-1:0] other;
  logic [15:0] mask;
  logic [LINE_W-1:0] other_lines[$];
  logic [LINE_W-1:0] lines[$];
  logic [31:0] value;
  int unsigned id;
  bit missed;
  other = high_pid();
  pid   = high_pid();
  mask  = high_bits | 16'(1 << way);
  set_partition(other, ALL & ~16'(1 << way), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(pid, mask, 16'd0, max_lines, mode, 1'b0);
  wait_cycles(20);
  for (int i = 0; i < WAYS - 1; i++) begin
    other_lines.push_back(line_at(set, 500 + i));
    write_line(other_lines[i], random_line(), other);
  end

  // MISSES INTO THE ONE WAY
  for (int i = 0; i < 2 * WAYS; i++) begin
    lines.push_back(line_at(set, 520 + i));
    case (i % 3)
      0: begin
        core_read(lines[i], pid, id);
        wait_core(id, STATUS_OK, $sformatf("%s: read miss", name));
      end
      1: write_line(lines[i], random_line(), pid);
      default: begin
        stash_write(lines[i], random_line(), '1, 1'b1, pid, 1'b0, '0, id);
        wait_stash(id, STATUS_OK, $sformatf("%s: stash miss", name));
      end
    endcase
  end
  wait_cycles(40);

  // OUTCOMES
  foreach (other_lines[i]) begin
    high_observe(other_lines[i], name, missed);
    tb_check(!missed, $sformatf("%s: line %0d of the other partition evicted", name, i));
  end
  foreach (lines[i]) begin
    high_observe(lines[i], name, missed);
    tb_check(missed == (i != lines.size() - 1), $sformatf(
             "%s: miss %0d of %0d %s afterwards", name, i, lines.size(), missed ? "missed" : "hit"
             ));
  end
  reg_read(occ_reg(int'(pid)), value);
  tb_check(value == 1, $sformatf("%s: OCC reads %0d, expected 1 for the one way", name, value));
  reg_read(occ_reg(int'(other)), value);
  tb_check(value == WAYS - 1, $sformatf(
           "%s: OCC of the other partition reads %0d, expected %0d", name, value, WAYS - 1));
  $display("part_mask_high_ways: %s, mask %h mode %0d, only way %0d used", name, mask, mode, way);
endtask

// In mode off the mask is ignored, so misses into an empty set fill every way.
task automatic high_off_case(input string name, input logic [15:0] mask, input int unsigned set);
  logic [PID_W-1:0] pid;
  logic [LINE_W-1:0] lines[$];
  logic [31:0] value;
  bit missed;
  pid = high_pid();
  set_partition(pid, mask, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
  wait_cycles(20);
  for (int i = 0; i < WAYS; i++) begin
    lines.push_back(line_at(set, 540 + i));
    write_line(lines[i], random_line(), pid);
  end
  wait_cycles(40);
  foreach (lines[i]) begin
    high_observe(lines[i], name, missed);
    tb_check(!missed, $sformatf(
             "%s: line %0d of %0d missed, the mask was not ignored", name, i, WAYS));
  end
  reg_read(occ_reg(int'(pid)), value);
  tb_check(value == WAYS, $sformatf("%s: OCC reads %0d, expected %0d", name, value, WAYS));
  $display("part_mask_high_ways: %s, mask %h mode off, %0d ways used", name, mask, WAYS);
endtask

// Random requests of one partition over the lines given, until stopped.
bit high_stop = 1'b0;
bit high_running = 1'b0;

task automatic high_traffic(input logic [LINE_W-1:0] lines[$], input logic [PID_W-1:0] pid);
  logic [LINE_W-1:0] line;
  int unsigned pick;
  high_running = 1'b1;
  while (!high_stop) begin
    while (u_core.outstanding() + u_stash.outstanding() >= 24 && !high_stop) @(posedge clk);
    line = lines[$urandom_range(lines.size()-1)];
    pick = $urandom_range(99);
    if (pick < 40) u_core.send(OPC_READ, addr_of(line), '0, '0, pid, '0, -1, 0, last_id);
    else if (pick < 70)
      u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, pid, '0, -1, 0, last_id);
    else if (pick < 85)
      u_core.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), pid, '0, -1, 0,
                  last_id);
    else
      u_stash.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, pid, '0, -1, 1'b0, '0, 0,
                   last_id);
    wait_cycles($urandom_range(3));
  end
  high_running = 1'b0;
endtask

task automatic test_part_mask_high_ways();
  localparam logic [15:0] ALL = 16'((1 << WAYS) - 1);
  localparam logic [15:0] HIGH = ~ALL;
  localparam int unsigned CHANGES = 40;
  logic [LINE_W-1:0] changing_lines[$];
  logic [15:0] masks[6];
  logic [1:0] modes[6];
  logic [15:0] maxima[6];
  int unsigned pick;

  if (WAYS != 4) begin
    tb_error($sformatf("written for 4 ways, built with %0d", WAYS));
    return;
  end
  set_ctrl(1'b1, STASH_LLC);
  set_partition(HIGH_OBSERVER, ALL, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);

  // BACKGROUND TRAFFIC
  // Partitions 1 to 3 keep sets 12 to 15 busy with masks that also carry bits above WAYS.
  set_partition(5'd1, HIGH | 16'h0003, 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(5'd2, HIGH | 16'h000C, 16'd0, 16'd6, ENF_QUOTA, 1'b0);
  set_partition(5'd3, HIGH, 16'd0, 16'hFFFF, ENF_OFF, 1'b0);
  for (int s = 12; s < 16; s++) begin
    for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, 700 + i));
  end
  traffic_pids.push_back(5'd1);
  traffic_pids.push_back(5'd2);
  traffic_pids.push_back(5'd3);
  set_backpressure(20);
  u_mem.rd_latency = 10;
  u_mem.lat_jitter = 20;
  start_traffic(1_000_000, 16);

  // NO BIT BELOW WAYS
  high_empty_case("bits 4 to 15, way mask", HIGH, ENF_MASK, 1'b0, 0);
  high_empty_case("bits 4 to 15, quota", HIGH, ENF_QUOTA, 1'b0, 1);
  high_empty_case("bits 4 to 15, mode 3", HIGH, 2'd3, 1'b0, 2);
  high_empty_case("bit 4 only, way mask", 16'(1 << WAYS), ENF_MASK, 1'b0, 3);
  high_empty_case("bit 15 only, quota", 16'h8000, ENF_QUOTA, 1'b0, 4);
  high_empty_case("bits 4 to 15, mode off", HIGH, ENF_OFF, 1'b1, 5);
  high_empty_case("bit 4 only, mode off", 16'(1 << WAYS), ENF_OFF, 1'b1, 6);

  // BITS ON BOTH SIDES
  high_one_way_case("way 1 and bits 4 to 15, way mask", HIGH, 1, ENF_MASK, 16'hFFFF, 7);
  high_one_way_case("way 2 and bits 4 to 7, quota", 16'h00F0, 2, ENF_QUOTA, 16'hFFFF, 8);
  high_one_way_case("way 3 and bits 8 to 11, mode 3", 16'h0F00, 3, 2'd3, 16'hFFFF, 9);
  high_one_way_case("way 0 and bit 15, quota at maximum 1", 16'h8000, 0, ENF_QUOTA, 16'd1, 10);
  high_off_case("way 1 and bits 4 to 15, mode off", HIGH | 16'h0002, 11);

  // ENTRY CHANGED UNDER ITS OWN TRAFFIC
  // The checker takes every allocation and every miss without one against the entry in force.
  masks  = '{HIGH, HIGH | 16'h0002, HIGH, 16'h00F0 | 16'h0004, 16'h8000, HIGH | 16'h0009};
  modes  = '{ENF_MASK, ENF_QUOTA, ENF_OFF, ENF_MASK, 2'd3, ENF_QUOTA};
  maxima = '{16'hFFFF, 16'd2, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF};
  for (int s = 0; s < 3; s++) begin
    for (int i = 0; i < WAYS + 2; i++) changing_lines.push_back(line_at(s, 800 + i));
  end
  set_partition(HIGH_CHANGING, masks[0], 16'd0, maxima[0], modes[0], 1'b0);
  high_stop = 1'b0;
  fork
    high_traffic(changing_lines, HIGH_CHANGING);
  join_none
  for (int n = 0; n < int'(CHANGES); n++) begin
    wait_cycles(20 + $urandom_range(40));
    pick = $urandom_range(5);
    set_partition(HIGH_CHANGING, masks[pick], 16'd0, maxima[pick], modes[pick], 1'b0);
  end
  high_stop = 1'b1;
  while (high_running) @(posedge clk);

  stop_traffic();
  set_backpressure(0);
  quiescent_check();
  memory_check();
endtask
