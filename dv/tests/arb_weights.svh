// The RD, WB and ST classes are kept busy with hits and the MT class with back-to-back maintenance
// walks, so every class has a request waiting at each pick. While a walk runs, each class must get
// its ARB_WEIGHT share of the picks, with a weight of 0 counted as 1.
task automatic test_arb_weights();
  localparam int unsigned PHASES = 4;
  localparam int unsigned CLASSES = 4;
  localparam longint unsigned MIN_CYCLES = 2_000;  // counted cycles per phase
  localparam longint unsigned TRIM = 24;  // cycles left out at each end of a walk
  localparam int unsigned MAX_WALKS = 60;
  // test tolerance on each share and the pick rate that shows every class was waiting
  localparam real SHARE_TOLERANCE = 0.04;
  localparam real MIN_RATE = 0.9;
  // MT, ST, WB and RD weights, one hex digit each
  localparam logic [15:0] WEIGHTS[PHASES] = '{16'h1111, 16'h2112, 16'h0000, 16'h1112};
  logic [LINE_W-1:0] unused;
  logic [31:0] status;
  int unsigned picks[CLASSES];
  int unsigned weight[CLASSES];
  int unsigned weight_sum;
  int unsigned total;
  int unsigned walks;
  int first;
  int last;
  longint unsigned counted;
  longint unsigned low;
  longint unsigned high;
  real share;
  real expected;
  real rate;
  int index;

  // every way of every set holds a dirty line of one class
  for (int s = 0; s < SETS; s++) begin
    busy_read_lines.push_back(line_at(s, 3800));
    busy_read_lines.push_back(line_at(s, 3801));
    busy_write_lines.push_back(line_at(s, 3802));
    busy_stash_lines.push_back(line_at(s, 3803));
  end
  foreach (busy_read_lines[i])
    u_core.send(OPC_WRITE_FULL, addr_of(busy_read_lines[i]), random_line(), '1, '0, '0, -1, 0,
                last_id);
  foreach (busy_write_lines[i])
    u_core.send(OPC_WRITE_FULL, addr_of(busy_write_lines[i]), random_line(), '1, '0, '0, -1, 0,
                last_id);
  foreach (busy_stash_lines[i])
    u_core.send(OPC_WRITE_FULL, addr_of(busy_stash_lines[i]), random_line(), '1, '0, '0, -1, 0,
                last_id);
  u_core.wait_idle();
  unused = line_at(0, 3900);
  start_busy();
  wait_cycles(200);

  for (int phase = 0; phase < int'(PHASES); phase++) begin
    reg_write(REG_ARB_WEIGHT, 32'(WEIGHTS[phase]));
    weight_sum = 0;
    for (int c = 0; c < int'(CLASSES); c++) begin
      weight[c] = int'(WEIGHTS[phase][4*c+:4]);
      if (weight[c] == 0) weight[c] = 1;
      weight_sum += weight[c];
      picks[c] = 0;
    end
    total   = 0;
    counted = 0;
    walks   = 0;

    // picks in the middle of each walk, where the MT class always has an operation waiting
    while (counted < MIN_CYCLES && walks < MAX_WALKS) begin
      issue_cycles.delete();
      issue_classes.delete();
      issue_log_on = 1'b1;
      maint_start(1'b0, 1'b0, '0, unused, unused);
      maint_wait(status);
      issue_log_on = 1'b0;
      walks++;

      // the first walk of a setting only settles the round robin and the waiting requests
      if (walks == 1) continue;
      first = -1;
      last  = -1;
      foreach (issue_classes[i]) begin
        if (issue_classes[i] == CLS_MT) begin
          if (first < 0) first = i;
          last = i;
        end
      end
      if (first < 0) begin
        tb_error($sformatf("phase %0d: a maintenance walk committed no operation", phase));
        break;
      end
      low  = issue_cycles[first] + TRIM;
      high = issue_cycles[last] - TRIM;
      if (high <= low) continue;
      counted += high - low + 1;
      foreach (issue_classes[i]) begin
        index = int'(issue_classes[i]);
        if (issue_cycles[i] >= low && issue_cycles[i] <= high && index < int'(CLASSES)) begin
          picks[index]++;
          total++;
        end
      end
    end

    // shares of the counted picks
    rate = counted > 0 ? real'(total) / real'(counted) : 0.0;
    $display(
        "tb_top: ARB_WEIGHT %h: %0d picks in %0d cycles of %0d walks (%.3f per cycle), RD %0d, WB %0d, ST %0d, MT %0d",
        WEIGHTS[phase], total, counted, walks, rate, picks[0], picks[1], picks[2], picks[3]);
    if (counted < MIN_CYCLES || rate < MIN_RATE) begin
      tb_error($sformatf(
               "ARB_WEIGHT %h: %.3f picks per cycle over %0d cycles, so not every class was waiting",
               WEIGHTS[phase],
               rate,
               counted
               ));
      continue;
    end
    for (int c = 0; c < int'(CLASSES); c++) begin
      share = real'(picks[c]) / real'(total);
      expected = real'(weight[c]) / real'(weight_sum);
      tb_check(share >= expected - SHARE_TOLERANCE && share <= expected + SHARE_TOLERANCE,
               $sformatf(
               "ARB_WEIGHT %h: class %0d has %.3f of the picks, expected %.3f",
               WEIGHTS[phase],
               c,
               share,
               expected
               ));
    end
  end

  stop_busy();
  reg_write(REG_ARB_WEIGHT, 32'h1224);
  quiescent_check();
  memory_check();
endtask
