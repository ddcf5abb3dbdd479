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
    input logic [ENTRIES-1:0] i_eligible,
    input logic [ENTRIES-1:0] i_woken,
    input logic [ENTRIES-1:0] i_urgent,
    input logic [ENTRIES-1:0] i_bank_idle,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,  // [i][j] set when j is older than i
    input pipe_op_t i_op[ENTRIES],

    // WEIGHTS
    input logic [WEIGHT_W-1:0] i_weight_rd,
    input logic [WEIGHT_W-1:0] i_weight_wb,
    input logic [WEIGHT_W-1:0] i_weight_st,
    input logic [WEIGHT_W-1:0] i_weight_mt,

    // GRANT
    output logic     [ENTRIES-1:0] o_pick,
    output logic                   o_pick_valid,
    output logic                   o_pick_internal,
    output pipe_op_t               o_pick_op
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
  logic [CLASSES-1:0]              class_has;
  logic [ENTRIES-1:0][ENTRIES-1:0] ahead;  // [i][j] set when j goes before i in their class
  logic [ENTRIES-1:0]              class_first;
  logic [ENTRIES-1:0]              urgent_set;
  logic [ENTRIES-1:0]              urgent_first;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      class_cand[c] = i_eligible & members(c);
      class_has[c]  = |class_cand[c];
    end
  end

  // ORDER WITHIN A CLASS
  // Woken entries go ahead of new ones, then entries whose tag bank is idle, then older ones. The
  // order of two entries does not depend on which others are eligible, so it is found for every
  // pair beside the eligibility, and the first entry of a class takes a single reduction.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_ahead_row
    for (genvar j = 0; j < ENTRIES; j++) begin : g_ahead_col
      if ((i != j) && (class_index(i) == class_index(j))) begin : g_pair
        assign ahead[i][j] = (i_woken[j] != i_woken[i]) ? i_woken[j] :
            (i_bank_idle[j] != i_bank_idle[i]) ? i_bank_idle[j] : i_older[i][j];
      end else begin : g_none
        assign ahead[i][j] = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_first
    assign class_first[i]  = i_eligible[i] && ((ahead[i] & i_eligible) == '0);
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

  // PICKED OPERATION
  // The op of the first entry of every class and of the oldest urgent entry is selected while the
  // grant is still being decided, and the grant then only chooses among those.
  logic [         CLASSES-1:0][$bits(pipe_op_t)-1:0] class_op;
  logic [$bits(pipe_op_t)-1:0]                       urgent_op;

  always_comb begin
    class_op  = '0;
    urgent_op = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (class_first[i]) class_op[class_index(i)] |= i_op[i];
      if (urgent_first[i]) urgent_op |= i_op[i];
    end
  end

  always_comb begin
    if (class_has[4]) begin
      o_pick_op = pipe_op_t'(class_op[4]);
    end else if (urgent_set != '0) begin
      o_pick_op = pipe_op_t'(urgent_op);
    end else begin
      o_pick_op = pipe_op_t'(class_op[grant_class]);
    end
  end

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

  logic [$bits(pipe_op_t)-1:0] check_pick_op;

  always_comb begin
    check_pick_op = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (o_pick[i]) check_pick_op |= i_op[i];
    end
  end

  // The first entry of each class, found tier by tier
  logic [ENTRIES-1:0] check_tier;
  logic [ENTRIES-1:0] check_first;

  always_comb begin
    check_tier = '0;
    for (int c = 0; c < CLASSES; c++) begin
      logic [ENTRIES-1:0] tier;
      logic [ENTRIES-1:0] idle;
      tier = ((class_cand[c] & i_woken) != '0) ? (class_cand[c] & i_woken) : class_cand[c];
      idle = tier & i_bank_idle;
      check_tier |= (idle != '0) ? idle : tier;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      check_first[i] = check_tier[i] && ((i_older[i] & members(class_index(i)) & check_tier) == '0);
    end
  end

  property p_class_first;
    @(posedge i_clk) disable iff (!i_rst_n) class_first == check_first;
  endproperty
  assert property (p_class_first)
  else $error("awl_ingress_pick: first entry of a class out of tier or age order");

  property p_pick_op;
    @(posedge i_clk) disable iff (!i_rst_n) o_pick_op == pipe_op_t'(check_pick_op);
  endproperty
  assert property (p_pick_op)
  else $error("awl_ingress_pick: picked op is not the op of the picked entry");
`endif

endmodule
