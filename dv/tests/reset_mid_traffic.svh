// Reset in the middle of random traffic, with an APB access in the first cycle after reset and a
// core request in the first cycle that credits allow, then a reset with AR and W stalled.
task automatic reset_with_axi_stalled();
  localparam logic [LINE_BYTES-1:0] HALF_BE = {(LINE_BYTES / 2) {2'b01}};
  logic [LINE_W-1:0] miss_line;
  logic [LINE_W-1:0] around_line;
  logic [LINE_BITS-1:0] around_before;
  logic [LINE_BITS-1:0] data;
  logic [1:0] status;
  int unsigned around_writes;
  int unsigned reads;
  int unsigned rd_id;
  int unsigned st_id;
  int unsigned left;

  miss_line = line_at(5, WAYS + 8);
  around_line = line_at(6, WAYS + 8);
  around_before = u_mem.peek_line(around_line);
  around_writes = u_mem.writes_of(around_line);

  // read miss waits on ARREADY, partial stash miss on WREADY
  set_backpressure(0);
  u_mem.hold_ar = 1'b1;
  u_mem.hold_w  = 1'b1;
  wait_cycles(2);
  core_read(miss_line, '0, rd_id);
  stash_write(around_line, random_line(), HALF_BE, 1'b0, '0, 1'b0, '0, st_id);
  left = 1000;
  while (!(axi_arvalid && axi_wvalid) && left > 0) begin
    @(posedge clk);
    left--;
  end
  tb_check(axi_arvalid && axi_araddr == addr_of(miss_line),
           "AR of the read miss not waiting before the reset");
  tb_check(axi_wvalid, "W of the write-around not waiting before the reset");
  wait_cycles(3);

  // reset while both wait
  fork
    reset_dut(4);
    begin
      @(negedge clk);
      tb_check(!axi_arvalid && !axi_awvalid && !axi_wvalid,
               "AXI valid high in the first cycle of a reset with AR and W stalled");
      tb_check(!axi_bready && !axi_rready,
               "BREADY or RREADY high in the first cycle of a reset with AR and W stalled");
    end
  join
  tb_check(u_mem.idle(), "memory model still holds a transfer after the reset");
  release_holds();
  shadow.delete(around_line);
  wait_ready();

  // a miss, then a hit of the same line
  reads = u_mem.reads_of(miss_line);
  read_line(miss_line, '0, data, status);
  tb_check(status == STATUS_OK && data == u_mem.peek_line(miss_line),
           "read miss after the reset with AR stalled");
  tb_check(u_mem.reads_of(miss_line) == reads + 1, "read miss after the reset sent no AR");
  read_line(miss_line, '0, data, status);
  tb_check(status == STATUS_OK && data == u_mem.peek_line(miss_line),
           "read hit after the reset with AR stalled");
  tb_check(u_mem.reads_of(miss_line) == reads + 1, "read after the fill missed again");

  // the write-around was dropped before its data reached memory
  tb_check(u_mem.writes_of(around_line) == around_writes,
           "write-around cut by the reset reached memory");
  tb_check(u_mem.peek_line(around_line) == around_before,
           "write-around cut by the reset changed the memory image");
  read_line(around_line, '0, data, status);
  tb_check(status == STATUS_OK && data == around_before,
           "line of the write-around cut by the reset");
endtask

task automatic test_reset_mid_traffic();
  logic [31:0] value;
  logic [31:0] status;
  int unsigned id;

  for (int s = 0; s < 4; s++) for (int i = 0; i < WAYS + 2; i++) hot_lines.push_back(line_at(s, i));
  traffic_pids.push_back('0);
  traffic_pids.push_back(5'd1);
  set_backpressure(20);
  u_mem.rd_latency = 10;
  u_mem.lat_jitter = 20;

  for (int round = 0; round < 3; round++) begin
    start_traffic(100_000);
    wait_cycles(400 + 300 * round);

    // the third reset lands in a maintenance walk
    if (round == 2) maint_start(1'b1, 1'b0, '0, '0, LAST_LINE);
    wait_cycles(20);
    stop_traffic();

    // The first request after reset is checked to the cycle, so it gets no random gap.
    u_core.req_gap_pct = 0;
    reset_dut(3 + round);

    // first cycle after reset
    fork
      u_apb.read(REG_ID, value);
      core_read(hot_lines[0], '0, id);
    join
    tb_check(value == 32'h41574C01, $sformatf("ID reads %h in the first cycle after reset", value));
    u_core.wait_done(id);
    tb_check(first_crd_rd_cycle != 0 && first_creq_cycle == first_crd_rd_cycle + 1, $sformatf(
             "request accepted in cycle %0d, first RD credit in cycle %0d",
             first_creq_cycle,
             first_crd_rd_cycle
             ));
    tb_check(u_core.result_status(id) == STATUS_OK, "first read after reset");
    set_backpressure(20);
    reg_read(REG_MAINT_STATUS, status);
    tb_check(status == 0, $sformatf("MAINT_STATUS reads %h after reset", status));

    // traffic resumes
    start_traffic(1500);
    while (traffic_running > 0) @(posedge clk);
    quiescent_check();
  end

  reset_with_axi_stalled();
  memory_check();
endtask
