// APB4 master with blocking read and write tasks and back-to-back transfers.
module awl_apb_bfm
  import awl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  int unsigned error_count;
  string first_error = "";
  longint unsigned access_count;
  int unsigned wait_limit = 16;  // access cycles out of reset before a missing PREADY is an error
  logic access_in_reset;  // access phase on in the previous cycle, with i_rst_n low

  function automatic void note_error(input string msg);
    error_count++;
    if (error_count == 1) first_error = $sformatf("apb: %s", msg);
    $display("ERROR apb at %0t: %s", $time, msg);
  endfunction

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // TRANSFER

  // Pins change one time unit after a rising edge, never on it, so they cannot race the slice's
  // sampling. Nonblocking assignments are avoided here because Verilator loses the order of two of
  // them to one signal in one time step when the task runs inside a loop. A transfer ends one time
  // unit after the edge that completes it, so a following call still starts its setup phase in the
  // next cycle.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int unsigned waited;
    #1;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : '0;
    o_pstrb = write ? strb : 4'b0000;
    o_pprot = 3'b000;
    @(posedge i_clk);
    #1;
    o_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (i_rst_n) waited++;
      if (waited == wait_limit) note_error($sformatf("no PREADY for address %h", addr));
    end while (!i_pready && waited < wait_limit);
    rdata  = i_prdata;
    slverr = i_pslverr;
    access_count++;
    #1;
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit exp_err = 1'b0, input logic [3:0] strb = 4'b1111);
    logic [APB_DATA_W-1:0] unused_rdata;
    logic slverr;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
    if (slverr !== exp_err)
      note_error($sformatf("write %h to %h: PSLVERR %b, expected %b", data, addr, slverr, exp_err));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit exp_err = 1'b0);
    logic slverr;
    transfer(1'b0, addr, '0, 4'b0000, data, slverr);
    if (slverr !== exp_err)
      note_error($sformatf("read of %h: PSLVERR %b, expected %b", addr, slverr, exp_err));
  endtask

  // Reads a register and compares the bits under the mask.
  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] exp,
                            input logic [APB_DATA_W-1:0] mask = '1, input string name = "");
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) !== (exp & mask))
      note_error($sformatf(
                 "%s at %h reads %h, expected %h under mask %h", name, addr, data, exp, mask));
  endtask

  // An access phase that is on during a reset gets exactly one wait state after it.
  always_ff @(posedge i_clk) access_in_reset <= !i_rst_n && o_psel && o_penable;

  // ASSERTIONS
  a_no_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_psel && o_penable && !access_in_reset |-> i_pready)
  else note_error($sformatf("wait state on address %h", o_paddr));

  a_wait_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_psel && o_penable && access_in_reset |-> !i_pready)
  else note_error($sformatf("no wait state after reset on address %h", o_paddr));

endmodule
