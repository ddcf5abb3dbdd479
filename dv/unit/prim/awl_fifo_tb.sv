// Random push and pop against a queue model.
module awl_fifo_tb #(
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
);

  localparam int WIDTH = 12;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic clk;
  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic full;
  logic pop;
  logic [WIDTH-1:0] head_data;
  logic empty;
  logic [COUNT_WIDTH-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int errors;
  int pushes;
  int full_pops;

  awl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head_data),
      .o_empty(empty),
      .o_count(count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECKS
  task automatic check_state();
    if (empty != (expected.size() == 0)) begin
      $error("empty %0b with %0d entries", empty, expected.size());
      errors++;
    end
    if (full != (expected.size() == DEPTH)) begin
      $error("full %0b with %0d entries", full, expected.size());
      errors++;
    end
    if (int'(count) != expected.size()) begin
      $error("count %0d with %0d entries", count, expected.size());
      errors++;
    end
    if (expected.size() != 0 && head_data != expected[0]) begin
      $error("head %h, expected %h", head_data, expected[0]);
      errors++;
    end
  endtask

  // STIMULUS
  initial begin
    int push_percent;
    errors = 0;
    pushes = 0;
    full_pops = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Swing the fill level between nearly empty and nearly full phases.
      push_percent = ((cycle / 500) % 2 == 0) ? 70 : 30;
      #1;
      check_state();
      pop = ($urandom_range(99) < 50) && (expected.size() != 0);
      push = ($urandom_range(99) < push_percent) && (!full || pop);
      push_data = WIDTH'($urandom);
      @(posedge clk);
      if (pop) begin
        void'(expected.pop_front());
        if (push && expected.size() == DEPTH - 1) begin
          full_pops++;
        end
      end
      if (push) begin
        expected.push_back(push_data);
        pushes++;
      end
    end

    // Reset with entries held must leave the FIFO empty.
    push  = 1'b0;
    pop   = 1'b0;
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    expected.delete();
    check_state();

    if (full_pops == 0) begin
      $error("push on full with pop never exercised");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS awl_fifo DEPTH=%0d pushes=%0d", DEPTH, pushes);
    end else begin
      $display("FAIL awl_fifo DEPTH=%0d errors=%0d", DEPTH, errors);
    end
    $finish;
  end

endmodule
