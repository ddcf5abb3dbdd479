// Issue arbiter of the request front end: class priority, weighted round robin and entry order.
module awl_ingress_pick
  import awl_pkg::*;
#(
    parameter int BASE_WB = 16,
    parameter int BASE_ST = 24,
    parameter int BASE_MT = 32,
    parameter int BASE_IN = 36,
    parameter int ENTRIES = 40
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input logic [ENTRIES-1:0]              i_eligible,
    input logic [ENTRIES-1:0]              i_woken,
    input logic [ENTRIES-1:0]              i_urgent,
    input logic [ENTRIES-1:0]              i_bank_idle,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,      // [i][j] set when j is older than i

    // WEIGHTS
    input logic [WEIGHT_W-1:0] i_weight_rd,
    input logic [WEIGHT_W-1:0] i_weight_wb,
    input logic [WEIGHT_W-1:0] i_weight_st,
    input logic [WEIGHT_W-1:0] i_weight_mt,

    // GRANT
    output logic [ENTRIES-1:0] o_pick,
    output logic               o_pick_valid,
    output logic               o_pick_internal
);

  localparam int SHARED = 4;  // RD, WB, ST and MT share by weight
  localparam int CLASSES = 5;
  localparam int SHARED_W = 2;

  // CLASS MEMBERSHIP
  function automatic int class_index(input int entry);
    if (entry < BASE_WB) return 0;
    if (entry < BASE_ST) return 1;
    if (entry < BASE_MT) return 2;
    if (entry < BASE_IN) return 3;
    return 4;
  endfunction

  function automatic logic [ENTRIES-1:0] members(input int cls);
    logic [ENTRIES-1:0] mask;
    mask = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (class_index(i) == cls) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  logic [CLASSES-1:0][ENTRIES-1:0] class_cand;
  logic [CLASSES-1:0][ENTRIES-1:0] class_tier;
  logic [CLASSES-1:0]              class_has;
  logic [ENTRIES-1:0]              tier_all;
  logic [ENTRIES-1:0]              class_first;
  logic [ENTRIES-1:0]              urgent_set;
  logic [ENTRIES-1:0]              urgent_first;

  // ORDER WITHIN A CLASS
  // Woken entries go ahead of new ones, and within that tier an entry on an idle tag bank goes
  // ahead of one whose bank has a row write waiting.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      logic [ENTRIES-1:0] woken;
      logic [ENTRIES-1:0] tier;
      logic [ENTRIES-1:0] idle;
      class_cand[c] = i_eligible & members(c);
      class_has[c] = |class_cand[c];
      woken = class_cand[c] & i_woken;
      tier = (woken != '0) ? woken : class_cand[c];
      idle = tier & i_bank_idle;
      class_tier[c] = (idle != '0) ? idle : tier;
    end
  end

  always_comb begin
    tier_all = '0;
    for (int c = 0; c < CLASSES; c++) tier_all |= class_tier[c];
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_first
    localparam logic [ENTRIES-1:0] SAME_CLASS = members(class_index(i));
    assign class_first[i]  = tier_all[i] && ((i_older[i] & SAME_CLASS & tier_all) == '0);
    assign urgent_first[i] = urgent_set[i] && ((i_older[i] & urgent_set) == '0);
  end

  // URGENT ENTRIES
  assign urgent_set = i_eligible & i_urgent & ~members(4);

  // WEIGHTED ROUND ROBIN
  logic [SHARED_W-1:0]               current_r;
  logic [SHARED_W-1:0]               current_nxt;
  logic [WEIGHT_W-1:0]               used_r;
  logic [WEIGHT_W-1:0]               used_nxt;
  logic [  SHARED-1:0][WEIGHT_W-1:0] weight;
  logic                              stay;
  logic                              moved;
  logic [SHARED_W-1:0]               next_class;
  logic [SHARED_W-1:0]               grant_class;
  logic                              shared_has;
  logic [  SHARED-1:0]               shared_cand;

  assign weight[0] = (i_weight_rd == '0) ? WEIGHT_W'(1) : i_weight_rd;
  assign weight[1] = (i_weight_wb == '0) ? WEIGHT_W'(1) : i_weight_wb;
  assign weight[2] = (i_weight_st == '0) ? WEIGHT_W'(1) : i_weight_st;
  assign weight[3] = (i_weight_mt == '0) ? WEIGHT_W'(1) : i_weight_mt;

  assign shared_cand = class_has[SHARED-1:0];
  assign shared_has = (shared_cand != '0);
  assign stay = shared_cand[current_r] && (used_r < weight[current_r]);

  // Search the classes after the current one, wrapping back to it last.
  always_comb begin
    next_class = current_r;
    moved = 1'b0;
    for (int k = 1; k <= SHARED; k++) begin
      logic [SHARED_W-1:0] candidate;
      candidate = current_r + SHARED_W'(k);
      if (!moved && shared_cand[candidate]) begin
        next_class = candidate;
        moved = 1'b1;
      end
    end
  end

  assign grant_class = stay ? current_r : next_class;

  // GRANT
  always_comb begin
    o_pick = '0;
    o_pick_internal = 1'b0;
    current_nxt = current_r;
    used_nxt = used_r;
    if (class_has[4]) begin
      o_pick = class_first & members(4);
      o_pick_internal = 1'b1;
    end else if (urgent_set != '0) begin
      o_pick = urgent_first;
    end else if (shared_has) begin
      o_pick = class_first & class_cand[grant_class];
      current_nxt = grant_class;
      used_nxt = stay ? used_r + 1'b1 : WEIGHT_W'(1);
    end
  end

  assign o_pick_valid = (o_pick != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
      used_r <= '0;
    end else begin
      current_r <= current_nxt;
      used_r <= used_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_pick_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_pick
    );
  endproperty
  assert property (p_pick_one_hot)
  else $error("awl_ingress_pick: more than one entry picked");

  property p_pick_eligible;
    @(posedge i_clk) disable iff (!i_rst_n) (o_pick & ~i_eligible) == '0;
  endproperty
  assert property (p_pick_eligible)
  else $error("awl_ingress_pick: ineligible entry picked");

  property p_pick_when_any;
    @(posedge i_clk) disable iff (!i_rst_n) (i_eligible != '0) |-> o_pick_valid;
  endproperty
  assert property (p_pick_when_any)
  else $error("awl_ingress_pick: eligible entries left without a grant");
`endif

endmodule
