task automatic test_axi_bready_after_reset();
  localparam int unsigned CHECKED = 16;  // cycles checked after each reset

  // BREADY from the first cycle out of reset
  for (int unsigned round = 0; round < 2; round++) begin
    reset_dut(3 + round);
    for (int unsigned step = 0; step < CHECKED; step++) begin
      @(negedge clk);
      tb_check(axi_bready, $sformatf("BREADY low in cycle %0d after reset", step));
    end
    wait_ready();
  end
endtask
