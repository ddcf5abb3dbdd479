// Single, double and poison error patterns through the SECDED pair.
module awl_secded_tb;

  import awl_pkg::SECDED_POISON;

  localparam int CODE_BITS = 72;
  localparam int WORDS_EXHAUSTIVE = 8;
  localparam int RANDOM_WORDS = 20000;

  logic [63:0] data;
  logic [7:0] check;
  logic [63:0] stored_data;
  logic [7:0] stored_check;
  logic [63:0] corrected;
  logic single;
  logic double;

  int errors;
  int doubles_tried;

  awl_secded_enc u_enc (
      .i_data (data),
      .o_check(check)
  );

  awl_secded_dec u_dec (
      .i_data  (stored_data),
      .i_check (stored_check),
      .o_data  (corrected),
      .o_single(single),
      .o_double(double)
  );

  // HELPERS
  task automatic encode(input logic [63:0] word, output logic [7:0] word_check);
    data = word;
    #1;
    word_check = check;
  endtask

  task automatic decode(input logic [71:0] code);
    {stored_check, stored_data} = code;
    #1;
  endtask

  task automatic expect_result(input string what, input logic [63:0] word, input bit want_single,
                               input bit want_double);
    if (single != want_single || double != want_double) begin
      $error("%s: single %0b double %0b", what, single, double);
      errors++;
    end else if (!want_double && corrected != word) begin
      $error("%s: data %h, expected %h", what, corrected, word);
      errors++;
    end
  endtask

  // CODE STRUCTURE
  // Columns must be odd weight, distinct, and different from the unit
  // columns of the check bits, and the code must be linear.
  task automatic check_columns();
    logic [7:0] columns[64];
    logic [7:0] column_a;
    logic [7:0] column_b;
    logic [7:0] column_ab;
    logic [63:0] word_a;
    logic [63:0] word_b;
    for (int i = 0; i < 64; i++) begin
      encode(64'(1) << i, columns[i]);
      if ($countones(columns[i]) % 2 == 0 || $countones(columns[i]) == 1) begin
        $error("column %0d is %b", i, columns[i]);
        errors++;
      end
      for (int j = 0; j < i; j++) begin
        if (columns[i] == columns[j]) begin
          $error("columns %0d and %0d equal", i, j);
          errors++;
        end
      end
    end
    for (int trial = 0; trial < 1000; trial++) begin
      word_a = {$urandom, $urandom};
      word_b = {$urandom, $urandom};
      encode(word_a, column_a);
      encode(word_b, column_b);
      encode(word_a ^ word_b, column_ab);
      if (column_ab != (column_a ^ column_b)) begin
        $error("encoder not linear for %h, %h", word_a, word_b);
        errors++;
      end
    end
  endtask

  initial begin
    logic [63:0] word;
    logic [7:0] word_check;
    logic [71:0] code;
    int first;
    int second;

    errors = 0;
    doubles_tried = 0;
    check_columns();

    // CLEAN WORDS
    for (int trial = 0; trial < RANDOM_WORDS; trial++) begin
      word = {$urandom, $urandom};
      if (trial == 0) word = '0;
      if (trial == 1) word = '1;
      encode(word, word_check);
      decode({word_check, word});
      expect_result("clean", word, 1'b0, 1'b0);
    end

    // ALL SINGLE AND DOUBLE ERRORS ON A FEW WORDS
    for (int trial = 0; trial < WORDS_EXHAUSTIVE; trial++) begin
      word = (trial == 0) ? '0 : {$urandom, $urandom};
      encode(word, word_check);
      for (int bit_a = 0; bit_a < CODE_BITS; bit_a++) begin
        code = {word_check, word};
        code[bit_a] = ~code[bit_a];
        decode(code);
        expect_result($sformatf("single bit %0d", bit_a), word, 1'b1, 1'b0);
        for (int bit_b = 0; bit_b < bit_a; bit_b++) begin
          code = {word_check, word};
          code[bit_a] = ~code[bit_a];
          code[bit_b] = ~code[bit_b];
          decode(code);
          expect_result($sformatf("double bits %0d %0d", bit_a, bit_b), word, 1'b0, 1'b1);
          doubles_tried++;
        end
      end
    end

    // RANDOM DOUBLE ERRORS
    for (int trial = 0; trial < RANDOM_WORDS; trial++) begin
      word = {$urandom, $urandom};
      encode(word, word_check);
      first  = $urandom_range(CODE_BITS - 1);
      second = $urandom_range(CODE_BITS - 2);
      if (second >= first) second++;
      code = {word_check, word};
      code[first] = ~code[first];
      code[second] = ~code[second];
      decode(code);
      expect_result($sformatf("random double %0d %0d", first, second), word, 1'b0, 1'b1);
      doubles_tried++;
    end

    // POISON PATTERN
    for (int trial = 0; trial < RANDOM_WORDS; trial++) begin
      word = {$urandom, $urandom};
      if (trial == 0) word = '0;
      encode(word, word_check);
      decode({word_check ^ SECDED_POISON, word});
      expect_result("poison", word, 1'b0, 1'b1);
    end

    if (errors == 0) begin
      $display("PASS awl_secded doubles=%0d", doubles_tried);
    end else begin
      $display("FAIL awl_secded errors=%0d", errors);
    end
    $finish;
  end

endmodule
