// Credits owed to the requesters of the RD, WB and ST classes, one returned per class and cycle.
module awl_ingress_credit
  import awl_pkg::*;
#(
    parameter int ENTRIES = 40,
    parameter int RD_CREDITS = 16,
    parameter int WB_CREDITS = 8,
    parameter int ST_CREDITS = 8,
    parameter logic [ENTRIES-1:0] MASK_RD = '0,
    parameter logic [ENTRIES-1:0] MASK_WB = '0,
    parameter logic [ENTRIES-1:0] MASK_ST = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // ENTRIES
    input logic [ENTRIES-1:0] i_free,

    // CREDIT RETURNS
    output logic o_crd_rd,
    output logic o_crd_wb,
    output logic o_crd_st
);

  localparam int CREDIT_W = SLOT_W + 1;
  localparam int CREDIT_CLASSES = 3;

  function automatic logic [CREDIT_W-1:0] count_ones(input logic [ENTRIES-1:0] vector);
    logic [CREDIT_W-1:0] count;
    count = '0;
    for (int i = 0; i < ENTRIES; i++) count += CREDIT_W'(vector[i]);
    return count;
  endfunction

  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] owed_r;
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] owed_nxt;
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] freed;
  logic [CREDIT_CLASSES-1:0]               return_now;
  logic [CREDIT_CLASSES-1:0]               crd_r;
  logic [       ENTRIES-1:0]               free_r;  // free vector of the previous cycle
  logic [       ENTRIES-1:0]               became_free;

  // A free is counted in the first cycle that the entry is free, from the free vector and its
  // registered copy, and not from the next state of the entry. That state depends on port inputs
  // of the same cycle, and their decode, the population count and the add did not fit in one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= i_free;
    end
  end

  assign became_free = i_free & ~free_r;
  assign freed[0] = count_ones(became_free & MASK_RD);
  assign freed[1] = count_ones(became_free & MASK_WB);
  assign freed[2] = count_ones(became_free & MASK_ST);

  always_comb begin
    for (int c = 0; c < CREDIT_CLASSES; c++) begin
      return_now[c] = i_run && (owed_r[c] != '0);
      owed_nxt[c]   = owed_r[c] + freed[c] - CREDIT_W'(return_now[c]);
    end
  end

  // The initial credits are owed from reset and leave once the tag walk has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r[0] <= CREDIT_W'(RD_CREDITS);
      owed_r[1] <= CREDIT_W'(WB_CREDITS);
      owed_r[2] <= CREDIT_W'(ST_CREDITS);
      crd_r <= '0;
    end else begin
      owed_r <= owed_nxt;
      crd_r  <= return_now;
    end
  end

  assign o_crd_rd = crd_r[0];
  assign o_crd_wb = crd_r[1];
  assign o_crd_st = crd_r[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] in_use;

  // A free counted late stays in the sum until it is owed.
  assign in_use[0] = count_ones((~i_free | became_free) & MASK_RD);
  assign in_use[1] = count_ones((~i_free | became_free) & MASK_WB);
  assign in_use[2] = count_ones((~i_free | became_free) & MASK_ST);

  property p_rd_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[0] + in_use[0]) <= CREDIT_W'(RD_CREDITS);
  endproperty
  assert property (p_rd_credits)
  else $error("awl_ingress_credit: RD credits overflow");

  property p_wb_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[1] + in_use[1]) <= CREDIT_W'(WB_CREDITS);
  endproperty
  assert property (p_wb_credits)
  else $error("awl_ingress_credit: WB credits overflow");

  property p_st_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[2] + in_use[2]) <= CREDIT_W'(ST_CREDITS);
  endproperty
  assert property (p_st_credits)
  else $error("awl_ingress_credit: ST credits overflow");

  property p_no_credit_before_run;
    @(posedge i_clk) disable iff (!i_rst_n) (crd_r != '0) |-> $past(
        i_run
    );
  endproperty
  assert property (p_no_credit_before_run)
  else $error("awl_ingress_credit: credit returned before initialization ended");
`endif

endmodule
