// Request front end: credits, request buffers, retry and issue into the tag pipeline.
module awl_ingress
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int RD_CREDITS = 16,
    parameter int WB_CREDITS = 8,
    parameter int ST_CREDITS = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [SLICE_ID_W-1:0] i_slice_id,

    // CORE REQUEST AND WRITE DATA
    input  logic                  i_creq_valid,
    output logic                  o_creq_ready,
    input  logic [    ADDR_W-1:0] i_creq_addr,
    input  logic [           1:0] i_creq_opcode,
    input  logic [     PID_W-1:0] i_creq_pid,
    input  logic [     SRC_W-1:0] i_creq_src,
    input  logic [    RTAG_W-1:0] i_creq_tag,
    input  logic                  i_cwd_valid,
    output logic                  o_cwd_ready,
    input  logic [    BEAT_W-1:0] i_cwd_data,
    input  logic [BEAT_BYTES-1:0] i_cwd_be,
    input  logic                  i_cwd_last,

    // CORE COMPLETION
    output logic              o_ccmp_valid,
    input  logic              i_ccmp_ready,
    output logic [ SRC_W-1:0] o_ccmp_src,
    output logic [RTAG_W-1:0] o_ccmp_tag,
    output logic [       1:0] o_ccmp_status,

    // CREDIT RETURNS
    output logic o_crd_rd,
    output logic o_crd_wb,
    output logic o_crd_st,

    // STASH REQUEST, DATA AND COMPLETION
    input  logic                  i_sreq_valid,
    output logic                  o_sreq_ready,
    input  logic [    ADDR_W-1:0] i_sreq_addr,
    input  logic [           1:0] i_sreq_opcode,
    input  logic [     PID_W-1:0] i_sreq_pid,
    input  logic [     SRC_W-1:0] i_sreq_src,
    input  logic [    RTAG_W-1:0] i_sreq_tag,
    input  logic                  i_sreq_hint,
    input  logic [    CORE_W-1:0] i_sreq_core,
    input  logic                  i_swd_valid,
    output logic                  o_swd_ready,
    input  logic [    BEAT_W-1:0] i_swd_data,
    input  logic [BEAT_BYTES-1:0] i_swd_be,
    input  logic                  i_swd_last,
    output logic                  o_scmp_valid,
    input  logic                  i_scmp_ready,
    output logic [     SRC_W-1:0] o_scmp_src,
    output logic [    RTAG_W-1:0] o_scmp_tag,
    output logic [           1:0] o_scmp_status,

    // CONFIGURATION
    input logic                       i_misroute_en,
    input stash_mode_e                i_stash_mode,
    input logic        [WEIGHT_W-1:0] i_weight_rd,
    input logic        [WEIGHT_W-1:0] i_weight_wb,
    input logic        [WEIGHT_W-1:0] i_weight_st,
    input logic        [WEIGHT_W-1:0] i_weight_mt,

    // MAINTENANCE AND INTERNAL OPERATIONS
    input  logic     i_mt_valid,
    output logic     o_mt_ready,
    input  pipe_op_t i_mt_op,
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  pipe_op_t i_in_op,

    // TAG PIPELINE
    input  logic                                        i_init_done,
    input  logic     [ TAG_BANKS-1:0]                   i_tag_bank_busy,
    input  logic     [ TAG_BANKS-1:0]                   i_tag_bank_stall,
    input  logic     [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] i_bank_q_free,
    output logic                                        o_issue_valid,
    output pipe_op_t                                    o_issue_op,
    input  commit_t                                     i_commit,

    // RESERVATIONS AND WAKE EVENTS
    output logic       [RESV_CNT_W-1:0] o_resv_trk_count,
    output logic       [RESV_CNT_W-1:0] o_resv_wb_count,
    output resv_hold_t                  o_issue_resv,
    output resv_rank_t                  o_p3_rank,
    input  logic                        i_evt_trk_close,
    input  logic                        i_evt_wb_free,

    // DATA SLOTS
    input  logic                  i_slot_rd_valid,
    input  cls_e                  i_slot_rd_cls,
    input  logic [    SLOT_W-1:0] i_slot_rd_slot,
    output logic [ LINE_BITS-1:0] o_slot_rd_data,
    output logic [LINE_BYTES-1:0] o_slot_rd_be,
    input  logic                  i_slot_release,
    input  cls_e                  i_slot_release_cls,
    input  logic [    SLOT_W-1:0] i_slot_release_slot,

    // ERROR RESPONSES AND MISROUTE LOG
    output logic              o_err_rsp_valid,
    input  logic              i_err_rsp_ready,
    output logic [ SRC_W-1:0] o_err_rsp_src,
    output logic [RTAG_W-1:0] o_err_rsp_tag,
    output logic              o_misroute,
    output logic [LINE_W-1:0] o_misroute_line
);

  localparam int SET_W = $clog2(SETS);
  localparam int BASE_RD = 0;
  localparam int BASE_WB = BASE_RD + RD_CREDITS;
  localparam int BASE_ST = BASE_WB + WB_CREDITS;
  localparam int BASE_MT = BASE_ST + ST_CREDITS;
  localparam int BASE_IN = BASE_MT + MT_DEPTH;
  localparam int ENTRIES = BASE_IN + IN_DEPTH;
  localparam int REQUESTS = BASE_MT;  // RD, WB and ST entries
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int SHADOW = 3;  // P1 to P3, where a pick must not find its line

  // ENTRY NUMBERING
  function automatic logic [ENTRIES-1:0] range_mask(input int base, input int size);
    logic [ENTRIES-1:0] mask;
    for (int i = 0; i < ENTRIES; i++) mask[i] = (i >= base) && (i < base + size);
    return mask;
  endfunction

  localparam logic [ENTRIES-1:0] MASK_RD = range_mask(BASE_RD, RD_CREDITS);
  localparam logic [ENTRIES-1:0] MASK_WB = range_mask(BASE_WB, WB_CREDITS);
  localparam logic [ENTRIES-1:0] MASK_ST = range_mask(BASE_ST, ST_CREDITS);
  localparam logic [ENTRIES-1:0] MASK_MT = range_mask(BASE_MT, MT_DEPTH);
  localparam logic [ENTRIES-1:0] MASK_IN = range_mask(BASE_IN, IN_DEPTH);

  // ENTRY STATE VECTORS
  logic [ENTRIES-1:0] free_vec;
  logic [ENTRIES-1:0] open_vec;  // accepted, not yet committed
  logic [ENTRIES-1:0] tail_vec;
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] woken_vec;
  logic [ENTRIES-1:0] urgent_vec;
  logic [ENTRIES-1:0] bank_idle;
  logic [ENTRIES-1:0] resv_trk_vec;
  logic [ENTRIES-1:0] resv_wb_vec;
  logic [ENTRIES-1:0] line_wait_vec;
  logic [ENTRIES-1:0] set_wait_vec;
  logic [ENTRIES-1:0] held_vec;
  logic [ENTRIES-1:0] ans_owed_vec;
  logic [ENTRIES-1:0] log_owed_vec;
  logic [ENTRIES-1:0] pick_state_vec;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  pipe_op_t entry_op[ENTRIES];
  status_e entry_status[ENTRIES];

  // ENTRY EVENTS
  logic [ENTRIES-1:0] accept_vec;
  logic [ENTRIES-1:0] acc_core;
  logic [ENTRIES-1:0] acc_stash;
  logic [ENTRIES-1:0] acc_mt;
  logic [ENTRIES-1:0] acc_in;
  logic [ENTRIES-1:0] tail_taken;
  logic [ENTRIES-1:0] data_done;
  logic [ENTRIES-1:0] pick_vec;
  logic [ENTRIES-1:0] commit_ret;
  logic [ENTRIES-1:0] commit_done;
  logic [ENTRIES-1:0] ans_load;
  logic [ENTRIES-1:0] ans_ack;
  logic [ENTRIES-1:0] log_load;
  logic trk_unheld;  // a holder committed without a tracker
  logic wb_unheld;

  // PICK RESULT
  logic pick_valid;
  logic pick_internal;
  pipe_op_t pick_op;

  // RUN ENABLE
  // Nothing is accepted and no credit leaves until the tag initialization walk has ended.
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= i_init_done;
    end
  end

  // ISSUE REGISTER
  logic                                    issue_pending;  // in the issue register, maybe cancelled
  logic     [    ENTRY_W-1:0]              issue_idx;
  logic     [PIPE_STAGES-1:0]              stage_valid;
  logic     [PIPE_STAGES-1:0][ENTRY_W-1:0] stage_idx;
  logic                                    issue_mt;
  logic                                    issue_cancel;
  logic     [     SHADOW-1:0]              core_shadow;
  logic     [     SHADOW-1:0]              stash_shadow;
  logic     [     SHADOW-1:0]              in_shadow;
  logic     [ DATA_BANKS-1:0]              bank_room;

  // PORTS
  logic                                    core_err;
  logic                                    core_misroute;
  logic     [     LINE_W-1:0]              core_line;
  logic                                    core_pred_valid;
  logic     [    ENTRY_W-1:0]              core_pred;
  logic     [     SLOT_W-1:0]              core_slot;
  logic                                    core_push;
  pipe_op_t                                core_op;
  logic                                    stash_legal;
  logic                                    stash_err;
  logic                                    stash_misroute;
  logic     [     LINE_W-1:0]              stash_line;
  logic                                    stash_pred_valid;
  logic     [    ENTRY_W-1:0]              stash_pred;
  logic     [     SLOT_W-1:0]              stash_slot;
  logic                                    stash_push;
  pipe_op_t                                stash_op;
  logic                                    in_pred_valid;
  logic     [    ENTRY_W-1:0]              in_pred;
  logic     [   REQUESTS-1:0]              port_same;
  logic     [   IN_DEPTH-1:0][ LINE_W-1:0] in_entry_line;

  for (genvar i = 0; i < IN_DEPTH; i++) begin : g_in_line
    assign in_entry_line[i] = entry_op[BASE_IN+i].line;
  end

  awl_ingress_accept #(
      .ENTRIES (ENTRIES),
      .REQUESTS(REQUESTS),
      .BASE_WB (BASE_WB),
      .BASE_ST (BASE_ST),
      .BASE_MT (BASE_MT),
      .BASE_IN (BASE_IN),
      .MASK_RD (MASK_RD),
      .MASK_WB (MASK_WB),
      .MASK_ST (MASK_ST),
      .MASK_MT (MASK_MT),
      .MASK_IN (MASK_IN)
  ) u_accept (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (run_r),
      .i_slice_id        (i_slice_id),
      .i_misroute_en     (i_misroute_en),
      .i_stash_mode      (i_stash_mode),
      .i_creq_valid      (i_creq_valid),
      .o_creq_ready      (o_creq_ready),
      .i_creq_addr       (i_creq_addr),
      .i_creq_opcode     (i_creq_opcode),
      .i_creq_pid        (i_creq_pid),
      .i_creq_src        (i_creq_src),
      .i_creq_tag        (i_creq_tag),
      .i_sreq_valid      (i_sreq_valid),
      .o_sreq_ready      (o_sreq_ready),
      .i_sreq_addr       (i_sreq_addr),
      .i_sreq_opcode     (i_sreq_opcode),
      .i_sreq_pid        (i_sreq_pid),
      .i_sreq_src        (i_sreq_src),
      .i_sreq_tag        (i_sreq_tag),
      .i_sreq_hint       (i_sreq_hint),
      .i_sreq_core       (i_sreq_core),
      .i_mt_valid        (i_mt_valid),
      .o_mt_ready        (o_mt_ready),
      .i_mt_op           (i_mt_op),
      .i_in_valid        (i_in_valid),
      .o_in_ready        (o_in_ready),
      .i_in_op           (i_in_op),
      .i_free            (free_vec),
      .i_open            (open_vec),
      .i_tail            (tail_vec),
      .i_port_same       (port_same),
      .i_in_entry_line   (in_entry_line),
      .o_acc_core        (acc_core),
      .o_acc_stash       (acc_stash),
      .o_acc_mt          (acc_mt),
      .o_acc_in          (acc_in),
      .o_tail_taken      (tail_taken),
      .o_core_err        (core_err),
      .o_core_misroute   (core_misroute),
      .o_core_line       (core_line),
      .o_core_pred_valid (core_pred_valid),
      .o_core_pred       (core_pred),
      .o_core_slot       (core_slot),
      .o_core_push       (core_push),
      .o_core_op         (core_op),
      .o_stash_legal     (stash_legal),
      .o_stash_err       (stash_err),
      .o_stash_misroute  (stash_misroute),
      .o_stash_line      (stash_line),
      .o_stash_pred_valid(stash_pred_valid),
      .o_stash_pred      (stash_pred),
      .o_stash_slot      (stash_slot),
      .o_stash_push      (stash_push),
      .o_stash_op        (stash_op),
      .o_in_pred_valid   (in_pred_valid),
      .o_in_pred         (in_pred)
  );

  assign accept_vec = acc_core | acc_stash | acc_mt | acc_in;

  // WRITE DATA
  logic                  core_data_done;
  logic [    SLOT_W-1:0] core_data_slot;
  logic                  stash_data_done;
  logic [    SLOT_W-1:0] stash_data_slot;
  logic [ LINE_BITS-1:0] core_line_data;
  logic [LINE_BYTES-1:0] core_line_be;
  logic [ LINE_BITS-1:0] stash_line_data;
  logic [LINE_BYTES-1:0] stash_line_be;
  logic                  slot_rd_stash_r;

  awl_ingress_wdata #(
      .SLOTS(WB_CREDITS)
  ) u_core_data (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run_r),
      .i_req_push (core_push),
      .i_req_slot (core_slot),
      .i_req_full (i_creq_opcode == OPC_WRITE_FULL),
      .i_wd_valid (i_cwd_valid),
      .o_wd_ready (o_cwd_ready),
      .i_wd_data  (i_cwd_data),
      .i_wd_be    (i_cwd_be),
      .i_wd_last  (i_cwd_last),
      .o_done     (core_data_done),
      .o_done_slot(core_data_slot),
      .i_rd_valid (i_slot_rd_valid && (i_slot_rd_cls == CLS_WB)),
      .i_rd_slot  (i_slot_rd_slot),
      .o_rd_data  (core_line_data),
      .o_rd_be    (core_line_be)
  );

  awl_ingress_wdata #(
      .SLOTS(ST_CREDITS)
  ) u_stash_data (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run_r),
      .i_req_push (stash_push),
      .i_req_slot (stash_slot),
      .i_req_full (i_sreq_opcode == OPC_WRITE_FULL),
      .i_wd_valid (i_swd_valid),
      .o_wd_ready (o_swd_ready),
      .i_wd_data  (i_swd_data),
      .i_wd_be    (i_swd_be),
      .i_wd_last  (i_swd_last),
      .o_done     (stash_data_done),
      .o_done_slot(stash_data_slot),
      .i_rd_valid (i_slot_rd_valid && (i_slot_rd_cls == CLS_ST)),
      .i_rd_slot  (i_slot_rd_slot),
      .o_rd_data  (stash_line_data),
      .o_rd_be    (stash_line_be)
  );

  assign data_done = (core_data_done ? (MASK_WB & (ENTRIES'(1) << (BASE_WB + int'(core_data_slot))))
                                     : '0) |
      (stash_data_done ? (MASK_ST & (ENTRIES'(1) << (BASE_ST + int'(stash_data_slot)))) : '0);

  // Slot data comes one cycle after the read, from the buffer of the class read then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rd_stash_r <= 1'b0;
    end else if (i_slot_rd_valid) begin
      slot_rd_stash_r <= (i_slot_rd_cls == CLS_ST);
    end
  end

  assign o_slot_rd_data = slot_rd_stash_r ? stash_line_data : core_line_data;
  assign o_slot_rd_be   = slot_rd_stash_r ? stash_line_be : core_line_be;

  // ENTRIES
  awl_ingress_entries #(
      .SETS      (SETS),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS),
      .SHADOW    (SHADOW)
  ) u_entries (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_acc_core         (acc_core),
      .i_acc_stash        (acc_stash),
      .i_acc_mt           (acc_mt),
      .i_acc_in           (acc_in),
      .i_core_err         (core_err),
      .i_core_misroute    (core_misroute),
      .i_core_pred_valid  (core_pred_valid),
      .i_core_pred        (core_pred),
      .i_core_shadow      (core_shadow),
      .i_core_op          (core_op),
      .i_core_line        (core_line),
      .i_stash_legal      (stash_legal),
      .i_stash_err        (stash_err),
      .i_stash_misroute   (stash_misroute),
      .i_stash_pred_valid (stash_pred_valid),
      .i_stash_pred       (stash_pred),
      .i_stash_shadow     (stash_shadow),
      .i_stash_op         (stash_op),
      .i_stash_line       (stash_line),
      .i_mt_op            (i_mt_op),
      .i_in_pred_valid    (in_pred_valid),
      .i_in_pred          (in_pred),
      .i_in_shadow        (in_shadow),
      .i_in_op            (i_in_op),
      .i_tail_taken       (tail_taken),
      .i_data_done        (data_done),
      .o_port_same        (port_same),
      .i_pick             (pick_vec),
      .i_pick_internal    (pick_internal),
      .i_issue_pending    (issue_pending),
      .i_issue_mt         (issue_mt),
      .i_issue_line       (o_issue_op.line),
      .i_issue_cancel     (issue_cancel),
      .i_p1_valid         (stage_valid[0]),
      .i_tag_bank_busy    (i_tag_bank_busy),
      .i_tag_bank_stall   (i_tag_bank_stall),
      .i_bank_room        (bank_room),
      .i_commit           (i_commit),
      .i_evt_trk_close    (i_evt_trk_close || trk_unheld),
      .i_evt_wb_free      (i_evt_wb_free || wb_unheld),
      .i_slot_release     (i_slot_release),
      .i_slot_release_cls (i_slot_release_cls),
      .i_slot_release_slot(i_slot_release_slot),
      .i_ans_load         (ans_load),
      .i_ans_ack          (ans_ack),
      .i_log_load         (log_load),
      .o_op               (entry_op),
      .o_status           (entry_status),
      .o_eligible         (eligible),
      .o_bank_idle        (bank_idle),
      .o_free             (free_vec),
      .o_open             (open_vec),
      .o_tail             (tail_vec),
      .o_woken            (woken_vec),
      .o_urgent           (urgent_vec),
      .o_resv_trk         (resv_trk_vec),
      .o_resv_wb          (resv_wb_vec),
      .o_line_wait        (line_wait_vec),
      .o_set_wait         (set_wait_vec),
      .o_held             (held_vec),
      .o_ans_owed         (ans_owed_vec),
      .o_log_owed         (log_owed_vec),
      .o_pick_state       (pick_state_vec),
      .o_older            (older),
      .o_commit_ret       (commit_ret),
      .o_commit_done      (commit_done)
  );

  // PICK

  awl_ingress_pick #(
      .BASE_WB(BASE_WB),
      .BASE_ST(BASE_ST),
      .BASE_MT(BASE_MT),
      .BASE_IN(BASE_IN),
      .ENTRIES(ENTRIES)
  ) u_pick (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eligible     (eligible),
      .i_woken        (woken_vec),
      .i_urgent       (urgent_vec),
      .i_bank_idle    (bank_idle),
      .i_older        (older),
      .i_op           (entry_op),
      .i_weight_rd    (i_weight_rd),
      .i_weight_wb    (i_weight_wb),
      .i_weight_st    (i_weight_st),
      .i_weight_mt    (i_weight_mt),
      .o_pick         (pick_vec),
      .o_pick_valid   (pick_valid),
      .o_pick_internal(pick_internal),
      .o_pick_op      (pick_op)
  );

  awl_ingress_issue #(
      .SETS   (SETS),
      .ENTRIES(ENTRIES),
      .SHADOW (SHADOW)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pick          (pick_vec),
      .i_pick_valid    (pick_valid),
      .i_pick_op       (pick_op),
      .i_hold          ((held_vec & pick_state_vec) != '0),
      .i_tag_bank_stall(i_tag_bank_stall),
      .i_bank_q_free   (i_bank_q_free),
      .o_issue_valid   (o_issue_valid),
      .o_issue_op      (o_issue_op),
      .o_pending       (issue_pending),
      .o_pending_idx   (issue_idx),
      .o_pending_mt    (issue_mt),
      .o_cancel        (issue_cancel),
      .o_stage_valid   (stage_valid),
      .o_stage_idx     (stage_idx),
      .i_core_line     (core_line),
      .i_stash_line    (stash_line),
      .i_in_line       (i_in_op.line),
      .o_core_shadow   (core_shadow),
      .o_stash_shadow  (stash_shadow),
      .o_in_shadow     (in_shadow),
      .o_bank_room     (bank_room)
  );

  // ANSWERS AND MISROUTE LOG
  logic [ENTRIES-1:0][ SRC_W-1:0] entry_src;
  logic [ENTRIES-1:0][RTAG_W-1:0] entry_rtag;
  logic [ENTRIES-1:0][LINE_W-1:0] entry_line;
  logic [ENTRIES-1:0][       1:0] entry_status_bits;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_answer_fields
    assign entry_src[i] = entry_op[i].src;
    assign entry_rtag[i] = entry_op[i].rtag;
    assign entry_line[i] = entry_op[i].line;
    assign entry_status_bits[i] = entry_status[i];
  end

  awl_ingress_answer #(
      .ENTRIES(ENTRIES),
      .MASK_RD(MASK_RD),
      .MASK_WB(MASK_WB),
      .MASK_ST(MASK_ST)
  ) u_answer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ans_owed     (ans_owed_vec),
      .i_log_owed     (log_owed_vec),
      .i_src          (entry_src),
      .i_rtag         (entry_rtag),
      .i_line         (entry_line),
      .i_status       (entry_status_bits),
      .o_ans_load     (ans_load),
      .o_ans_ack      (ans_ack),
      .o_log_load     (log_load),
      .o_err_rsp_valid(o_err_rsp_valid),
      .i_err_rsp_ready(i_err_rsp_ready),
      .o_err_rsp_src  (o_err_rsp_src),
      .o_err_rsp_tag  (o_err_rsp_tag),
      .o_ccmp_valid   (o_ccmp_valid),
      .i_ccmp_ready   (i_ccmp_ready),
      .o_ccmp_src     (o_ccmp_src),
      .o_ccmp_tag     (o_ccmp_tag),
      .o_ccmp_status  (o_ccmp_status),
      .o_scmp_valid   (o_scmp_valid),
      .i_scmp_ready   (i_scmp_ready),
      .o_scmp_src     (o_scmp_src),
      .o_scmp_tag     (o_scmp_tag),
      .o_scmp_status  (o_scmp_status),
      .o_misroute     (o_misroute),
      .o_misroute_line(o_misroute_line)
  );

  // CREDITS
  awl_ingress_credit #(
      .ENTRIES   (ENTRIES),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS),
      .MASK_RD   (MASK_RD),
      .MASK_WB   (MASK_WB),
      .MASK_ST   (MASK_ST)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_run   (run_r),
      .i_free  (free_vec),
      .o_crd_rd(o_crd_rd),
      .o_crd_wb(o_crd_wb),
      .o_crd_st(o_crd_st)
  );

  // RESERVATIONS
  awl_ingress_resv #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_resv (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hold_trk       (resv_trk_vec),
      .i_hold_wb        (resv_wb_vec),
      .i_free           (free_vec),
      .i_older          (older),
      .i_commit_ret     (commit_ret),
      .i_commit_done    (commit_done),
      .i_commit_reason  (i_commit.reason),
      .i_commit_trk_take(i_commit.trk_alloc),
      .i_commit_wb_take (i_commit.wb_alloc),
      .i_issue_idx      (issue_idx),
      .i_stage_valid    (stage_valid),
      .i_stage_idx      (stage_idx),
      .o_resv_trk_count (o_resv_trk_count),
      .o_resv_wb_count  (o_resv_wb_count),
      .o_issue_resv     (o_issue_resv),
      .o_p3_rank        (o_p3_rank),
      .o_trk_unheld     (trk_unheld),
      .o_wb_unheld      (wb_unheld)
  );

  // UNUSED INPUTS
  // Most commit fields have no use here.
  logic unused_inputs;
  assign unused_inputs = ^i_commit;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_in_issue;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pick_state_vec
    ) && (issue_pending == (pick_state_vec != '0));
  endproperty
  assert property (p_one_in_issue)
  else $error("awl_ingress: issue register and entry states disagree");

  property p_issue_entry;
    @(posedge i_clk) disable iff (!i_rst_n) issue_pending |-> pick_state_vec[issue_idx];
  endproperty
  assert property (p_issue_entry)
  else $error("awl_ingress: issue register names the wrong entry");

  // Issue rules, checked against a separate record of returns and a direct compare of lines
  localparam logic [ENTRIES-1:0] MASK_REQUEST = MASK_RD | MASK_WB | MASK_ST;

  logic [ENTRIES-1:0] check_line_wait_r;
  logic [ENTRIES-1:0] check_set_wait_r;
  logic [ENTRIES-1:0] check_issued;
  logic [ENTRIES-1:0] check_line_ahead;
  logic [ENTRIES-1:0] check_set_ahead;
  logic               check_request;
  logic               check_alloc;

  assign check_issued = o_issue_valid ? (ENTRIES'(1) << issue_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_line_wait_r <= '0;
      check_set_wait_r  <= '0;
    end else begin
      check_line_wait_r <= (check_line_wait_r & ~check_issued & ~accept_vec) |
          ((i_commit.reason == RET_LINE_BUSY) ? (commit_ret & MASK_REQUEST) : '0);
      check_set_wait_r <= (check_set_wait_r & ~check_issued & ~accept_vec) |
          ((i_commit.reason == RET_SET_FULL) ? (commit_ret & MASK_REQUEST) : '0);
    end
  end

  for (genvar j = 0; j < ENTRIES; j++) begin : g_rule_check
    assign check_line_ahead[j] = check_line_wait_r[j] && older[issue_idx][j] &&
        (entry_op[j].line == o_issue_op.line);
    assign check_set_ahead[j] = check_set_wait_r[j] && older[issue_idx][j] &&
        (entry_op[j].line[SET_W-1:0] == o_issue_op.line[SET_W-1:0]);
  end

  assign check_request = MASK_REQUEST[issue_idx];
  assign check_alloc = (o_issue_op.op == OP_READ) || ((o_issue_op.op == OP_WRITE_FULL) &&
                                                      ((o_issue_op.cls != CLS_ST) ||
                                                       o_issue_op.stash));

  property p_line_waiter_first;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_issue_valid && check_request) |-> (check_line_ahead == '0);
  endproperty
  assert property (p_line_waiter_first)
  else $error("awl_ingress: issue while an older entry waits for the same line");

  property p_set_waiter_first;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_issue_valid && check_request && check_alloc) |-> (check_set_ahead == '0);
  endproperty
  assert property (p_set_waiter_first)
  else $error("awl_ingress: allocating issue while an older entry waits for a way of the set");

  property p_waiter_record;
    @(posedge i_clk) disable iff (!i_rst_n)
    ((line_wait_vec ^ check_line_wait_r) | (set_wait_vec ^ check_set_wait_r)) == '0;
  endproperty
  assert property (p_waiter_record)
  else $error("awl_ingress: entry wait flags disagree with the record of returns");

`endif

endmodule
