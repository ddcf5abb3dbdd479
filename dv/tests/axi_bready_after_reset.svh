// BREADY around reset: low in the first cycle after reset and high in every later cycle checked.
task automatic test_axi_bready_after_reset();
  localparam int unsigned CHECKED = 16;  // cycles checked after each reset

  for (int unsigned round = 0; round < 2; round++) begin
    reset_dut(3 + round);
    for (int unsigned step = 1; step <= CHECKED; step++) begin
      @(negedge clk);
      if (step == 1) tb_check(!axi_bready, "BREADY high in the first cycle after reset");
      else tb_check(axi_bready, $sformatf("BREADY low in cycle %0d after reset", step));
    end
    wait_ready();
  end
endtask
