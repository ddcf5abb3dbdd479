// Transfers cut by a reset: write and stash data beats, a response beat, a request not yet taken and
// APB accesses whose access phase spans the reset.

// A write or stash is accepted and its beat 0 taken, and the reset comes in the cycle in which
// beat 1 is offered. The first write after the reset must install its own data.
task automatic reset_cut_write(input bit use_stash, input logic [LINE_W-1:0] line);
  logic [LINE_BITS-1:0] stale;
  logic [LINE_BITS-1:0] fresh;
  logic [LINE_BITS-1:0] mem_before;
  logic [LINE_BITS-1:0] data;
  logic [1:0] status;
  int unsigned mem_writes;
  int unsigned id;
  int unsigned left;
  bit beat0_taken;
  string what;

  what = use_stash ? "stash" : "write";
  stale = random_line();
  fresh = random_line();
  mem_before = u_mem.peek_line(line);
  mem_writes = u_mem.writes_of(line);

  // beat 0 of the write to be cut
  if (use_stash) stash_write(line, stale, '1, 1'b1, '0, 1'b0, '0, id);
  else core_write(line, stale, '0, id);
  beat0_taken = 1'b0;
  left = 200;
  while (!beat0_taken && left > 0) begin
    @(negedge clk);
    beat0_taken = use_stash ? (swd_valid && swd_ready && !swd_last) :
        (cwd_valid && cwd_ready && !cwd_last);
    left--;
  end
  tb_check(beat0_taken, $sformatf("%s: beat 0 never taken", what));

  // reset in the cycle of beat 1
  @(posedge clk);
  fork
    reset_dut(3);
    begin
      @(negedge clk);
      tb_check(use_stash ? (swd_valid && swd_last) : (cwd_valid && cwd_last), $sformatf(
               "%s: beat 1 not offered in the first cycle of the reset", what));
    end
  join
  tb_check(use_stash ? u_stash.idle() : u_core.idle(), $sformatf(
           "%s: requester still holds the cut write after the reset", what));
  shadow.delete(line);

  // first credited write after the reset, then a read of its line
  if (use_stash) begin
    stash_write(line, fresh, '1, 1'b1, '0, 1'b0, '0, id);
    wait_stash(id, STATUS_OK, "first stash after the reset");
  end else begin
    core_write(line, fresh, '0, id);
    wait_core(id, STATUS_OK, "first write after the reset");
  end
  read_line(line, '0, data, status);
  tb_check(status == STATUS_OK, $sformatf("%s: read after the reset has status %0d", what, status));
  if (data != fresh)
    tb_error($sformatf(
             "%s: line %h reads %h after the reset, first write after it %h, cut write %h",
             what,
             line,
             data,
             fresh,
             stale
             ));
  tb_check(u_mem.writes_of(line) == mem_writes && u_mem.peek_line(line) == mem_before, $sformatf(
           "%s: the cut write reached memory", what));
endtask

// A read hit has beat 0 of its response taken when the reset comes. Beat 1 is either due in the
// first reset cycle or held by ready low. No beat of it may show after the reset, and a read with
// the same tag returns the line from memory.
task automatic reset_cut_response(input bit hold_ready, input logic [LINE_W-1:0] line);
  logic [LINE_BITS-1:0] dirty;
  logic [LINE_BITS-1:0] expected;
  logic [RTAG_W-1:0] tag;
  int unsigned mem_reads;
  int unsigned id;
  int unsigned left;
  bit beat0_taken;
  string what;

  what  = hold_ready ? "response held after beat 0" : "response with beat 1 due";
  dirty = random_line();
  write_line(line, dirty, '0);
  core_read(line, '0, id);
  beat0_taken = 1'b0;
  left = 500;
  while (!beat0_taken && left > 0) begin
    @(negedge clk);
    beat0_taken = crsp_valid && crsp_ready && !crsp_last;
    left--;
  end
  tb_check(beat0_taken, $sformatf("%s: beat 0 never taken", what));
  tag = crsp_tag;
  tb_check(crsp_data == dirty[BEAT_W-1:0], $sformatf("%s: beat 0 data", what));

  // ready low from the cycle of beat 1 on
  if (hold_ready) begin
    u_core.rsp_stall_pct = 100;
    repeat (3) begin
      @(negedge clk);
      tb_check(crsp_valid && crsp_last && !crsp_ready, $sformatf("%s: beat 1 not held", what));
    end
  end

  @(posedge clk);
  reset_dut(2);
  u_core.rsp_stall_pct = 0;
  tb_check(u_core.idle() && !u_core.done(id), $sformatf(
           "%s: requester still holds the cut read after the reset", what));
  shadow.delete(line);

  // the dirty line is lost with the reset, so the read is a miss
  expected  = u_mem.peek_line(line);
  mem_reads = u_mem.reads_of(line);
  u_core.send(OPC_READ, addr_of(line), '0, '0, '0, '0, int'(tag), 0, id);
  wait_core(id, STATUS_OK, $sformatf("%s: first read after the reset", what));
  tb_check(u_core.result_data(id) == expected, $sformatf(
           "%s: first read after the reset does not return the memory line", what));
  tb_check(u_mem.reads_of(line) == mem_reads + 1, $sformatf(
           "%s: first read after the reset sent no AR", what));
endtask

// A read is presented in the first reset cycle and must be dropped by the requester.
task automatic reset_cut_request(input logic [LINE_W-1:0] line);
  int unsigned id;
  int unsigned after_id;

  @(posedge clk);
  #1;
  core_read(line, '0, id);
  @(posedge clk);
  fork
    reset_dut(2);
    begin
      @(negedge clk);
      tb_check(creq_valid, "read not presented in the first cycle of the reset");
      tb_check(!creq_ready, "request ready high in the first cycle of the reset");
    end
  join
  tb_check(u_core.idle() && !u_core.done(id), "requester still holds the cut read request");
  core_read(line, '0, after_id);
  wait_core(after_id, STATUS_OK, "read after the cut request");
  tb_check(!u_core.done(id), "the cut read request was answered");
endtask

// APB access whose setup phase precedes the reset, so that its access phase falls in the first
// reset cycle. It must complete in the second cycle after the reset.
task automatic reset_cut_apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                    input logic [31:0] wdata, input int unsigned reset_cycles,
                                    output logic [31:0] rdata);
  logic slverr;
  longint unsigned released;
  longint unsigned done_cycle;

  fork
    begin
      u_apb.transfer(write, addr, wdata, 4'b1111, rdata, slverr);
      done_cycle = cycle;
    end
    begin
      do @(negedge clk); while (!(apb_psel && !apb_penable));
      @(posedge clk);
      reset_dut(reset_cycles);
      #1;
      released = cycle;
    end
  join
  tb_check(!slverr, $sformatf("APB access to %h across the reset: PSLVERR", addr));
  tb_check(done_cycle == released + 2, $sformatf(
           "APB access to %h across the reset completed in cycle %0d after it, expected 2",
           addr,
           done_cycle - released
           ));
endtask

// APB access whose setup and access phases both start in reset.
task automatic reset_apb_access_in_reset(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                         input logic [31:0] wdata, output logic [31:0] rdata);
  logic slverr;
  longint unsigned released;
  longint unsigned done_cycle;

  @(posedge clk);
  fork
    begin
      reset_dut(4);
      #1;
      released = cycle;
    end
    begin
      @(posedge clk);
      u_apb.transfer(write, addr, wdata, 4'b1111, rdata, slverr);
      done_cycle = cycle;
    end
  join
  tb_check(!slverr, $sformatf("APB access to %h begun in reset: PSLVERR", addr));
  tb_check(done_cycle == released + 2, $sformatf(
           "APB access to %h begun in reset completed in cycle %0d after it, expected 2",
           addr,
           done_cycle - released
           ));
endtask

task automatic test_reset_partial();
  localparam logic [31:0] WEIGHTS = 32'h0000_3517;
  localparam logic [31:0] PART = 32'h0000_0013;
  logic [31:0] value;

  set_backpressure(0);
  u_core.req_gap_pct  = 0;
  u_stash.req_gap_pct = 0;

  // PRDATA and PSLVERR are low in every reset cycle
  fork
    forever begin
      @(negedge clk);
      if (!rst_n && (apb_prdata != '0 || apb_pslverr))
        tb_error($sformatf("PRDATA %h or PSLVERR %b in reset", apb_prdata, apb_pslverr));
    end
  join_none

  // WRITE AND STASH DATA
  reset_cut_write(1'b0, line_at(1, 1));
  reset_cut_write(1'b1, line_at(2, 1));
  wait_quiet(50);

  // RESPONSE AND REQUEST
  reset_cut_response(1'b0, line_at(3, 1));
  reset_cut_response(1'b1, line_at(4, 2));
  reset_cut_request(line_at(5, 1));
  wait_ready();

  // APB READS ACROSS A RESET
  reg_write(REG_PART_SEL, PART);
  u_apb.read_check(REG_PART_SEL, PART, '1, "PART_SEL before the reset");
  reset_cut_apb_access(1'b0, REG_PART_SEL, '0, 1, value);
  tb_check(value == 32'h0, $sformatf("PART_SEL read across a one-cycle reset returns %h", value));

  reg_write(REG_ARB_WEIGHT, WEIGHTS);
  reset_cut_apb_access(1'b0, REG_ARB_WEIGHT, '0, 3, value);
  tb_check(value == 32'h1224, $sformatf("ARB_WEIGHT read across a reset returns %h", value));

  reg_write(REG_ARB_WEIGHT, WEIGHTS);
  reset_apb_access_in_reset(1'b0, REG_ARB_WEIGHT, '0, value);
  tb_check(value == 32'h1224, $sformatf("ARB_WEIGHT read begun in reset returns %h", value));

  // APB WRITES ACROSS A RESET
  reset_cut_apb_access(1'b1, REG_ARB_WEIGHT, WEIGHTS, 3, value);
  u_apb.read_check(REG_ARB_WEIGHT, WEIGHTS, '1, "ARB_WEIGHT written across a reset");
  reset_apb_access_in_reset(1'b1, REG_PART_SEL, PART, value);
  u_apb.read_check(REG_PART_SEL, PART, '1, "PART_SEL written in reset");
  reg_write(REG_ARB_WEIGHT, 32'h1224);
  reg_write(REG_PART_SEL, 32'h0);
  wait_ready();

  // traffic after the resets
  for (int s = 0; s < 4; s++) for (int i = 0; i < WAYS + 2; i++) hot_lines.push_back(line_at(s, i));
  traffic_pids.push_back('0);
  run_traffic(600);
  quiescent_check();
  memory_check();
endtask
