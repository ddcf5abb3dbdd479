// Write data slots reused across full-line and partial writes. Each step fills every WB and ST
// slot at once, with the completions held until the last request is in, so that every write of
// the next step takes a slot whose last write was of the other kind. Full-line writes and stashes
// carry byte enables of all ones, all zeros or random, which the slice must ignore. Every line is
// read back after each step, and the checker compares every read and write-back with the model.

localparam int unsigned SLOT_ROUNDS = 6;
localparam logic [PID_W-1:0] SLOT_PID_ALLOC = 5'd0;
localparam logic [PID_W-1:0] SLOT_PID_NO_ALLOC = 5'd1;
localparam logic [PID_W-1:0] SLOT_PID_AT_MAX = 5'd2;  // stashes written through

// commit outcomes by class (0 WB, 1 ST), kind (0 full, 1 partial) and path (0 hit, 1 allocated,
// 2 written around or through)
int unsigned slot_paths[2][2][3];
bit slot_watch = 1'b0;

initial begin
  forever begin
    @(posedge clk);
    if (slot_watch && rst_n && commit.valid && !commit.ret &&
        commit.op.cls inside {CLS_WB, CLS_ST} &&
        commit.op.op inside {OP_WRITE_FULL, OP_WRITE_PART}) begin
      slot_paths[commit.op.cls == CLS_ST][commit.op.op == OP_WRITE_PART][
          commit.hit ? 0 : (commit.llc_written ? 1 : 2)]++;
    end
  end
end

// Target of write i of a step: 0 a resident line, 1 a fresh line of the allocating partition, 2 a
// fresh line of the other partition. With fewer than four slots a step cannot reach every target,
// so the targets rotate over the rounds.
function automatic int unsigned slot_target(input int unsigned slots, input int unsigned i,
                                            input int unsigned round);
  /* verilator no_inline_task */
  if (slots >= 4) return i < slots / 2 ? 0 : (i % 2 == 0 ? 1 : 2);
  return (round * slots + i) % 3;
endfunction

// Full-line byte enables for a round: all ones, all zeros, or random.
function automatic logic [LINE_BYTES-1:0] slot_full_be(input int unsigned round);
  /* verilator no_inline_task */
  case (round % 3)
    0: return '1;
    1: return '0;
    default: return random_be();
  endcase
endfunction

