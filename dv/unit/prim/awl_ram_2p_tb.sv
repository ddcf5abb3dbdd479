// Directed and random traffic on both ports against an array model.
module awl_ram_2p_tb #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 288,
    parameter int CYCLES = 20000
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam logic [WIDTH-1:0] EVEN_BITS = WIDTH'({(WIDTH + 1) / 2{2'b01}});

  logic clk;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] model_known[DEPTH];  // bits written at least once
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_known;
  int errors;
  int reads_checked;
  int holds_checked;
  int same_address;
  int partial_writes;
  int back_to_back;
  bit last_read;
  bit last_write;

  awl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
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

  function automatic logic [WIDTH-1:0] random_mask();
    logic [WIDTH-1:0] mask = '0;
    case ($urandom_range(
        3
    ))
      0: mask = '1;
      1: mask = random_word();
      2: begin
        for (int i = 0; i < WIDTH; i += 8) begin
          if ($urandom_range(1) == 1) mask |= WIDTH'(8'hff) << i;
        end
      end
      default: mask = WIDTH'(1) << $urandom_range(WIDTH - 1);
    endcase
    return mask;
  endfunction

  // One cycle: drive both ports, clock them, update the model and check the
  // read data that the next cycle shows.
  task automatic cycle(input bit read, input int read_address, input bit write,
                       input int write_address, input logic [WIDTH-1:0] data,
                       input logic [WIDTH-1:0] mask);
    rd_en   = read;
    rd_addr = ADDR_WIDTH'(read_address);
    wr_en   = write;
    wr_addr = ADDR_WIDTH'(write_address);
    wr_data = data;
    wr_mask = mask;

    if (read) begin
      expected = model[read_address];
      expected_known = model_known[read_address];
    end
    if (read && write && read_address == write_address) same_address++;
    if (write && mask != '1) partial_writes++;
    if (read && last_read && write && last_write) back_to_back++;
    if (!read) holds_checked++;
    last_read  = read;
    last_write = write;

    @(posedge clk);
    if (write) begin
      model[write_address] = (model[write_address] & ~mask) | (data & mask);
      model_known[write_address] |= mask;
    end

    #1;
    if (((rd_data ^ expected) & expected_known) != '0) begin
      $error("read data %h, expected %h under %h", rd_data, expected, expected_known);
      errors++;
    end else if (read) begin
      reads_checked++;
    end
  endtask

  initial begin
    logic [WIDTH-1:0] first;
    logic [WIDTH-1:0] second;
    int address;
    int read_address;
    int write_address;

    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    same_address = 0;
    partial_writes = 0;
    back_to_back = 0;
    last_read = 1'b0;
    last_write = 1'b0;
    expected = '0;
    expected_known = '0;
    for (int i = 0; i < DEPTH; i++) begin
      model[i] = '0;
      model_known[i] = '0;
    end
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    @(posedge clk);
    #1;

    // FILL
    // Every address is written once in full, read one cycle behind.
    for (int i = 0; i < DEPTH; i++) begin
      cycle(i > 0, (i > 0) ? i - 1 : 0, 1'b1, i, random_word(), '1);
    end
    cycle(1'b1, DEPTH - 1, 1'b0, 0, '0, '0);

    // SAME ADDRESS
    // The read sees the old word in the first cycle and the new one after.
    address = DEPTH / 2;
    first   = random_word();
    second  = random_word();
    cycle(1'b0, 0, 1'b1, address, first, '1);
    cycle(1'b1, address, 1'b1, address, second, '1);
    if (rd_data !== first) begin
      $error("same-address read returned %h, expected the old word %h", rd_data, first);
      errors++;
    end
    cycle(1'b1, address, 1'b0, 0, '0, '0);
    if (rd_data !== second) begin
      $error("read after write returned %h, expected %h", rd_data, second);
      errors++;
    end

    // WRITE MASK
    // Alternate bits, then the complement, each read back.
    cycle(1'b0, 0, 1'b1, address, '0, EVEN_BITS);
    cycle(1'b1, address, 1'b1, address, '1, ~EVEN_BITS);
    cycle(1'b1, address, 1'b0, 0, '0, '0);
    if (rd_data !== ~EVEN_BITS) begin
      $error("masked writes gave %h", rd_data);
      errors++;
    end

    // HOLD
    // The read data stays while the read address is rewritten.
    for (int i = 0; i < 4; i++) begin
      cycle(1'b0, 0, 1'b1, address, random_word(), random_mask());
    end

    // DIFFERENT ADDRESSES
    // Each cycle reads the address written in the cycle before.
    for (int i = 0; i < 2 * DEPTH; i++) begin
      cycle(1'b1, (i + DEPTH - 1) % DEPTH, 1'b1, i % DEPTH, random_word(), random_mask());
    end

    // RANDOM TRAFFIC
    // One cycle in four reads the address being written.
    for (int i = 0; i < CYCLES; i++) begin
      read_address  = $urandom_range(DEPTH - 1);
      write_address = ($urandom_range(3) == 0) ? read_address : $urandom_range(DEPTH - 1);
      cycle($urandom_range(99) < 70, read_address, $urandom_range(99) < 70, write_address,
            random_word(), random_mask());
    end

    if (reads_checked < CYCLES / 2 || holds_checked < CYCLES / 10 ||
        same_address < CYCLES / 20 || partial_writes < CYCLES / 4 || back_to_back < CYCLES / 10) begin
      $error("too few cases: reads %0d, holds %0d, same address %0d, partial %0d, back to back %0d",
             reads_checked, holds_checked, same_address, partial_writes, back_to_back);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS awl_ram_2p DEPTH=%0d WIDTH=%0d reads=%0d holds=%0d same=%0d", DEPTH, WIDTH,
               reads_checked, holds_checked, same_address);
    end else begin
      $display("FAIL awl_ram_2p DEPTH=%0d WIDTH=%0d errors=%0d", DEPTH, WIDTH, errors);
    end
    $finish;
  end

endmodule
