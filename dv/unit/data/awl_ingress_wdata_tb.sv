// Self-checking testbench of the write-data slot buffer and its slot read port.
module awl_ingress_wdata_tb
  import awl_pkg::*;
#(
    parameter int SEED   = 1,
    parameter int SLOTS  = 8,
    parameter int CYCLES = 20000
);

  localparam int INDEX_W = $clog2(SLOTS);

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_be_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic run;
  logic req_push;
  logic [SLOT_W-1:0] req_slot;
  logic req_full;
  logic wd_valid;
  logic wd_ready;
  logic [BEAT_W-1:0] wd_data;
  logic [BEAT_BYTES-1:0] wd_be;
  logic wd_last;
  logic done;
  logic [SLOT_W-1:0] done_slot;
  logic rd_valid;
  logic [SLOT_W-1:0] rd_slot;
  line_data_t rd_data;
  line_be_t rd_be;

  awl_ingress_wdata #(
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_run      (run),
      .i_req_push (req_push),
      .i_req_slot (req_slot),
      .i_req_full (req_full),
      .i_wd_valid (wd_valid),
      .o_wd_ready (wd_ready),
      .i_wd_data  (wd_data),
      .i_wd_be    (wd_be),
      .i_wd_last  (wd_last),
      .o_done     (done),
      .o_done_slot(done_slot),
      .i_rd_valid (rd_valid),
      .i_rd_slot  (rd_slot),
      .o_rd_data  (rd_data),
      .o_rd_be    (rd_be)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_below(int limit);
    return int'(rand32() % int'(limit));
  endfunction

  function automatic line_data_t rand_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) value[i*32+:32] = rand32();
    return value;
  endfunction

  // MODEL
  typedef enum {
    SLOT_FREE,
    SLOT_WAITING,
    SLOT_READY
  } slot_state_e;

  typedef struct {
    int slot;
    int beat;
  } beat_t;

  slot_state_e state[SLOTS];
  line_data_t data[SLOTS];
  line_be_t be[SLOTS];
  bit full[SLOTS];
  bit used[SLOTS];  // the slot has held a write since reset
  bit last_full[SLOTS];  // kind of that write
  beat_t beat_q[$];

  // Directed writes, each pushed once its slot is free.
  typedef struct {
    int slot;
    bit full;
  } request_t;
  request_t request_q[$];

  bit read_now;  // a read is on the port in this cycle
  int read_slot;
  bit have_line;  // the port holds the line of an earlier read
  line_data_t line_data;
  line_be_t line_be;
  bit beat_now;  // a beat is offered in this cycle

  int errors;
  int cycle;
  int reads;
  int lines_done;
  int reads_with_beat;
  int partial_reads_with_beat;
  int held_checks;
  int full_after_partial;  // reads of a full-line write to a slot last used by a partial one
  int partial_after_full;
  int full_empty_beat0;  // full-line write pushed into an empty queue with its beat 0
  int full_behind_waiting;  // full-line write pushed while other writes wait for data
  int reused_after_read;  // write pushed into a slot in the cycle after its read
  int just_read_slot;  // slot read in the cycle that ended, or -1
  int skips;
  bit random_on;
  int read_percent;
  int beat_percent;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void skip(string check, string reason);
    skips++;
    $display("SKIP %s: %s", check, reason);
  endfunction

  // Byte enables of a partial write, never all set.
  function automatic line_be_t partial_be();
    line_be_t value;
    value = {rand32(), rand32()};
    value[rand_below(LINE_BYTES)] = 1'b0;
    return value;
  endfunction

  function automatic int pick_slot(slot_state_e wanted);
    int start;
    start = rand_below(SLOTS);
    for (int i = 0; i < SLOTS; i++) begin
      if (state[(start+i)%SLOTS] == wanted) return (start + i) % SLOTS;
    end
    return -1;
  endfunction

  function automatic void push_write(int slot, bit is_full, line_be_t port_be);
    if (slot == just_read_slot) reused_after_read++;
    state[slot] = SLOT_WAITING;
    data[slot]  = rand_line();
    full[slot]  = is_full;
    be[slot]    = port_be;
    req_push <= 1'b1;
    req_slot <= SLOT_W'(slot);
    req_full <= is_full;
    beat_q.push_back('{slot, 0});
    beat_q.push_back('{slot, 1});
  endfunction

  // CYCLE MODEL
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      req_push <= 1'b0;
      wd_valid <= 1'b0;
      rd_valid <= 1'b0;
      read_now = 1'b0;
      beat_now = 1'b0;
      have_line = 1'b0;
      just_read_slot = -1;
    end else begin
      model_cycle();
    end
  end

  task automatic model_cycle();
    int slot;
    bit fire;
    beat_t head;

    // Line of the read before this cycle, held until the next read.
    if (have_line) begin
      if (rd_data != line_data) fail("slot line data");
      if (rd_be != line_be) fail("slot line byte enables");
      held_checks++;
    end

    fire = beat_now && wd_ready;
    just_read_slot = -1;
    if (read_now) begin
      just_read_slot = read_slot;
      if (fire) begin
        reads_with_beat++;
        if (!full[read_slot]) partial_reads_with_beat++;
      end
      have_line = 1'b1;
      line_data = data[read_slot];
      line_be = full[read_slot] ? '1 : be[read_slot];
      state[read_slot] = SLOT_FREE;
      reads++;
      if (used[read_slot] && full[read_slot] && !last_full[read_slot]) full_after_partial++;
      if (used[read_slot] && !full[read_slot] && last_full[read_slot]) partial_after_full++;
      used[read_slot] = 1'b1;
      last_full[read_slot] = full[read_slot];
    end

    // Beats land in request order.
    if (beat_now && !wd_ready) fail("beat refused while a write waits for data");
    if (fire) begin
      head = beat_q.pop_front();
      if (head.beat == 1) begin
        if (!done || int'(done_slot) != head.slot) fail($sformatf("slot %0d not done", head.slot));
        state[head.slot] = SLOT_READY;
        lines_done++;
      end else if (done) begin
        fail("done on beat 0");
      end
    end else if (done) begin
      fail("done without a beat");
    end

    if (req_push && req_full) begin
      if (u_dut.waiting_empty && fire) full_empty_beat0++;
      if (!u_dut.waiting_empty) full_behind_waiting++;
    end

    // Next cycle: a new write, a beat and a read.
    req_push <= 1'b0;
    if (random_on && rand_below(100) < 40) begin
      slot = pick_slot(SLOT_FREE);
      if (slot >= 0) push_write(slot, rand_below(3) == 0, {rand32(), rand32()});
    end else if (!random_on && request_q.size() != 0 && state[request_q[0].slot] == SLOT_FREE) begin
      // A full-line write carries byte enables that are not all set, which the buffer ignores.
      push_write(request_q[0].slot, request_q[0].full, partial_be());
      void'(request_q.pop_front());
    end

    beat_now = beat_q.size() != 0 && rand_below(100) < beat_percent;
    wd_valid <= beat_now;
    if (beat_now) begin
      head = beat_q[0];
      wd_data <= data[head.slot][head.beat*BEAT_W+:BEAT_W];
      wd_be   <= be[head.slot][head.beat*BEAT_BYTES+:BEAT_BYTES];
      wd_last <= head.beat == 1;
    end

    read_now = 1'b0;
    if (rand_below(100) < read_percent) begin
      slot = pick_slot(SLOT_READY);
      if (slot >= 0) begin
        read_now  = 1'b1;
        read_slot = slot;
      end
    end
    rd_valid <= read_now;
    rd_slot  <= SLOT_W'(read_now ? read_slot : rand_below(SLOTS));
  endtask

  task automatic request(int slot, bit is_full);
    request_q.push_back('{slot, is_full});
  endtask

  task automatic wait_drained();
    for (int i = 0; i < 1000; i++) begin
      if (request_q.size() == 0 && beat_q.size() == 0 && pick_slot(
              SLOT_READY
          ) < 0 && pick_slot(
              SLOT_WAITING
          ) < 0)
        break;
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
    if (request_q.size() != 0 || beat_q.size() != 0 || pick_slot(
            SLOT_READY
        ) >= 0 || pick_slot(
            SLOT_WAITING
        ) >= 0)
      fail("directed writes not drained");
  endtask

  // Full-line and partial writes in turn on every slot, each pushed into an empty queue with its
  // beat 0 in the same cycle, then full-line writes pushed behind writes that wait for data.
  task automatic test_full_partial();
    $display("test: full-line and partial writes in turn on one slot, queue empty and waiting");
    read_percent = 100;
    beat_percent = 100;
    for (int slot = 0; slot < SLOTS; slot++) begin
      request(slot, 1'b0);
      request(slot, 1'b1);
      request(slot, 1'b1);
      request(slot, 1'b0);
      request((slot + 3) % SLOTS, 1'b1);
      request((slot + 5) % SLOTS, 1'b0);
    end
    wait_drained();

    // Beats are held while the writes are pushed, so every write after the first waits behind
    // another, and reads are held so that each slot is read once all of them have landed.
    for (int round = 0; round < 4; round++) begin
      beat_percent = 0;
      read_percent = 0;
      for (int slot = 0; slot < SLOTS; slot++) request(slot, 1'(slot + round));
      for (int i = 0; i < 1000 && request_q.size() != 0; i++) @(posedge clk);
      if (request_q.size() != 0) fail("directed writes not pushed in 1,000 cycles");
      beat_percent = 100;
      for (int i = 0; i < 1000 && beat_q.size() != 0; i++) @(posedge clk);
      if (beat_q.size() != 0) fail("beats not taken in 1,000 cycles");
      read_percent = 100;
      wait_drained();
    end

    // A full-line write whose beats follow some cycles after it was pushed into an empty queue.
    for (int slot = 0; slot < SLOTS; slot++) begin
      beat_percent = 0;
      request(slot, 1'(slot % 2));
      request((slot + 1) % SLOTS, 1'(slot % 2 == 0));
      repeat (4) @(posedge clk);
      beat_percent = 100;
      wait_drained();
    end

    $display(
        "full after partial %0d, partial after full %0d, full beat 0 into an empty queue %0d, full behind waiting writes %0d",
        full_after_partial, partial_after_full, full_empty_beat0, full_behind_waiting);
    if (full_after_partial == 0) fail("no full-line write to a slot last used by a partial one");
    if (partial_after_full == 0) fail("no partial write to a slot last used by a full-line one");
    if (full_empty_beat0 == 0) fail("no full-line write with its beat 0 into an empty queue");
    if (SLOTS > 1) begin
      if (full_behind_waiting == 0) fail("no full-line write pushed behind waiting writes");
    end else begin
      skip("full-line write pushed behind waiting writes",
           "a class of one slot has at most one write waiting for data");
    end
  endtask

  int passed;
  int failed;
  int errors_seen;

  task automatic score();
    if (errors == errors_seen) passed++;
    else failed++;
    errors_seen = errors;
  endtask

  initial begin
    rng_state = 32'h9e3779b9 ^ SEED;
    passed = 0;
    failed = 0;
    errors_seen = 0;
    errors = 0;
    cycle = 0;
    reads = 0;
    lines_done = 0;
    reads_with_beat = 0;
    partial_reads_with_beat = 0;
    held_checks = 0;
    full_after_partial = 0;
    partial_after_full = 0;
    full_empty_beat0 = 0;
    full_behind_waiting = 0;
    reused_after_read = 0;
    just_read_slot = -1;
    skips = 0;
    random_on = 1'b0;
    read_percent = 50;
    beat_percent = 80;
    foreach (state[i]) begin
      state[i] = SLOT_FREE;
      used[i]  = 1'b0;
    end
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;

    test_full_partial();
    score();

    $display("test: slot reads while beats land in other slots");
    read_percent = 50;
    beat_percent = 80;
    random_on = 1'b1;
    repeat (CYCLES) @(posedge clk);

    // Drain, then read rarely so that held lines are checked over idle cycles.
    random_on = 1'b0;
    read_percent = 5;
    repeat (2000) @(posedge clk);
    if (beat_q.size() != 0 || pick_slot(SLOT_READY) >= 0 || pick_slot(SLOT_WAITING) >= 0)
      fail("slots left undrained");

    if (SLOTS > 1) begin
      if (reads_with_beat == 0) fail("no slot read in a cycle with a beat");
      if (partial_reads_with_beat == 0) fail("no partial slot read in a cycle with a beat");
    end else begin
      skip("slot read in a cycle with a beat",
           "a class of one slot takes beats only while its slot waits for data, never while it is read");
      skip("partial slot read in a cycle with a beat",
           "as for any slot read in a cycle with a beat");
    end
    if (reused_after_read == 0) fail("no write pushed into a slot in the cycle after its read");
    $display(
        "reads %0d, lines %0d, reads with a beat %0d (partial %0d), held line checks %0d, writes into the slot read in the cycle before %0d",
        reads, lines_done, reads_with_beat, partial_reads_with_beat, held_checks,
        reused_after_read);
    score();
    $display("%0d errors, %0d checks skipped", errors, skips);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