// Sends one write per line on the class, holding the completions until every request has been
// accepted, so that all slots of the class are taken at once.
task automatic slot_step(input bit stash, input bit full, input int unsigned round,
                         input logic [LINE_W-1:0] lines[$], input logic [PID_W-1:0] pids[$]);
  logic [LINE_BITS-1:0] data;
  logic [LINE_BYTES-1:0] be;
  longint unsigned limit;
  if (stash) u_stash.cmp_stall_pct = 100;
  else u_core.cmp_stall_pct = 100;
  foreach (lines[i]) begin
    data = random_line();
    be   = full ? slot_full_be(round) : random_be();
    if (stash)
      u_stash.send(full ? OPC_WRITE_FULL : OPC_WRITE_PART, addr_of(lines[i]), data, be, pids[i],
                   SRC_W'(i % 4), -1, 1'b0, '0, 0, last_id);
    else
      u_core.send(full ? OPC_WRITE_FULL : OPC_WRITE_PART, addr_of(lines[i]), data, be, pids[i],
                  SRC_W'(i % 4), -1, 0, last_id);
    shadow[lines[i]] = full ? data : merge_bytes(shadow_of(lines[i]), data, be);
  end
  limit = cycle + 2000;
  while (cycle < limit && (stash ? (u_stash.req_q.size() > 0 || u_stash.st_credits > 0) :
                           (u_core.wb_q.size() > 0 || u_core.wb_credits > 0)))
    @(posedge clk);
  tb_check(cycle < limit, $sformatf(
           "%s: not every slot taken at once", stash ? "stash step" : "write step"));
  wait_cycles(10);
  u_stash.cmp_stall_pct = 0;
  u_core.cmp_stall_pct  = 0;
  u_core.wait_idle();
  while (!u_stash.idle()) @(posedge clk);
endtask

task automatic slot_read_back(input logic [LINE_W-1:0] lines[$], input string what);
  foreach (lines[i]) expect_line(lines[i], SLOT_PID_NO_ALLOC, what);
endtask

task automatic test_data_slot_enables();
  logic [LINE_W-1:0] wb_lines[$];
  logic [LINE_W-1:0] st_lines[$];
  logic [PID_W-1:0] wb_pids[$];
  logic [PID_W-1:0] st_pids[$];
  logic [LINE_W-1:0] resident[$];
  string names[3] = '{"hit", "allocated", "written around or through"};
  int unsigned fresh;
  int unsigned rounds;
  int unsigned target;

  set_partition(SLOT_PID_NO_ALLOC, '1, 0, 16'hFFFF, 2'd0, 1'b1);
  set_partition(SLOT_PID_AT_MAX, '1, 0, 0, 2'd1, 1'b0);
  u_core.full_be_as_given = 1'b1;
  u_stash.full_be_as_given = 1'b1;
  fresh = 0;

  // Rotating targets reach each one in a third of the rounds, so three times the rounds are run to
  // keep the floors of 4.
  rounds = WB_CREDITS < 4 || ST_CREDITS < 4 ? 3 * SLOT_ROUNDS : SLOT_ROUNDS;

  // one resident line per set for each class
  for (int s = 0; s < SETS && s < WB_CREDITS + ST_CREDITS; s++)
    resident.push_back(line_at(s, 2100));
  foreach (resident[i]) write_line(resident[i], random_line(), SLOT_PID_ALLOC);

  slot_watch = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    // hits on resident lines, misses on fresh lines of each partition
    wb_lines.delete();
    st_lines.delete();
    wb_pids.delete();
    st_pids.delete();
    for (int i = 0; i < WB_CREDITS; i++) begin
      target = slot_target(WB_CREDITS, i, round);
      if (target == 0) begin
        wb_lines.push_back(resident[i]);
        wb_pids.push_back(SLOT_PID_ALLOC);
      end else begin
        wb_lines.push_back(line_at(fresh % SETS, 2200 + fresh / SETS));
        fresh++;
        wb_pids.push_back(target == 1 ? SLOT_PID_ALLOC : SLOT_PID_NO_ALLOC);
      end
    end
    for (int i = 0; i < ST_CREDITS; i++) begin
      target = slot_target(ST_CREDITS, i, round);
      if (target == 0) begin
        st_lines.push_back(resident[WB_CREDITS+i]);
        st_pids.push_back(SLOT_PID_ALLOC);
      end else begin
        st_lines.push_back(line_at(fresh % SETS, 2200 + fresh / SETS));
        fresh++;
        st_pids.push_back(target == 1 ? SLOT_PID_ALLOC : SLOT_PID_AT_MAX);
      end
    end

    // partial writes, then full-line writes into the same slots, then partial writes again
    slot_step(1'b0, 1'b0, round, wb_lines, wb_pids);
    slot_step(1'b1, 1'b0, round, st_lines, st_pids);
    slot_read_back(wb_lines, "partial write before a full-line write");
    slot_read_back(st_lines, "partial stash before a full-line stash");
    slot_step(1'b0, 1'b1, round, wb_lines, wb_pids);
    slot_step(1'b1, 1'b1, round, st_lines, st_pids);
    slot_read_back(wb_lines, "full-line write after a partial write");
    slot_read_back(st_lines, "full-line stash after a partial stash");
    slot_step(1'b0, 1'b0, round, wb_lines, wb_pids);
    slot_step(1'b1, 1'b0, round, st_lines, st_pids);
    slot_read_back(wb_lines, "partial write after a full-line write");
    slot_read_back(st_lines, "partial stash after a full-line stash");

    // the resident lines may have been evicted by the misses, so they are written again
    foreach (resident[i]) write_line(resident[i], random_line(), SLOT_PID_ALLOC);
  end
  slot_watch = 1'b0;

  for (int c = 0; c < 2; c++) begin
    $display(
        "tb_top: %s full-line: %0d hit, %0d allocated, %0d through; partial: %0d hit, %0d around",
        c == 0 ? "WB" : "ST", slot_paths[c][0][0], slot_paths[c][0][1], slot_paths[c][0][2],
        slot_paths[c][1][0], slot_paths[c][1][2]);
    for (int k = 0; k < 3; k++) begin
      tb_check(slot_paths[c][0][k] >= 4, $sformatf(
               "%s full-line writes %s: %0d, expected at least 4",
               c == 0 ? "WB" : "ST",
               names[k],
               slot_paths[c][0][k]
               ));
      if (k != 1)
        tb_check(slot_paths[c][1][k] >= 4, $sformatf(
                 "%s partial writes %s: %0d, expected at least 4",
                 c == 0 ? "WB" : "ST",
                 names[k],
                 slot_paths[c][1][k]
                 ));
    end
  end
  u_core.full_be_as_given  = 1'b0;
  u_stash.full_be_as_given = 1'b0;
  quiescent_check();
  memory_check();
endtask
