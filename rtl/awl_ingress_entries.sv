// The header entries of every class, their age order and their line and set holds.
module awl_ingress_entries
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int RD_CREDITS = 16,
    parameter int WB_CREDITS = 8,
    parameter int ST_CREDITS = 8,
    parameter int SHADOW = 3,
    localparam int ENTRIES = RD_CREDITS + WB_CREDITS + ST_CREDITS + MT_DEPTH + IN_DEPTH,
    localparam int REQUESTS = RD_CREDITS + WB_CREDITS + ST_CREDITS,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ACCEPT
    input  logic     [ ENTRIES-1:0] i_acc_core,
    input  logic     [ ENTRIES-1:0] i_acc_stash,
    input  logic     [ ENTRIES-1:0] i_acc_mt,
    input  logic     [ ENTRIES-1:0] i_acc_in,
    input  logic                    i_core_err,
    input  logic                    i_core_misroute,
    input  logic                    i_core_pred_valid,
    input  logic     [ ENTRY_W-1:0] i_core_pred,
    input  logic     [  SHADOW-1:0] i_core_shadow,
    input  pipe_op_t                i_core_op,
    input  logic     [  LINE_W-1:0] i_core_line,
    input  logic                    i_stash_legal,
    input  logic                    i_stash_err,
    input  logic                    i_stash_misroute,
    input  logic                    i_stash_pred_valid,
    input  logic     [ ENTRY_W-1:0] i_stash_pred,
    input  logic     [  SHADOW-1:0] i_stash_shadow,
    input  pipe_op_t                i_stash_op,
    input  logic     [  LINE_W-1:0] i_stash_line,
    input  pipe_op_t                i_mt_op,
    input  logic                    i_in_pred_valid,
    input  logic     [ ENTRY_W-1:0] i_in_pred,
    input  logic     [  SHADOW-1:0] i_in_shadow,
    input  pipe_op_t                i_in_op,
    input  logic     [ ENTRIES-1:0] i_tail_taken,
    input  logic     [ ENTRIES-1:0] i_data_done,
    output logic     [REQUESTS-1:0] o_port_same,

    // ISSUE
    input logic [   ENTRIES-1:0] i_pick,
    input logic                  i_pick_internal,
    input logic                  i_issue_pending,
    input logic                  i_issue_mt,
    input logic [    LINE_W-1:0] i_issue_line,
    input logic                  i_issue_cancel,
    input logic                  i_p1_valid,
    input logic [ TAG_BANKS-1:0] i_tag_bank_busy,
    input logic [ TAG_BANKS-1:0] i_tag_bank_stall,
    input logic [DATA_BANKS-1:0] i_bank_room,

    // COMMIT, EVENTS AND ANSWERS
    input commit_t               i_commit,
    input logic                  i_evt_trk_close,
    input logic                  i_evt_wb_free,
    input logic                  i_slot_release,
    input cls_e                  i_slot_release_cls,
    input logic    [ SLOT_W-1:0] i_slot_release_slot,
    input logic    [ENTRIES-1:0] i_ans_load,
    input logic    [ENTRIES-1:0] i_ans_ack,
    input logic    [ENTRIES-1:0] i_log_load,

    // STATE
    output pipe_op_t o_op[ENTRIES],
    output status_e o_status[ENTRIES],
    output logic [ENTRIES-1:0] o_eligible,
    output logic [ENTRIES-1:0] o_bank_idle,
    output logic [ENTRIES-1:0] o_free,
    output logic [ENTRIES-1:0] o_open,
    output logic [ENTRIES-1:0] o_tail,
    output logic [ENTRIES-1:0] o_woken,
    output logic [ENTRIES-1:0] o_urgent,
    output logic [ENTRIES-1:0] o_resv_trk,
    output logic [ENTRIES-1:0] o_resv_wb,
    output logic [ENTRIES-1:0] o_line_wait,
    output logic [ENTRIES-1:0] o_set_wait,
    output logic [ENTRIES-1:0] o_held,
    output logic [ENTRIES-1:0] o_ans_owed,
    output logic [ENTRIES-1:0] o_log_owed,
    output logic [ENTRIES-1:0] o_pick_state,
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older,  // [i][j] set when j was accepted before i
    output logic [ENTRIES-1:0] o_commit_ret,
    output logic [ENTRIES-1:0] o_commit_done
);

  localparam int BASE_RD = 0;
  localparam int BASE_WB = BASE_RD + RD_CREDITS;
  localparam int BASE_ST = BASE_WB + WB_CREDITS;
  localparam int BASE_MT = BASE_ST + ST_CREDITS;
  localparam int BASE_IN = BASE_MT + MT_DEPTH;
  localparam int WAIT_W = 8;
  localparam int URGENT_AFTER = 1 << (WAIT_W - 1);
  localparam int STARVE_BOUND = URGENT_AFTER + BASE_IN - 1;

  // ENTRY NUMBERING
  function automatic cls_e entry_cls(input int index);
    if (index < BASE_WB) return CLS_RD;
    if (index < BASE_ST) return CLS_WB;
    if (index < BASE_MT) return CLS_ST;
    if (index < BASE_IN) return CLS_MT;
    return CLS_IN;
  endfunction

  function automatic int class_base(input cls_e cls);
    unique case (cls)
      CLS_RD:  return BASE_RD;
      CLS_WB:  return BASE_WB;
      CLS_ST:  return BASE_ST;
      CLS_MT:  return BASE_MT;
      default: return BASE_IN;
    endcase
  endfunction

  function automatic logic [SLOT_W-1:0] entry_slot(input int index);
    return SLOT_W'(index - class_base(entry_cls(index)));
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_index(input cls_e cls,
                                                     input logic [SLOT_W-1:0] slot);
    return ENTRY_W'(class_base(cls) + int'(slot));
  endfunction

  logic [ENTRIES-1:0] accept;
  logic [ENTRIES-1:0] may_alloc;
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] release_vec;
  logic [ENTRIES-1:0] pipe;
  logic [ENTRIES-1:0] data_wait;
  logic [ENTRIES-1:0] release_wait;
  logic [ENTRY_W-1:0] commit_idx;
  logic [ENTRY_W-1:0] release_idx;

  assign accept = i_acc_core | i_acc_stash | i_acc_mt | i_acc_in;
  assign o_held = held;

  // LINE AND SET ORDER
  logic [REQUESTS-1:0][  LINE_W-1:0] request_line;
  logic [REQUESTS-1:0][REQUESTS-1:0] request_older;
  logic [REQUESTS-1:0]               request_held;

  for (genvar i = 0; i < REQUESTS; i++) begin : g_request
    assign request_line[i]  = o_op[i].line;
    assign request_older[i] = o_older[i][REQUESTS-1:0];
  end

  awl_ingress_order #(
      .SETS   (SETS),
      .BASE_ST(BASE_ST),
      .ENTRIES(REQUESTS)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_accept    (accept[REQUESTS-1:0]),
      .i_core_line (i_core_line),
      .i_stash_line(i_stash_line),
      .i_entry_line(request_line),
      .o_port_same (o_port_same),
      .i_older     (request_older),
      .i_line_wait (o_line_wait[REQUESTS-1:0]),
      .i_set_wait  (o_set_wait[REQUESTS-1:0]),
      .i_may_alloc (may_alloc[REQUESTS-1:0]),
      .o_held      (request_held)
  );

  // Maintenance and internal ops are never held. A failed fill closes its tracker only when its
  // internal op commits, and requests of its line may be waiting for that close.
  assign held = {{(ENTRIES - REQUESTS) {1'b0}}, request_held};

  // Maintenance and internal entries never take part in the set rule.
  logic unused_may_alloc;
  assign unused_may_alloc = ^may_alloc[ENTRIES-1:REQUESTS];

  // COMMIT AND RELEASE
  logic commit_wake_trk;
  logic commit_wake_wb;
  logic commit_release;

  assign commit_idx = entry_index(i_commit.op.cls, i_commit.op.slot);
  assign o_commit_ret = (i_commit.valid && i_commit.ret) ? (ENTRIES'(1) << commit_idx) : '0;
  assign o_commit_done = (i_commit.valid && !i_commit.ret) ? (ENTRIES'(1) << commit_idx) : '0;
  assign commit_wake_trk = (i_commit.reason == RET_SET_FULL) ||
                           (i_commit.reason == RET_TRK_FULL) ||
                           (i_commit.reason == RET_LINE_BUSY);
  assign commit_wake_wb = (i_commit.reason == RET_WB_FULL) || (i_commit.reason == RET_LINE_BUSY);
  assign commit_release = i_commit.bank_wr_full || i_commit.bank_wr_part ||
                          i_commit.store_from_slot;

  assign release_idx = entry_index(i_slot_release_cls, i_slot_release_slot);
  assign release_vec = i_slot_release ? (ENTRIES'(1) << release_idx) : '0;

  // ENTRIES
  logic commit_any;

  assign commit_any = (o_commit_done != '0);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    localparam cls_e ECLS = entry_cls(i);

    logic                   acc;
    logic                   acc_err;
    logic                   acc_log;
    logic                   acc_data;
    logic                   acc_pred_valid;
    logic     [ENTRY_W-1:0] acc_pred;
    logic     [ SHADOW-1:0] acc_shadow;
    pipe_op_t               acc_op;

    // ACCEPT SOURCE
    if (ECLS == CLS_RD || ECLS == CLS_WB) begin : g_core
      assign acc = i_acc_core[i];
      assign acc_err = i_core_err;
      assign acc_log = i_core_misroute;
      assign acc_data = (ECLS == CLS_WB);
      assign acc_pred_valid = i_core_pred_valid;
      assign acc_pred = i_core_pred;
      assign acc_shadow = i_core_shadow;
      assign acc_op = i_core_op;
    end else if (ECLS == CLS_ST) begin : g_stash
      assign acc = i_acc_stash[i];
      assign acc_err = i_stash_err;
      assign acc_log = i_stash_misroute;
      assign acc_data = i_stash_legal;
      assign acc_pred_valid = i_stash_pred_valid;
      assign acc_pred = i_stash_pred;
      assign acc_shadow = i_stash_shadow;
      assign acc_op = i_stash_op;
    end else if (ECLS == CLS_MT) begin : g_maint
      assign acc = i_acc_mt[i];
      assign acc_err = 1'b0;
      assign acc_log = 1'b0;
      assign acc_data = 1'b0;
      assign acc_pred_valid = 1'b0;
      assign acc_pred = '0;
      assign acc_shadow = '0;
      assign acc_op = i_mt_op;
    end else begin : g_internal
      assign acc = i_acc_in[i];
      assign acc_err = 1'b0;
      assign acc_log = 1'b0;
      assign acc_data = 1'b0;
      assign acc_pred_valid = i_in_pred_valid;
      assign acc_pred = i_in_pred;
      assign acc_shadow = i_in_shadow;
      assign acc_op = i_in_op;
    end

    awl_ingress_entry #(
        .SETS        (SETS),
        .CLS         (ECLS),
        .SLOT        (entry_slot(i)),
        .ENTRY_W     (ENTRY_W),
        .SHADOW      (SHADOW),
        .WAIT_W      (WAIT_W),
        .STARVE_BOUND(STARVE_BOUND)
    ) u_entry (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_accept         (acc),
        .i_acc_err        (acc_err),
        .i_acc_log        (acc_log),
        .i_acc_data       (acc_data),
        .i_acc_pred_valid (acc_pred_valid),
        .i_acc_pred       (acc_pred),
        .i_acc_shadow     (acc_shadow),
        .i_acc_op         (acc_op),
        .i_tail_taken     (i_tail_taken[i]),
        .i_data_done      (i_data_done[i]),
        .i_pick           (i_pick[i]),
        .i_pick_internal  (i_pick_internal),
        .i_issue_valid    (i_issue_pending),
        .i_issue_mt       (i_issue_mt),
        .i_issue_line     (i_issue_line),
        .i_issue_cancel   (i_issue_cancel),
        .i_p1_valid       (i_p1_valid),
        .i_tag_bank_busy  (i_tag_bank_busy),
        .i_tag_bank_stall (i_tag_bank_stall),
        .i_bank_room      (i_bank_room),
        .i_held           (held[i]),
        .i_commit_ret     (o_commit_ret[i]),
        .i_commit_done    (o_commit_done[i]),
        .i_commit_any     (commit_any),
        .i_commit_idx     (commit_idx),
        .i_commit_reason  (i_commit.reason),
        .i_commit_status  (i_commit.status),
        .i_commit_complete(i_commit.complete),
        .i_commit_release (commit_release),
        .i_wake_trk       (commit_wake_trk),
        .i_wake_wb        (commit_wake_wb),
        .i_evt_trk_close  (i_evt_trk_close),
        .i_evt_wb_free    (i_evt_wb_free),
        .i_release        (release_vec[i]),
        .i_ans_load       (i_ans_load[i]),
        .i_ans_ack        (i_ans_ack[i]),
        .i_log_load       (i_log_load[i]),
        .o_op             (o_op[i]),
        .o_status         (o_status[i]),
        .o_eligible       (o_eligible[i]),
        .o_bank_idle      (o_bank_idle[i]),
        .o_free           (o_free[i]),
        .o_open           (o_open[i]),
        .o_tail           (o_tail[i]),
        .o_woken          (o_woken[i]),
        .o_urgent         (o_urgent[i]),
        .o_resv_trk       (o_resv_trk[i]),
        .o_resv_wb        (o_resv_wb[i]),
        .o_line_wait      (o_line_wait[i]),
        .o_set_wait       (o_set_wait[i]),
        .o_may_alloc      (may_alloc[i]),
        .o_ans_owed       (o_ans_owed[i]),
        .o_log_owed       (o_log_owed[i]),
        .o_in_pipe        (pipe[i]),
        .o_in_issue       (o_pick_state[i]),
        .o_data_wait      (data_wait[i]),
        .o_release_wait   (release_wait[i])
    );
  end

  // ACCEPT ORDER
  for (genvar i = 0; i < ENTRIES; i++) begin : g_age_row
    assign o_older[i][i] = 1'b0;
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_age_col
      logic before_r;  // entry i accepted before entry j

      // Two entries accepted together come from different ports, and the lower index counts as
      // older.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          before_r <= 1'b0;
        end else if (accept[i] || accept[j]) begin
          before_r <= accept[j];
        end
      end

      assign o_older[j][i] = before_r;
      assign o_older[i][j] = !before_r;
    end
  end

  // Most commit fields have no use here.
  logic unused_commit;
  assign unused_commit = ^i_commit;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_commit_in_pipe;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit.valid |-> pipe[commit_idx];
  endproperty
  assert property (p_commit_in_pipe)
  else $error("awl_ingress_entries: commit for an entry that has no op in the pipeline");

  property p_release_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_slot_release |-> release_wait[release_idx];
  endproperty
  assert property (p_release_expected)
  else $error("awl_ingress_entries: slot release for an entry that holds no data");

  property p_data_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_data_done & ~data_wait) == '0;
  endproperty
  assert property (p_data_expected)
  else $error("awl_ingress_entries: write data for an entry that is not waiting");
`endif

endmodule
