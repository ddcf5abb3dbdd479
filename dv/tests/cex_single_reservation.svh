// A full-line write W to a no-allocate line B takes the write-back reservation, then sleeps for the
// tracker of a slow read of B and keeps the reservation. A read R whose dirty victim needs an entry
// is returned for the pool, and younger write-arounds of its line arrive one per completion. R must
// not lose more than two returns to them, so it is answered before the fill of B comes back.
task automatic test_cex_single_reservation();
  localparam logic [PID_W-1:0] PID_NOALLOC = 5'd1;
  localparam logic [SRC_W-1:0] HOLDER_SRC = 8'd0;
  localparam logic [SRC_W-1:0] WAITER_SRC = 8'd1;
  localparam logic [SRC_W-1:0] OTHER_SRC = 8'd2;
  localparam logic [RTAG_W-1:0] FOLLOWED_TAG = 6'd0;
  localparam int unsigned DIRTY_SET = 5;
  localparam int unsigned HELD_ENTRIES = 2;  // B held, one of them released
  localparam int unsigned SLOW_ENTRIES = WB_ENTRIES - HELD_ENTRIES;
  localparam int unsigned FILL_LATENCY = 2000;  // read of B
  // Entries that are not held stay busy until well after the fill of B, so that R competes for
  // two entries as in the protocol model.
  localparam int unsigned SLOW_B_LATENCY = 3000;
  localparam int unsigned FAST_B_LATENCY = 20;
  localparam int unsigned LOSS_MAX = 2;
  // test windows, not bounds of the specification
  localparam longint unsigned STEP_WINDOW = 500;
  localparam longint unsigned LATE_WINDOW = 1000;
  logic [LINE_W-1:0] line_a;
  logic [LINE_W-1:0] line_b;
  logic [LINE_BITS-1:0] data;
  logic [REQ_KEY_W-1:0] holder_key;
  logic [REQ_KEY_W-1:0] waiter_key;
  int unsigned id;
  int unsigned holder_id;
  int unsigned waiter_id;
  int unsigned around_id;
  int unsigned arounds;
  int unsigned saved_rd_latency;
  int unsigned saved_wr_latency;
  longint unsigned count;
  longint unsigned ar_cycle;
  longint unsigned stop_at;

  set_partition(PID_NOALLOC, 16'hFFFF, 16'd0, 16'hFFFF, ENF_OFF, 1'b1);
  reg_write(REG_ARB_WEIGHT, 32'h0000_11F1);
  saved_rd_latency = u_mem.rd_latency;
  saved_wr_latency = u_mem.wr_latency;
  line_a = line_at(DIRTY_SET, 4000 + WAYS);
  line_b = line_at(9, 4100);

  // set of A full of dirty lines
  for (int way = 0; way < WAYS; way++) begin
    write_line(line_at(DIRTY_SET, 4000 + way), random_line(), '0);
  end

  // every write-back entry taken by a write-around
  u_mem.wr_latency = SLOW_B_LATENCY;
  count = u_mem.w_bursts;
  for (int i = 0; i < SLOW_ENTRIES; i++) begin
    core_write_part(line_at(10 + i % 4, 4200 + i), random_line(), random_be(), '0, id, OTHER_SRC);
  end
  while (u_mem.w_bursts < count + longint'(SLOW_ENTRIES)) @(posedge clk);
  u_mem.hold_b = 1'b1;
  u_mem.wr_latency = FAST_B_LATENCY;
  count = u_mem.w_bursts;
  for (int i = 0; i < HELD_ENTRIES; i++) begin
    core_write_part(line_at(14 + i, 4300 + i), random_line(), random_be(), '0, id, OTHER_SRC);
  end
  while (u_mem.w_bursts < count + longint'(HELD_ENTRIES)) @(posedge clk);
  u_core.wait_idle();

  // W takes the reservation
  holder_key = req_key(CLS_WB, HOLDER_SRC, FOLLOWED_TAG);
  waiter_key = req_key(CLS_RD, WAITER_SRC, FOLLOWED_TAG);
  watch_reservation(holder_key, waiter_key, line_b);
  data = random_line();
  u_core.send(OPC_WRITE_FULL, addr_of(line_b), data, '1, PID_NOALLOC, HOLDER_SRC,
              int'(FOLLOWED_TAG), 0, holder_id);
  shadow[line_b] = data;
  stop_at = cycle + STEP_WINDOW;
  while (resv_holder_returns == 0 && cycle < stop_at) @(posedge clk);

  // slow no-allocate read of B
  u_mem.rd_latency = FILL_LATENCY;
  count = u_mem.ar_count;
  core_read(line_b, PID_NOALLOC, id, OTHER_SRC);
  stop_at = cycle + STEP_WINDOW;
  while (u_mem.ar_count == count && cycle < stop_at) @(posedge clk);
  ar_cycle = cycle;
  u_mem.rd_latency = saved_rd_latency;
  tb_check(u_mem.ar_count > count, "no AR for the read of line B");

  // One B is let through. The hold is raised again on the falling edge after BVALID, before the
  // handshake, because the memory presents the next B in the cycle of a handshake.
  u_mem.hold_b = 1'b0;
  stop_at = cycle + STEP_WINDOW;
  do @(negedge clk); while (!axi_bvalid && cycle < stop_at);
  u_mem.hold_b = 1'b1;

  // W replays and sleeps for the tracker of B
  stop_at = cycle + STEP_WINDOW;
  while (resv_holder_busy == 0 && cycle < stop_at) @(posedge clk);

  // R misses with a dirty victim and finds only the reserved entry
  u_core.send(OPC_READ, addr_of(line_a), '0, '0, '0, WAITER_SRC, int'(FOLLOWED_TAG), 0, waiter_id);
  stop_at = cycle + STEP_WINDOW;
  while (resv_waiter_returns == 0 && resv_waiter_commit == 0 && cycle < stop_at) @(posedge clk);

  // write-arounds of A, one per completion, with quick B from now on
  u_core.send(OPC_WRITE_PART, addr_of(line_a), random_line(), random_be(), '0, OTHER_SRC, -1, 0,
              around_id);
  arounds = 1;
  wait_cycles(20);
  u_mem.hold_b = 1'b0;
  stop_at = ar_cycle + longint'(FILL_LATENCY) + LATE_WINDOW;
  while (resv_answer == 0 && cycle < stop_at) begin
    if (u_core.done(around_id)) begin
      data = random_line();
      u_core.send(OPC_WRITE_PART, addr_of(line_a), data, random_be(), '0, OTHER_SRC, -1, 0,
                  around_id);
      arounds++;
    end
    @(posedge clk);
  end
  u_core.wait_idle();
  $display("tb_top: AR of line %h in cycle %0d, %0d write-arounds of line %h sent", line_b,
           ar_cycle, arounds, line_a);

  check_reservation(LOSS_MAX);
  tb_check(u_core.result_status(holder_id) == STATUS_OK, "W completed with an error");
  tb_check(u_core.result_status(waiter_id) == STATUS_OK, "R answered with an error");

  reg_write(REG_ARB_WEIGHT, 32'h0000_1224);
  u_mem.wr_latency = saved_wr_latency;
  quiescent_check();
  memory_check();
endtask
