// Start of the synthesized slice from an unknown state, with idle ports.
`timescale 1ns / 1ps

module awl_netlist_xcheck;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;  // past the 256-set tag walk and the credit returns
  localparam int CONTROLS = 19;

  logic                 clk;
  logic                 rst_n;
  wire   [CONTROLS-1:0] control;
  string                control_name [CONTROLS];
  int                   unknown_count[CONTROLS];
  int                   cycle;
  int                   errors;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.0 clk = ~clk;
  end

  // SLICE
  // Every input is idle and known, every ready input is high and all flops start unknown.
  awl_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slice_id   ('0),
      .i_creq_valid (1'b0),
      .o_creq_ready (control[0]),
      .i_creq_addr  ('0),
      .i_creq_opcode('0),
      .i_creq_pid   ('0),
      .i_creq_src   ('0),
      .i_creq_tag   ('0),
      .i_cwd_valid  (1'b0),
      .o_cwd_ready  (control[1]),
      .i_cwd_data   ('0),
      .i_cwd_be     ('0),
      .i_cwd_last   (1'b0),
      .o_crsp_valid (control[2]),
      .i_crsp_ready (1'b1),
      .o_crsp_data  (),
      .o_crsp_src   (),
      .o_crsp_tag   (),
      .o_crsp_status(),
      .o_crsp_last  (),
      .o_ccmp_valid (control[3]),
      .i_ccmp_ready (1'b1),
      .o_ccmp_src   (),
      .o_ccmp_tag   (),
      .o_ccmp_status(),
      .o_crd_rd     (control[4]),
      .o_crd_wb     (control[5]),
      .o_crd_st     (control[6]),
      .i_sreq_valid (1'b0),
      .o_sreq_ready (control[7]),
      .i_sreq_addr  ('0),
      .i_sreq_opcode('0),
      .i_sreq_pid   ('0),
      .i_sreq_src   ('0),
      .i_sreq_tag   ('0),
      .i_sreq_hint  (1'b0),
      .i_sreq_core  ('0),
      .i_swd_valid  (1'b0),
      .o_swd_ready  (control[8]),
      .i_swd_data   ('0),
      .i_swd_be     ('0),
      .i_swd_last   (1'b0),
      .o_scmp_valid (control[9]),
      .i_scmp_ready (1'b1),
      .o_scmp_src   (),
      .o_scmp_tag   (),
      .o_scmp_status(),
      .o_hint_valid (control[10]),
      .i_hint_ready (1'b1),
      .o_hint_core  (),
      .o_hint_line  (),
      .o_axi_awid   (),
      .o_axi_awaddr (),
      .o_axi_awlen  (),
      .o_axi_awsize (),
      .o_axi_awburst(),
      .o_axi_awlock (),
      .o_axi_awcache(),
      .o_axi_awprot (),
      .o_axi_awqos  (),
      .o_axi_awvalid(control[11]),
      .i_axi_awready(1'b1),
      .o_axi_wdata  (),
      .o_axi_wstrb  (),
      .o_axi_wlast  (),
      .o_axi_wvalid (control[12]),
      .i_axi_wready (1'b1),
      .i_axi_bid    ('0),
      .i_axi_bresp  ('0),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (control[13]),
      .o_axi_arid   (),
      .o_axi_araddr (),
      .o_axi_arlen  (),
      .o_axi_arsize (),
      .o_axi_arburst(),
      .o_axi_arlock (),
      .o_axi_arcache(),
      .o_axi_arprot (),
      .o_axi_arqos  (),
      .o_axi_arvalid(control[14]),
      .i_axi_arready(1'b1),
      .i_axi_rid    ('0),
      .i_axi_rdata  ('0),
      .i_axi_rresp  ('0),
      .i_axi_rlast  (1'b0),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (control[15]),
      .i_apb_psel   (1'b0),
      .i_apb_penable(1'b0),
      .i_apb_pwrite (1'b0),
      .i_apb_paddr  ('0),
      .i_apb_pwdata ('0),
      .i_apb_pstrb  ('0),
      .i_apb_pprot  ('0),
      .o_apb_prdata (),
      .o_apb_pready (control[16]),
      .o_apb_pslverr(control[17]),
      .o_irq        (control[18])
  );

  initial begin
    control_name = '{
        "o_creq_ready",
        "o_cwd_ready",
        "o_crsp_valid",
        "o_ccmp_valid",
        "o_crd_rd",
        "o_crd_wb",
        "o_crd_st",
        "o_sreq_ready",
        "o_swd_ready",
        "o_scmp_valid",
        "o_hint_valid",
        "o_axi_awvalid",
        "o_axi_wvalid",
        "o_axi_bready",
        "o_axi_arvalid",
        "o_axi_rready",
        "o_apb_pready",
        "o_apb_pslverr",
        "o_irq"
    };
  end

  // RESET, THEN THE CHECK
  // Outputs are sampled on the falling edge, half a cycle after the flops behind them update.
  initial begin
    rst_n  = 1'b0;
    errors = 0;
    for (int i = 0; i < CONTROLS; i++) unknown_count[i] = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < CONTROLS; i++) begin
        if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
          if (unknown_count[i] == 0) begin
            $display("XCHECK %s is %b in cycle %0d after reset", control_name[i], control[i],
                     cycle);
          end
          unknown_count[i]++;
          errors++;
        end
      end
    end

    for (int i = 0; i < CONTROLS; i++) begin
      if (unknown_count[i] > 0) begin
        $display("XCHECK %s unknown in %0d of %0d cycles", control_name[i], unknown_count[i],
                 CHECK_CYCLES);
      end
    end
    if (errors == 0)
      $display("XCHECK PASSED %0d outputs known for %0d cycles", CONTROLS, CHECK_CYCLES);
    else $display("XCHECK FAILED %0d unknown samples", errors);
    $finish;
  end

endmodule
