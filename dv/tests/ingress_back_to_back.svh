// PORT AND MEETING COUNTS
bit b2b_on = 1'b0;
longint unsigned b2b_cycles;
longint unsigned b2b_core_accepts;
longint unsigned b2b_stash_accepts;
longint unsigned b2b_both_accepts;  // cycles in which both request ports took a request
int unsigned b2b_merges;
int unsigned b2b_forwards;
int unsigned b2b_wait_wb;

initial begin
  forever begin
    @(posedge clk);
    if (b2b_on && rst_n) begin
      b2b_cycles++;
      if (creq_valid && creq_ready) b2b_core_accepts++;
      if (sreq_valid && sreq_ready) b2b_stash_accepts++;
      if (creq_valid && creq_ready && sreq_valid && sreq_ready) b2b_both_accepts++;
      if (commit.valid && !commit.ret) begin
        if (commit.trk_merge) b2b_merges++;
        if (commit.wb_fwd) b2b_forwards++;
        if (commit.trk_alloc && commit.trk_wait_wb) b2b_wait_wb++;
      end
    end
  end
end

// REQUEST MIX
// Lines are written by core writes only, by stashes only, or by both. A line of one writing class
// ends with the data of its last write in request order, which the shadow follows. Requests are
// queued all at once, so that each port presents one in every cycle that a credit allows.
typedef enum int {
  B2B_CORE,
  B2B_STASH,
  B2B_BOTH
} b2b_writer_e;

logic [LINE_W-1:0] b2b_lines[$];
b2b_writer_e b2b_writer[logic [LINE_W-1:0]];
int unsigned b2b_core_ids[$];
logic [1:0] b2b_core_expect[$];
int unsigned b2b_stash_ids[$];
logic [1:0] b2b_stash_expect[$];

