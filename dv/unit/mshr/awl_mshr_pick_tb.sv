// Unit testbench of the two-level round-robin pick against a model of its order and wait bound.
module awl_mshr_pick_tb;

  parameter int N = 64;
  parameter int SEED = 1;

  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int IDX_W = $clog2(N);
  localparam int WAIT_BOUND = GROUP * GROUPS;  // picks a waiting requester may see
  localparam int CYCLES = 20000;
  localparam int REPORT_LIMIT = 20;

  // DUT SIGNALS
  logic             clk;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic             valid;
  logic [IDX_W-1:0] idx;

  // MODEL
  int               group_ptr;
  int               member_ptr                                                        [GROUPS];
  int               waited                                                            [     N];
  int               max_waited;

  // TEST STATE
  int               cycle;
  int               errors;
  int               picks;
  int               passed;
  int               failed;
  int               p_arrive;  // percent per idle requester and cycle
  int               p_advance;
  bit               sticky;  // a request stays until it is picked
  int               last_pick;  // requester picked at the last edge, dropped after it

  awl_mshr_pick #(
      .N(N)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance),
      .o_valid  (valid),
      .o_idx    (idx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // EXPECTED PICK
  // The first requesting group at or after the group pointer, then the first requester of that
  // group at or after its own pointer.
  function automatic int expected_pick();
    int group;
    int member;
    int index;
    for (int k = 0; k < GROUPS; k++) begin
      group = (group_ptr + k) % GROUPS;
      for (int m = 0; m < GROUP; m++) begin
        member = (member_ptr[group] + m) % GROUP;
        index  = group * GROUP + member;
        if (index < N && req[index]) begin
          return index;
        end
      end
    end
    return -1;
  endfunction

  // ONE CYCLE
  // Inputs change after the falling edge, and the outputs are checked just before the rising
  // edge, where the model also takes the pick.
  task automatic step();
    int expect_idx;
    int group;

    @(negedge clk);
    cycle++;
    if (sticky && last_pick >= 0) req[last_pick] = 1'b0;
    last_pick = -1;
    for (int i = 0; i < N; i++) begin
      if (!sticky) begin
        req[i] = chance(p_arrive);
      end else if (!req[i] && chance(p_arrive)) begin
        req[i] = 1'b1;
      end
    end
    advance = chance(p_advance);

    #4;
    expect_idx = expected_pick();
    if (valid != (expect_idx >= 0)) begin
      fail($sformatf("valid %0b with requests %h", valid, req));
    end else if (valid && int'(idx) != expect_idx) begin
      fail($sformatf("picked %0d, expected %0d, requests %h", idx, expect_idx, req));
    end

    if (advance && expect_idx >= 0) begin
      picks++;
      group = expect_idx / GROUP;
      group_ptr = (group + 1) % GROUPS;
      member_ptr[group] = (expect_idx % GROUP + 1) % GROUP;
      for (int i = 0; i < N; i++) begin
        if (i == expect_idx) begin
          waited[i] = 0;
        end else if (req[i]) begin
          waited[i]++;
          if (waited[i] > max_waited) max_waited = waited[i];
          if (sticky && waited[i] > WAIT_BOUND) begin
            fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
          end
        end else begin
          waited[i] = 0;
        end
      end
      last_pick = expect_idx;
    end
  endtask

  task automatic run_test(string name, int arrive, int advance_percent, bit keep);
    errors    = 0;
    picks     = 0;
    p_arrive  = arrive;
    p_advance = advance_percent;
    sticky    = keep;

    @(negedge clk);
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    last_pick = -1;
    group_ptr = 0;
    max_waited = 0;
    for (int g = 0; g < GROUPS; g++) member_ptr[g] = 0;
    for (int i = 0; i < N; i++) waited[i] = 0;

    repeat (CYCLES) step();

    if (picks == 0) fail("no pick advanced");
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d picks, longest wait %0d picks)", name, picks, max_waited);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // TESTS
  initial begin
    void'($urandom(SEED));
    cycle  = 0;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    req    = '0;

    run_test("random_requests", 30, 60, 1'b0);
    run_test("sparse_requests", 3, 80, 1'b0);
    run_test("waiting_requests", 2, 70, 1'b1);
    run_test("crowded_requests", 20, 30, 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
