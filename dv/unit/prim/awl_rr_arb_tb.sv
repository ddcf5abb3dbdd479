// Random requests against a pointer model of the arbiter.
module awl_rr_arb_tb #(
    parameter int N = 4,
    parameter int CYCLES = 20000
);

  logic clk;
  logic rst_n;
  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;
  /* verilator lint_off ASCRANGE */
  logic [$clog2(N)-1:0] grant_index;  // [-1:0] when N = 1, as in the arbiter
  /* verilator lint_on ASCRANGE */
  logic grant_valid;

  int pointer;
  int expected_index;
  int errors;
  int grants[N];

  awl_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (request),
      .i_advance(advance),
      .o_gnt    (grant),
      .o_gnt_idx(grant_index),
      .o_valid  (grant_valid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL
  function automatic int first_at_or_after(input logic [N-1:0] requests, input int start);
    for (int step = 0; step < N; step++) begin
      if (requests[(start+step)%N]) begin
        return (start + step) % N;
      end
    end
    return -1;
  endfunction

  // STIMULUS AND CHECKS
  initial begin
    errors  = 0;
    pointer = 0;
    for (int i = 0; i < N; i++) begin
      grants[i] = 0;
    end
    rst_n   = 1'b0;
    request = '0;
    advance = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      // Dense requests most of the time, so that rotation is visible.
      for (int i = 0; i < N; i++) begin
        request[i] = ($urandom_range(99) < ((cycle % 1000 < 500) ? 80 : 20));
      end
      advance = ($urandom_range(99) < 75);
      #1;
      expected_index = first_at_or_after(request, pointer);
      if (grant_valid != (expected_index >= 0)) begin
        $error("valid %0b, expected %0b", grant_valid, expected_index >= 0);
        errors++;
      end
      if (expected_index >= 0) begin
        if (grant != (N'(1) << expected_index)) begin
          $error("grant %b, expected index %0d", grant, expected_index);
          errors++;
        end
        if (N > 1 && int'(grant_index) != expected_index) begin
          $error("index %0d, expected %0d", grant_index, expected_index);
          errors++;
        end
      end else if (grant != '0) begin
        $error("grant %b without request", grant);
        errors++;
      end
      @(posedge clk);
      if (advance && expected_index >= 0) begin
        grants[expected_index]++;
        pointer = (expected_index + 1) % N;
      end
    end

    // Every requester must have been served under the dense phases.
    for (int i = 0; i < N; i++) begin
      if (grants[i] < CYCLES / (4 * N)) begin
        $error("requester %0d granted only %0d times", i, grants[i]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS awl_rr_arb N=%0d", N);
    end else begin
      $display("FAIL awl_rr_arb N=%0d errors=%0d", N, errors);
    end
    $finish;
  end

endmodule