task automatic b2b_core(input logic [1:0] opcode, input logic [LINE_W-1:0] line,
                        input logic [1:0] expect_status);
  int unsigned id;
  logic [SRC_W-1:0] src;
  src = SRC_W'($urandom_range(3));
  case (opcode)
    OPC_WRITE_FULL: core_write(line, random_line(), '0, id, src);
    OPC_WRITE_PART: core_write_part(line, random_line(), random_be(), '0, id, src);
    default: u_core.send(opcode, addr_of(line), '0, '0, '0, src, -1, 0, id);
  endcase
  b2b_core_ids.push_back(id);
  b2b_core_expect.push_back(expect_status);
endtask

task automatic b2b_stash(input logic [1:0] opcode, input logic [LINE_W-1:0] line, input bit hint,
                         input logic [1:0] expect_status);
  int unsigned id;
  logic [SRC_W-1:0] src;
  src = SRC_W'($urandom_range(3));
  if (opcode == OPC_WRITE_FULL || opcode == OPC_WRITE_PART) begin
    stash_write(line, random_line(), random_be(), opcode == OPC_WRITE_FULL, '0, hint,
                CORE_W'($urandom_range(63)), id);
  end else begin
    u_stash.send(opcode, addr_of(line), '0, '0, '0, src, -1, hint, '0, 0, id);
  end
  b2b_stash_ids.push_back(id);
  b2b_stash_expect.push_back(expect_status);
endtask

// One request to the line, of a kind its writer allows. Illegal opcodes and misrouted lines get
// ERR and change nothing.
task automatic b2b_request(input logic [LINE_W-1:0] line);
  int unsigned pick;
  bit stash_side;
  pick = $urandom_range(99);
  if (pick < 2) begin
    if ($urandom_range(1) == 0) b2b_core(OPC_READ, foreign_line(set_of(line), 3), STATUS_ERR);
    else b2b_stash(OPC_WRITE_FULL, foreign_line(set_of(line), 4), 1'b1, STATUS_ERR);
    return;
  end
  if (pick < 5) begin
    if ($urandom_range(1) == 0) b2b_core(OPC_RESERVED, line, STATUS_ERR);
    else b2b_stash($urandom_range(1) == 0 ? OPC_READ : OPC_RESERVED, line, 1'b0, STATUS_ERR);
    return;
  end
  if (pick < 45) begin
    b2b_core(OPC_READ, line, STATUS_OK);
    return;
  end
  case (b2b_writer[line])
    B2B_CORE:  stash_side = 1'b0;
    B2B_STASH: stash_side = 1'b1;
    default:   stash_side = $urandom_range(1) == 0;
  endcase
  pick = $urandom_range(2);
  if (stash_side)
    b2b_stash(pick == 0 ? OPC_WRITE_PART : OPC_WRITE_FULL, line, pick == 1, STATUS_OK);
  else b2b_core(pick == 0 ? OPC_WRITE_PART : OPC_WRITE_FULL, line, STATUS_OK);
endtask

// Queues the given number of requests over the lines, each on the line of the one before for the
// given percentage of them.
task automatic b2b_burst(input int unsigned count, input int unsigned same_pct,
                         input logic [LINE_W-1:0] lines[$]);
  logic [LINE_W-1:0] line;
  line = lines[0];
  for (int unsigned n = 0; n < count; n++) begin
    if ($urandom_range(99) >= same_pct) line = lines[$urandom_range(lines.size()-1)];
    b2b_request(line);
  end
endtask

// Waits for every request of the burst, checks its status, and reads back each line of one
// writing class.
task automatic b2b_finish(input string what);
  foreach (b2b_core_ids[i]) begin
    u_core.wait_done(b2b_core_ids[i]);
    if (u_core.result_status(b2b_core_ids[i]) != b2b_core_expect[i])
      tb_error($sformatf(
               "%s: core request %0d status %0d, expected %0d",
               what,
               i,
               u_core.result_status(
                   b2b_core_ids[i]
               ),
               b2b_core_expect[i]
               ));
  end
  foreach (b2b_stash_ids[i]) begin
    u_stash.wait_done(b2b_stash_ids[i]);
    if (u_stash.result_status(b2b_stash_ids[i]) != b2b_stash_expect[i])
      tb_error($sformatf(
               "%s: stash %0d status %0d, expected %0d",
               what,
               i,
               u_stash.result_status(
                   b2b_stash_ids[i]
               ),
               b2b_stash_expect[i]
               ));
  end
  b2b_core_ids.delete();
  b2b_core_expect.delete();
  b2b_stash_ids.delete();
  b2b_stash_expect.delete();
  wait_quiet(50);
  foreach (b2b_lines[i]) begin
    if (b2b_writer[b2b_lines[i]] != B2B_BOTH)
      expect_line(b2b_lines[i], '0, $sformatf("%s, line of one writing class", what));
  end
endtask

// Drops what the reset cut off: the requests the requesters had queued and the data the slice
// held, so that the shadow follows memory again.
task automatic b2b_reset(input int unsigned cycles);
  u_core.req_gap_pct  = 0;
  u_stash.req_gap_pct = 0;
  reset_dut(cycles);
  b2b_core_ids.delete();
  b2b_core_expect.delete();
  b2b_stash_ids.delete();
  b2b_stash_expect.delete();
  shadow.delete();
endtask

task automatic b2b_check_first(input string what);
  tb_check(first_crd_rd_cycle != 0 && first_creq_cycle == first_crd_rd_cycle + 1, $sformatf(
           "%s: core request accepted in cycle %0d, first RD credit in cycle %0d",
           what,
           first_creq_cycle,
           first_crd_rd_cycle
           ));
  tb_check(first_crd_st_cycle != 0 && first_sreq_cycle == first_crd_st_cycle + 1, $sformatf(
           "%s: stash accepted in cycle %0d, first ST credit in cycle %0d",
           what,
           first_sreq_cycle,
           first_crd_st_cycle
           ));
endtask

task automatic test_ingress_back_to_back();
  logic [LINE_W-1:0] hot_set[$];
  logic [LINE_W-1:0] one_line[$];
  logic [LINE_W-1:0] line;
  int unsigned count;

  // a set with two lines more than ways, and lines in the sets of the other tag and data banks
  for (int i = 0; i < WAYS + 2; i++) hot_set.push_back(line_at(2, 300 + i));
  foreach (hot_set[i]) b2b_lines.push_back(hot_set[i]);
  for (int i = 0; i < 6; i++) b2b_lines.push_back(line_at(5 + 3 * i, 400 + i));
  foreach (b2b_lines[i]) b2b_writer[b2b_lines[i]] = b2b_writer_e'(i % 3);
  one_line.push_back(b2b_lines[2]);
  one_line.push_back(b2b_lines[3]);
  count = 1500;

  set_ctrl(1'b1, STASH_HINT);
  u_mem.rd_latency = 20;
  u_mem.wr_latency = 10;
  u_mem.lat_jitter = 30;
  u_mem.reorder = 1'b1;
  u_mem.interleave = 1'b1;
  clear_resources();
  b2b_cycles = 0;
  b2b_core_accepts = 0;
  b2b_stash_accepts = 0;
  b2b_both_accepts = 0;
  b2b_merges = 0;
  b2b_forwards = 0;
  b2b_wait_wb = 0;
  b2b_on = 1'b1;

  // full rate, every ready high
  b2b_burst(count, 50, b2b_lines);
  b2b_finish("full rate");
  quiescent_check();

  // full rate into two lines, one of both writing classes
  b2b_burst(count / 2, 70, one_line);
  b2b_finish("two lines");
  quiescent_check();

  // backpressure on responses, completions and hints
  u_core.rsp_stall_pct   = 30;
  u_core.cmp_stall_pct   = 30;
  u_stash.cmp_stall_pct  = 30;
  u_stash.hint_stall_pct = 30;
  b2b_burst(count, 50, b2b_lines);
  b2b_finish("backpressure");
  u_core.rsp_stall_pct   = 0;
  u_core.cmp_stall_pct   = 0;
  u_stash.cmp_stall_pct  = 0;
  u_stash.hint_stall_pct = 0;
  quiescent_check();

  // Resets in mid-burst. The burst after each is queued in the first cycle after reset, so its
  // first requests meet on one line in the first cycles that credits allow.
  for (int round = 0; round < 3; round++) begin
    b2b_burst(count / 2, 50, b2b_lines);
    wait_cycles(200 + 150 * round);
    b2b_reset(2 + round);
    line = one_line[round%2];
    if (round == 1) begin
      b2b_core(OPC_WRITE_FULL, line, STATUS_OK);
      b2b_core(OPC_READ, line, STATUS_OK);
    end else begin
      b2b_core(OPC_READ, line, STATUS_OK);
      b2b_core(OPC_WRITE_PART, line, STATUS_OK);
    end
    b2b_stash(OPC_WRITE_FULL, line, 1'b1, STATUS_OK);
    b2b_stash(OPC_WRITE_PART, line, 1'b0, STATUS_OK);
    b2b_burst(count / 4, 80, one_line);
    b2b_burst(count / 4, 50, b2b_lines);
    b2b_finish($sformatf("after reset %0d", round));
    b2b_check_first($sformatf("reset %0d", round));
    quiescent_check();
  end
  b2b_on = 1'b0;

  print_resources("ingress_back_to_back");
  $display(
      "ingress_back_to_back: %0d cycles, core requests taken in %0d, stashes in %0d, both in %0d",
      b2b_cycles, b2b_core_accepts, b2b_stash_accepts, b2b_both_accepts);
  $display(
      "ingress_back_to_back: %0d reads merged into a tracker, %0d forwarded from the write-back buffer, %0d misses waiting for a B",
      b2b_merges, b2b_forwards, b2b_wait_wb);
  for (int k = 0; k < 3; k++)
    tb_check(res_credit_stalls[k] > 0, $sformatf(
             "class %0d never ran out of credits, so the port was not kept full", k));
  tb_check(b2b_both_accepts > 0, "the two request ports never took a request in the same cycle");
  tb_check(b2b_merges > 0, "no read merged into the tracker of its line");
  tb_check(res_returns[RET_LINE_BUSY] > 0, "no request returned for a busy line");

  memory_check();
endtask
