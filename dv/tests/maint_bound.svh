// Clean and invalidate commands by address range and by partition, each under random traffic on
// the core, stash, hint and AXI ports with the reset arbitration weights. The cycles from the
// write of each command to the first MAINT_STATUS read that shows DONE are compared with the
// completion bound of the register map, which the checker computes from the weights, the returned
// operations and the memory latencies it saw.
task automatic test_maint_bound();
  localparam int unsigned KINDS = 4;
  logic [31:0] status;
  longint unsigned start;
  longint unsigned took;
  longint unsigned bound;
  longint unsigned worst;
  longint unsigned worst_bound;
  longint unsigned limit;
  string name;

  for (int s = 0; s < 8; s++) for (int i = 0; i < 2 * WAYS; i++) hot_lines.push_back(line_at(s, i));
  for (int i = 0; i < 256; i++) hot_lines.push_back(line_at($urandom_range(SETS - 1), 100 + i));
  for (int p = 0; p < 4; p++) traffic_pids.push_back(PID_W'(p));
  set_partition(5'd1, 16'((1 << (WAYS / 2)) - 1), 16'd0, 16'hFFFF, ENF_MASK, 1'b0);
  set_partition(5'd2, 16'hFFFF, 16'd2, 16'd64, ENF_QUOTA, 1'b0);
  set_backpressure(20);
  u_mem.rd_latency = 100;
  u_mem.wr_latency = 50;
  u_mem.lat_jitter = 50;
  u_core.keep_results = 1'b0;
  u_stash.keep_results = 1'b0;
  u_mem.keep_logs = 1'b0;

  // fill the hot lines before the first command
  start_traffic(3000, 64);
  while (traffic_running > 0) @(posedge clk);

  worst = 0;
  worst_bound = 0;
  for (int kind = 0; kind < int'(KINDS); kind++) begin
    start_traffic(100_000_000, 24);
    wait_cycles(200);
    case (kind)
      0: begin
        name = "clean by range";
        maint_start(1'b0, 1'b0, '0, line_at(0, 0), line_at(SETS / 2, 2 * WAYS));
      end
      1: begin
        name = "invalidate by range";
        maint_start(1'b1, 1'b0, '0, line_at(SETS / 4, 0), line_at(SETS - 1, 300));
      end
      2: begin
        name = "clean by partition";
        maint_start(1'b0, 1'b1, 5'd1, '0, '0);
      end
      default: begin
        name = "invalidate by partition";
        maint_start(1'b1, 1'b1, 5'd2, '0, '0);
      end
    endcase
    start = cycle;
    limit = start + 64 * longint'(SETS * WAYS) + 100_000;
    do reg_read(REG_MAINT_STATUS, status); while (!status[1] && cycle < limit);
    took  = cycle - start;
    bound = longint'(u_chk.maint_last_bound);
    stop_traffic();
    if (!status[1]) begin
      tb_error($sformatf("%s: DONE not seen within %0d cycles", name, limit - start));
      continue;
    end
    tb_check(!status[2], $sformatf("%s reports a write error", name));
    reg_write(REG_MAINT_STATUS, 32'h6);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_MAINT_DONE));
    $display("maint_bound: %s: DONE read %0d cycles after the command write, bound %0d", name,
             took, bound);
    tb_check(took <= bound, $sformatf("%s took %0d cycles, bound %0d", name, took, bound));
    if (took > worst) begin
      worst = took;
      worst_bound = bound;
    end
    wait_quiet();
  end
  $display("maint_bound: longest command %0d cycles, bound %0d", worst, worst_bound);
  quiescent_check();
  memory_check();
endtask
