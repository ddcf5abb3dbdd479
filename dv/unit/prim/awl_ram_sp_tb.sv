// Random reads and writes against an array model, checked two cycles later.
module awl_ram_sp_tb #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 20000
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int LATENCY = 2;

  logic clk;
  logic enable;
  logic write;
  logic [ADDR_WIDTH-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit model_valid[DEPTH];
  logic [WIDTH-1:0] expected[LATENCY];
  bit expect_valid[LATENCY];
  int errors;
  int reads_checked;

  awl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (enable),
      .i_we   (write),
      .i_addr (address),
      .i_wdata(write_data),
      .o_rdata(read_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    errors = 0;
    reads_checked = 0;
    for (int i = 0; i < LATENCY; i++) begin
      expect_valid[i] = 1'b0;
    end
    for (int i = 0; i < DEPTH; i++) begin
      model_valid[i] = 1'b0;
    end
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1;

      // The last stage holds the read issued two cycles before this one.
      if (expect_valid[LATENCY-1] && read_data !== expected[LATENCY-1]) begin
        $error("read data %h, expected %h", read_data, expected[LATENCY-1]);
        errors++;
      end else if (expect_valid[LATENCY-1]) begin
        reads_checked++;
      end

      // Burst of writes early on, then mixed traffic with idle cycles.
      enable  = ($urandom_range(99) < 80);
      write   = (cycle < DEPTH) || ($urandom_range(99) < 40);
      address = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      if (cycle < DEPTH) address = ADDR_WIDTH'(cycle);
      write_data = random_word();

      for (int i = LATENCY - 1; i > 0; i--) begin
        expected[i] = expected[i-1];
        expect_valid[i] = expect_valid[i-1];
      end
      expected[0] = model[address];
      expect_valid[0] = enable && !write && model_valid[address];

      @(posedge clk);
      if (enable && write) begin
        model[address] = write_data;
        model_valid[address] = 1'b1;
      end
    end

    if (reads_checked < CYCLES / 10) begin
      $error("only %0d reads checked", reads_checked);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS awl_ram_sp DEPTH=%0d WIDTH=%0d reads=%0d", DEPTH, WIDTH, reads_checked);
    end else begin
      $display("FAIL awl_ram_sp DEPTH=%0d WIDTH=%0d errors=%0d", DEPTH, WIDTH, errors);
    end
    $finish;
  end

endmodule
