// One request buffer entry: its header, its state from accept to free, and its issue eligibility.
module awl_ingress_entry
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter cls_e CLS = CLS_RD,
    parameter logic [SLOT_W-1:0] SLOT = '0,
    parameter int ENTRY_W = 6,
    parameter int SHADOW = 3,
    parameter int WAIT_W = 8,
    parameter int STARVE_BOUND = 163
) (
    input logic i_clk,
    input logic i_rst_n,

    // ACCEPT
    input logic                   i_accept,
    input logic                   i_acc_err,
    input logic                   i_acc_log,
    input logic                   i_acc_data,
    input logic                   i_acc_pred_valid,
    input logic     [ENTRY_W-1:0] i_acc_pred,
    input logic     [ SHADOW-1:0] i_acc_shadow,
    input pipe_op_t               i_acc_op,
    input logic                   i_tail_taken,
    input logic                   i_data_done,

    // ISSUE
    input logic                  i_pick,
    input logic                  i_pick_internal,
    input logic                  i_issue_valid,
    input logic                  i_issue_mt,
    input logic [    LINE_W-1:0] i_issue_line,
    input logic                  i_issue_cancel,
    input logic                  i_p1_valid,
    input logic [ TAG_BANKS-1:0] i_tag_bank_busy,
    input logic [ TAG_BANKS-1:0] i_tag_bank_stall,
    input logic [DATA_BANKS-1:0] i_bank_room,
    input logic                  i_held,

    // COMMIT AND EVENTS
    input logic                  i_commit_ret,
    input logic                  i_commit_done,
    input logic                  i_commit_any,
    input logic    [ENTRY_W-1:0] i_commit_idx,
    input ret_e                  i_commit_reason,
    input status_e               i_commit_status,
    input logic                  i_commit_complete,
    input logic                  i_commit_release,
    input logic                  i_wake_trk,
    input logic                  i_wake_wb,
    input logic                  i_evt_trk_close,
    input logic                  i_evt_wb_free,
    input logic                  i_release,
    input logic                  i_ans_load,
    input logic                  i_ans_ack,
    input logic                  i_log_load,

    // STATE
    output pipe_op_t o_op,
    output status_e  o_status,
    output logic     o_eligible,
    output logic     o_bank_idle,
    output logic     o_free,
    output logic     o_open,
    output logic     o_tail,
    output logic     o_woken,
    output logic     o_urgent,
    output logic     o_resv_trk,
    output logic     o_resv_wb,
    output logic     o_line_wait,
    output logic     o_set_wait,
    output logic     o_may_alloc,
    output logic     o_ans_owed,
    output logic     o_log_owed,
    output logic     o_in_pipe,
    output logic     o_in_issue,
    output logic     o_data_wait,
    output logic     o_release_wait
);

  localparam int SET_W = $clog2(SETS);
  localparam bit WRITE = (CLS == CLS_WB) || (CLS == CLS_ST);
  localparam bit ORDERED = (CLS != CLS_MT);
  localparam bit REQUEST = (CLS == CLS_RD) || WRITE;

  typedef enum logic [2:0] {
    E_FREE  = 3'd0,
    E_DATA  = 3'd1,  // write waiting for its data beats
    E_READY = 3'd2,
    E_PICK  = 3'd3,  // in the issue register
    E_PIPE  = 3'd4,
    E_SLEEP = 3'd5,
    E_FIN   = 3'd6   // committed or refused, answer or slot release outstanding
  } entry_state_e;

  entry_state_e                   state_r;
  entry_state_e                   state_nxt;
  pipe_op_t                       op_r;
  pipe_op_t                       op_out;
  status_e                        status_r;
  status_e                        status_nxt;
  logic                           retried_r;
  logic                           retried_nxt;
  logic                           err_r;
  logic                           err_nxt;
  logic                           wake_trk_r;
  logic                           wake_trk_nxt;
  logic                           wake_wb_r;
  logic                           wake_wb_nxt;
  logic                           seen_trk_r;
  logic                           seen_trk_nxt;
  logic                           seen_wb_r;
  logic                           seen_wb_nxt;
  logic                           resv_trk_r;
  logic                           resv_trk_nxt;
  logic                           resv_wb_r;
  logic                           resv_wb_nxt;
  logic                           line_wait_r;  // returned for its line, not yet reissued
  logic                           line_wait_nxt;
  logic                           set_wait_r;  // returned for a full set, not yet reissued
  logic                           set_wait_nxt;
  logic                           tail_r;
  logic                           tail_nxt;
  logic                           pred_valid_r;
  logic                           pred_valid_nxt;
  logic         [    ENTRY_W-1:0] pred_r;
  logic         [    ENTRY_W-1:0] pred_nxt;
  logic                           ans_owed_r;
  logic                           ans_owed_nxt;
  logic                           ans_sent_r;
  logic                           ans_sent_nxt;
  logic                           rel_wait_r;
  logic                           rel_wait_nxt;
  logic                           log_owed_r;
  logic                           log_owed_nxt;
  logic         [     SHADOW-1:0] shadow_r;  // same line in P1 to P3, bit 0 before the P1 valid
  logic         [     SHADOW-1:0] shadow_nxt;
  logic         [     SHADOW-1:0] shadow;
  logic         [     WAIT_W-1:0] wait_r;
  logic         [     WAIT_W-1:0] wait_nxt;

  logic         [ TAG_BANK_W-1:0] tag_bank;
  logic         [DATA_BANK_W-1:0] data_bank;
  logic                           line_hit_now;
  logic                           blocked;

  // ELIGIBILITY
  assign tag_bank = tag_bank_of(op_r.line[SET_IDX_W-1:0], SET_W);
  assign data_bank = data_bank_of(op_r.line[SET_IDX_W-1:0]);
  assign line_hit_now = ORDERED && i_issue_valid && !i_issue_mt && (op_r.line == i_issue_line);

  // The compare with the issue register is kept whether or not that op issued, and the P1 valid
  // confirms it a cycle later. This keeps the issue valid, which a stall input drives late, off
  // the flops of every entry.
  assign shadow = {shadow_r[SHADOW-1:1], shadow_r[0] && i_p1_valid};
  assign blocked = (ORDERED && (line_hit_now || (shadow != '0) || pred_valid_r)) ||
      (REQUEST && i_held);
  assign o_eligible = (state_r == E_READY) && !blocked && !i_tag_bank_stall[tag_bank] &&
      i_bank_room[data_bank];
  assign o_bank_idle = !i_tag_bank_busy[tag_bank];

  // NEXT STATE
  always_comb begin
    state_nxt = state_r;
    status_nxt = status_r;
    retried_nxt = retried_r;
    err_nxt = err_r;
    wake_trk_nxt = wake_trk_r;
    wake_wb_nxt = wake_wb_r;
    seen_trk_nxt = seen_trk_r || i_evt_trk_close;
    seen_wb_nxt = seen_wb_r || i_evt_wb_free;
    resv_trk_nxt = resv_trk_r;
    resv_wb_nxt = resv_wb_r;
    line_wait_nxt = line_wait_r;
    set_wait_nxt = set_wait_r;
    tail_nxt = tail_r && !i_tail_taken;
    pred_valid_nxt = pred_valid_r && !(i_commit_any && (i_commit_idx == pred_r));
    pred_nxt = pred_r;
    ans_owed_nxt = ans_owed_r && !i_ans_load;
    ans_sent_nxt = ans_sent_r || i_ans_ack;
    rel_wait_nxt = rel_wait_r && !i_release;
    log_owed_nxt = log_owed_r && !i_log_load;
    shadow_nxt = {shadow[SHADOW-2:0], line_hit_now};
    wait_nxt = wait_r;

    // A pick clears the count in the READY branch below, so the late pick only drives that last
    // mux and not the increment.
    if (o_eligible && !wait_r[WAIT_W-1]) begin
      wait_nxt = wait_r + 1'b1;
    end

    unique case (state_r)
      E_FREE: begin
        if (i_accept) begin
          status_nxt = i_acc_err ? STATUS_ERR : STATUS_OK;
          retried_nxt = 1'b0;
          err_nxt = i_acc_err;
          wake_trk_nxt = 1'b0;
          wake_wb_nxt = 1'b0;
          resv_trk_nxt = 1'b0;
          resv_wb_nxt = 1'b0;
          line_wait_nxt = 1'b0;
          set_wait_nxt = 1'b0;
          tail_nxt = ORDERED && !i_acc_err;
          pred_valid_nxt = i_acc_pred_valid;
          pred_nxt = i_acc_pred;
          ans_owed_nxt = i_acc_err && !i_acc_data;
          ans_sent_nxt = 1'b0;
          rel_wait_nxt = 1'b0;
          log_owed_nxt = i_acc_log;
          shadow_nxt = i_acc_shadow;
          wait_nxt = '0;
          if (i_acc_data) begin
            state_nxt = E_DATA;
          end else if (i_acc_err) begin
            state_nxt = E_FIN;
          end else begin
            state_nxt = E_READY;
          end
        end
      end

      E_DATA: begin
        if (i_data_done) begin
          state_nxt = err_r ? E_FIN : E_READY;
          ans_owed_nxt = err_r;
        end
      end

      E_READY: begin
        if (i_pick) begin
          state_nxt = E_PICK;
          seen_trk_nxt = 1'b0;
          seen_wb_nxt = 1'b0;
          wait_nxt = '0;
        end
      end

      E_PICK: begin
        if (i_issue_cancel) begin
          state_nxt = E_READY;
        end else begin
          state_nxt = E_PIPE;
          line_wait_nxt = 1'b0;
          set_wait_nxt = 1'b0;
        end
      end

      // An event seen since issue wakes the entry as soon as it is returned. So does the return
      // that gives it a reservation, because that return may have found free members that were
      // all reserved, and no event need follow.
      E_PIPE: begin
        if (i_commit_ret) begin
          retried_nxt   = 1'b1;
          wake_trk_nxt  = i_wake_trk;
          wake_wb_nxt   = i_wake_wb;
          resv_trk_nxt  = resv_trk_r || (i_commit_reason == RET_TRK_FULL);
          resv_wb_nxt   = resv_wb_r || (i_commit_reason == RET_WB_FULL);
          line_wait_nxt = REQUEST && (i_commit_reason == RET_LINE_BUSY);
          set_wait_nxt  = REQUEST && (i_commit_reason == RET_SET_FULL);
          if ((!i_wake_trk && !i_wake_wb) || (i_wake_trk && seen_trk_nxt) ||
              (i_wake_wb && seen_wb_nxt) || (resv_trk_nxt && !resv_trk_r) ||
              (resv_wb_nxt && !resv_wb_r)) begin
            state_nxt = E_READY;
          end else begin
            state_nxt = E_SLEEP;
          end
        end else if (i_commit_done) begin
          resv_trk_nxt = 1'b0;
          resv_wb_nxt  = 1'b0;
          if (WRITE) begin
            state_nxt = E_FIN;
            status_nxt = i_commit_status;
            ans_owed_nxt = i_commit_complete;
            ans_sent_nxt = !i_commit_complete;
            rel_wait_nxt = i_commit_release;
          end else begin
            state_nxt = E_FREE;
          end
        end
      end

      E_SLEEP: begin
        if ((wake_trk_r && i_evt_trk_close) || (wake_wb_r && i_evt_wb_free)) begin
          state_nxt = E_READY;
        end
      end

      E_FIN: begin
        if (ans_sent_nxt && !rel_wait_nxt && !log_owed_nxt) begin
          state_nxt = E_FREE;
        end
      end

      default: begin
        state_nxt = E_FREE;
      end
    endcase
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_FREE;
      status_r <= STATUS_OK;
      retried_r <= 1'b0;
      err_r <= 1'b0;
      wake_trk_r <= 1'b0;
      wake_wb_r <= 1'b0;
      seen_trk_r <= 1'b0;
      seen_wb_r <= 1'b0;
      resv_trk_r <= 1'b0;
      resv_wb_r <= 1'b0;
      line_wait_r <= 1'b0;
      set_wait_r <= 1'b0;
      tail_r <= 1'b0;
      pred_valid_r <= 1'b0;
      pred_r <= '0;
      ans_owed_r <= 1'b0;
      ans_sent_r <= 1'b0;
      rel_wait_r <= 1'b0;
      log_owed_r <= 1'b0;
      shadow_r <= '0;
      wait_r <= '0;
    end else begin
      state_r <= state_nxt;
      status_r <= status_nxt;
      retried_r <= retried_nxt;
      err_r <= err_nxt;
      wake_trk_r <= wake_trk_nxt;
      wake_wb_r <= wake_wb_nxt;
      seen_trk_r <= seen_trk_nxt;
      seen_wb_r <= seen_wb_nxt;
      resv_trk_r <= resv_trk_nxt;
      resv_wb_r <= resv_wb_nxt;
      line_wait_r <= line_wait_nxt;
      set_wait_r <= set_wait_nxt;
      tail_r <= tail_nxt;
      pred_valid_r <= pred_valid_nxt;
      pred_r <= pred_nxt;
      ans_owed_r <= ans_owed_nxt;
      ans_sent_r <= ans_sent_nxt;
      rel_wait_r <= rel_wait_nxt;
      log_owed_r <= log_owed_nxt;
      shadow_r <= shadow_nxt;
      wait_r <= wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      op_r <= i_acc_op;
    end
  end

  // EXPORTS
  always_comb begin
    op_out = op_r;
    op_out.cls = CLS;
    op_out.slot = SLOT;
  end

  assign o_op = op_out;
  assign o_status = status_r;
  assign o_free = (state_r == E_FREE);
  assign o_open = !err_r && !i_commit_done &&
      (state_r inside {E_DATA, E_READY, E_PICK, E_PIPE, E_SLEEP});
  assign o_tail = tail_r;
  assign o_woken = retried_r;
  assign o_urgent = wait_r[WAIT_W-1];
  assign o_resv_trk = resv_trk_r;
  assign o_resv_wb = resv_wb_r;
  assign o_line_wait = line_wait_r;
  assign o_set_wait = set_wait_r;

  // A partial write never allocates, and neither does a stash while the stash mode is off.
  assign o_may_alloc = REQUEST && ((op_r.op == OP_READ) || ((op_r.op == OP_WRITE_FULL) &&
                                                            ((CLS != CLS_ST) || op_r.stash)));
  assign o_ans_owed = ans_owed_r;
  assign o_log_owed = log_owed_r;
  assign o_in_pipe = (state_r == E_PIPE);
  assign o_in_issue = (state_r == E_PICK);
  assign o_data_wait = (state_r == E_DATA);
  assign o_release_wait = (state_r == E_FIN) && rel_wait_r;

  // Only the starvation check below reads this input.
  logic unused_pick_internal;
  assign unused_pick_internal = i_pick_internal;

  // STARVATION BOUND
  // Counts consecutive cycles in which the entry could issue and another op was picked. Cycles
  // given to class IN are not counted, and class IN itself has strict priority.
`ifndef SYNTHESIS
  if (CLS != CLS_IN) begin : g_starve
    int unsigned starve_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !o_eligible || i_pick) begin
        starve_r <= 0;
      end else if (!i_pick_internal) begin
        starve_r <= starve_r + 1;
      end
    end

    if (REQUEST) begin : g_held_cover
      cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == E_READY) && i_held);
    end

    property p_starvation_bound;
      @(posedge i_clk) disable iff (!i_rst_n) starve_r <= STARVE_BOUND;
    endproperty
    assert property (p_starvation_bound)
    else
      $error("awl_ingress_entry: class %0d slot %0d waited past the starvation bound", CLS, SLOT);
  end
`endif

endmodule
