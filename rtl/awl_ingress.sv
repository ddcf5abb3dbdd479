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
    output logic              o_resv_trk_valid,
    output cls_e              o_resv_trk_cls,
    output logic [SLOT_W-1:0] o_resv_trk_slot,
    output logic              o_resv_wb_valid,
    output cls_e              o_resv_wb_cls,
    output logic [SLOT_W-1:0] o_resv_wb_slot,
    input  logic              i_evt_trk_close,
    input  logic              i_evt_wb_free,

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
  localparam int CREDIT_W = SLOT_W + 1;
  localparam int STAGES = 4;  // P1 to P4
  localparam int SHADOW = 3;  // P1 to P3, where a pick must not find its line
  localparam int ROOM_W = BANK_Q_CNT_W + 1;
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

  function automatic logic [ENTRIES-1:0] class_mask(input cls_e cls);
    logic [ENTRIES-1:0] mask;
    mask = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (entry_cls(i) == cls) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [SLOT_W-1:0] entry_slot(input int index);
    return SLOT_W'(index - class_base(entry_cls(index)));
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_index(input cls_e cls,
                                                     input logic [SLOT_W-1:0] slot);
    return ENTRY_W'(class_base(cls) + int'(slot));
  endfunction

  function automatic logic [ENTRIES-1:0] lowest(input logic [ENTRIES-1:0] vector);
    logic [ENTRIES-1:0] first;
    logic               found;
    first = '0;
    found = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i] && !found) begin
        first[i] = 1'b1;
        found = 1'b1;
      end
    end
    return first;
  endfunction

  function automatic logic [ENTRY_W-1:0] index_of(input logic [ENTRIES-1:0] one_hot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (one_hot[i]) index |= ENTRY_W'(i);
    end
    return index;
  endfunction

  function automatic logic [CREDIT_W-1:0] count_ones(input logic [ENTRIES-1:0] vector);
    logic [CREDIT_W-1:0] count;
    count = '0;
    for (int i = 0; i < ENTRIES; i++) count += CREDIT_W'(vector[i]);
    return count;
  endfunction

  localparam logic [ENTRIES-1:0] MASK_RD = class_mask(CLS_RD);
  localparam logic [ENTRIES-1:0] MASK_WB = class_mask(CLS_WB);
  localparam logic [ENTRIES-1:0] MASK_ST = class_mask(CLS_ST);
  localparam logic [ENTRIES-1:0] MASK_MT = class_mask(CLS_MT);
  localparam logic [ENTRIES-1:0] MASK_IN = class_mask(CLS_IN);

  // ENTRY STATE VECTORS
  logic [ENTRIES-1:0] free_vec;
  logic [ENTRIES-1:0] free_now;
  logic [ENTRIES-1:0] open_vec;  // accepted, not yet committed
  logic [ENTRIES-1:0] tail_vec;
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] woken_vec;
  logic [ENTRIES-1:0] urgent_vec;
  logic [ENTRIES-1:0] bank_idle;
  logic [ENTRIES-1:0] want_trk_vec;
  logic [ENTRIES-1:0] want_wb_vec;
  logic [ENTRIES-1:0] line_wait_vec;
  logic [ENTRIES-1:0] set_wait_vec;
  logic [ENTRIES-1:0] may_alloc_vec;
  logic [ENTRIES-1:0] held_vec;
  logic [ENTRIES-1:0] ans_owed_vec;
  logic [ENTRIES-1:0] log_owed_vec;
  logic [ENTRIES-1:0] pipe_vec;
  logic [ENTRIES-1:0] pick_state_vec;
  logic [ENTRIES-1:0] data_wait_vec;
  logic [ENTRIES-1:0] release_wait_vec;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;  // [i][j] set when j was accepted before i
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
  logic [ENTRIES-1:0] release_vec;
  logic [ENTRIES-1:0] ans_load;
  logic [ENTRIES-1:0] ans_ack;
  logic [ENTRIES-1:0] log_load;

  // PICK RESULT
  logic pick_valid;
  logic pick_internal;
  logic [$bits(pipe_op_t)-1:0] pick_bits;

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

  // ISSUE REGISTER AND PIPELINE SHADOW
  logic                               issue_valid_r;
  logic     [ENTRY_W-1:0]             issue_idx_r;
  pipe_op_t                           issue_op_r;
  logic                               issue_mt;
  logic                               issue_cancel;
  logic                               issue_stall;
  logic                               issue_hold;
  logic     [ STAGES-1:0]             stage_valid_r;
  logic     [ STAGES-1:0]             stage_mt_r;
  logic     [ STAGES-1:0][LINE_W-1:0] stage_line_r;

  assign issue_mt = (issue_op_r.cls == CLS_MT);

  // The tag pipeline may raise a bank stall after the pick, so the stall is checked again here and
  // the op goes back to its entry instead of issuing. The hold is checked again too, because an
  // older entry returned by the commit of the pick cycle was not yet marked as waiting.
  assign issue_stall = i_tag_bank_stall[tag_bank_of(issue_op_r.line[SET_IDX_W-1:0], SET_W)];
  assign issue_hold = ((held_vec & pick_state_vec) != '0);
  assign issue_cancel = issue_valid_r && (issue_stall || issue_hold);
  assign o_issue_valid = issue_valid_r && !issue_cancel;
  assign o_issue_op = issue_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_mt_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], o_issue_valid};
      stage_mt_r <= {stage_mt_r[STAGES-2:0], issue_mt};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_line_r <= {stage_line_r[STAGES-2:0], issue_op_r.line};
  end

  function automatic logic [SHADOW-1:0] shadow_of(input logic [LINE_W-1:0] line);
    logic [SHADOW-1:0] hit;
    hit[0] = o_issue_valid && !issue_mt && (issue_op_r.line == line);
    for (int s = 1; s < SHADOW; s++) begin
      hit[s] = stage_valid_r[s-1] && !stage_mt_r[s-1] && (stage_line_r[s-1] == line);
    end
    return hit;
  endfunction

  // DATA BANK ROOM
  // Every op in P0 to P4 may still claim two queue slots of its bank.
  logic [DATA_BANKS-1:0] bank_room;

  always_comb begin
    for (int b = 0; b < DATA_BANKS; b++) begin
      logic [ROOM_W-1:0] need;
      need = ROOM_W'(2);
      if (issue_valid_r && (data_bank_of(issue_op_r.line[SET_IDX_W-1:0]) == DATA_BANK_W'(b))) begin
        need += ROOM_W'(2);
      end
      for (int s = 0; s < STAGES; s++) begin
        logic [DATA_BANK_W-1:0] stage_bank;
        stage_bank = data_bank_of(stage_line_r[s][SET_IDX_W-1:0]);
        if (stage_valid_r[s] && (stage_bank == DATA_BANK_W'(b))) begin
          need += ROOM_W'(2);
        end
      end
      bank_room[b] = (ROOM_W'(i_bank_q_free[b]) >= need);
    end
  end

  // CORE PORT
  logic                   core_fire;
  logic                   core_write;
  logic                   core_misroute;
  logic                   core_err;
  logic     [ LINE_W-1:0] core_line;
  logic     [ENTRIES-1:0] core_class;
  logic     [ENTRIES-1:0] core_alloc;
  logic     [ENTRIES-1:0] core_same;
  logic     [ENTRIES-1:0] core_pred_cand;
  logic                   core_pred_valid;
  logic     [ENTRY_W-1:0] core_pred;
  logic     [ SHADOW-1:0] core_shadow;
  pipe_op_t               core_op;

  assign o_creq_ready = run_r;
  assign core_fire = i_creq_valid && run_r;
  assign core_line = i_creq_addr[ADDR_W-1:OFFSET_W];
  assign core_write = (i_creq_opcode == OPC_WRITE_FULL) || (i_creq_opcode == OPC_WRITE_PART);
  assign core_misroute = i_misroute_en && (slice_of(core_line) != i_slice_id);
  assign core_err = core_misroute || (i_creq_opcode == OPC_RESERVED);
  assign core_class = core_write ? MASK_WB : MASK_RD;
  assign core_alloc = lowest(free_vec & core_class);
  assign acc_core = core_fire ? core_alloc : '0;
  assign core_pred_cand = open_vec & tail_vec & core_same & core_class;
  assign core_pred_valid = (core_pred_cand != '0) && !core_err;
  assign core_pred = index_of(core_pred_cand);

  always_comb begin
    core_op = '0;
    unique case (i_creq_opcode)
      OPC_WRITE_FULL: core_op.op = OP_WRITE_FULL;
      OPC_WRITE_PART: core_op.op = OP_WRITE_PART;
      default:        core_op.op = OP_READ;
    endcase
    core_op.line = core_line;
    core_op.pid  = i_creq_pid;
    core_op.src  = i_creq_src;
    core_op.rtag = i_creq_tag;
  end

  // STASH PORT
  logic                   stash_fire;
  logic                   stash_legal;
  logic                   stash_misroute;
  logic                   stash_err;
  logic                   stash_hint_mode;
  logic     [ LINE_W-1:0] stash_line;
  logic     [ENTRIES-1:0] stash_alloc;
  logic     [ENTRIES-1:0] stash_same;
  logic     [ENTRIES-1:0] stash_pred_cand;
  logic                   stash_pred_valid;
  logic     [ENTRY_W-1:0] stash_pred;
  logic     [ SHADOW-1:0] stash_shadow;
  pipe_op_t               stash_op;

  assign o_sreq_ready = run_r;
  assign stash_fire = i_sreq_valid && run_r;
  assign stash_line = i_sreq_addr[ADDR_W-1:OFFSET_W];
  assign stash_legal = (i_sreq_opcode == OPC_WRITE_FULL) || (i_sreq_opcode == OPC_WRITE_PART);
  assign stash_misroute = i_misroute_en && (slice_of(stash_line) != i_slice_id);
  assign stash_err = stash_misroute || !stash_legal;
  assign stash_alloc = lowest(free_vec & MASK_ST);
  assign acc_stash = stash_fire ? stash_alloc : '0;
  assign stash_pred_cand = open_vec & tail_vec & stash_same & MASK_ST;
  assign stash_pred_valid = (stash_pred_cand != '0) && !stash_err;
  assign stash_pred = index_of(stash_pred_cand);

  // The reserved mode value 3 behaves as LLC plus hint.
  assign stash_hint_mode = (i_stash_mode != STASH_OFF) && (i_stash_mode != STASH_LLC);

  always_comb begin
    stash_op = '0;
    stash_op.op = (i_sreq_opcode == OPC_WRITE_FULL) ? OP_WRITE_FULL : OP_WRITE_PART;
    stash_op.line = stash_line;
    stash_op.pid = i_sreq_pid;
    stash_op.src = i_sreq_src;
    stash_op.rtag = i_sreq_tag;
    stash_op.stash = (i_stash_mode != STASH_OFF);
    stash_op.hint = stash_hint_mode && i_sreq_hint;
    stash_op.core = i_sreq_core;
  end

  // MAINTENANCE AND INTERNAL PORTS
  logic [ENTRIES-1:0] mt_alloc;
  logic [ENTRIES-1:0] in_alloc;
  logic [ENTRIES-1:0] in_same;
  logic [ENTRIES-1:0] in_pred_cand;
  logic               in_pred_valid;
  logic [ENTRY_W-1:0] in_pred;
  logic [ SHADOW-1:0] in_shadow;

  assign mt_alloc = lowest(free_vec & MASK_MT);
  assign o_mt_ready = run_r && (mt_alloc != '0);
  assign acc_mt = (i_mt_valid && o_mt_ready) ? mt_alloc : '0;

  assign in_alloc = lowest(free_vec & MASK_IN);
  assign o_in_ready = run_r && (in_alloc != '0);
  assign acc_in = (i_in_valid && o_in_ready) ? in_alloc : '0;
  assign in_pred_cand = open_vec & tail_vec & in_same & MASK_IN;
  assign in_pred_valid = (in_pred_cand != '0);
  assign in_pred = index_of(in_pred_cand);

  // The function reads the pipeline shadow as well as its argument, so it is called from an
  // always_comb block, which is sensitive to both.
  always_comb begin
    core_shadow  = shadow_of(core_line);
    stash_shadow = shadow_of(stash_line);
    in_shadow    = shadow_of(i_in_op.line);
  end

  assign accept_vec = acc_core | acc_stash | acc_mt | acc_in;

  assign tail_taken = ((core_fire && core_pred_valid) ? core_pred_cand : '0) |
                      ((stash_fire && stash_pred_valid) ? stash_pred_cand : '0) |
                      ((i_in_valid && o_in_ready) ? in_pred_cand : '0);

  // LINE AND SET ORDER
  logic [REQUESTS-1:0][  LINE_W-1:0] request_line;
  logic [REQUESTS-1:0][REQUESTS-1:0] request_older;
  logic [REQUESTS-1:0]               port_same;
  logic [REQUESTS-1:0]               request_held;

  for (genvar i = 0; i < REQUESTS; i++) begin : g_request
    assign request_line[i]  = entry_op[i].line;
    assign request_older[i] = older[i][REQUESTS-1:0];
  end

  awl_ingress_order #(
      .SETS   (SETS),
      .BASE_ST(BASE_ST),
      .ENTRIES(REQUESTS)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_accept    (accept_vec[REQUESTS-1:0]),
      .i_core_line (core_line),
      .i_stash_line(stash_line),
      .i_entry_line(request_line),
      .o_port_same (port_same),
      .i_older     (request_older),
      .i_line_wait (line_wait_vec[REQUESTS-1:0]),
      .i_set_wait  (set_wait_vec[REQUESTS-1:0]),
      .i_may_alloc (may_alloc_vec[REQUESTS-1:0]),
      .o_held      (request_held)
  );

  // Maintenance and internal ops are never held. A failed fill closes its tracker only when its
  // internal op commits, and requests of its line may be waiting for that close.
  assign held_vec = {{(ENTRIES - REQUESTS) {1'b0}}, request_held};

  // Maintenance and internal entries never take part in the set rule.
  logic unused_may_alloc;
  assign unused_may_alloc = ^may_alloc_vec[ENTRIES-1:REQUESTS];

  for (genvar j = 0; j < ENTRIES; j++) begin : g_same
    if (j < BASE_ST) begin : g_core
      assign core_same[j]  = port_same[j];
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = 1'b0;
    end else if (j < BASE_MT) begin : g_stash
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = port_same[j];
      assign in_same[j]    = 1'b0;
    end else if (j < BASE_IN) begin : g_maint
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = 1'b0;
    end else begin : g_internal
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = (entry_op[j].line == i_in_op.line);
    end
  end

  // WRITE DATA
  logic                  core_data_done;
  logic [    SLOT_W-1:0] core_data_slot;
  logic                  stash_data_done;
  logic [    SLOT_W-1:0] stash_data_slot;
  logic [ LINE_BITS-1:0] core_line_data;
  logic [LINE_BYTES-1:0] core_line_be;
  logic [ LINE_BITS-1:0] stash_line_data;
  logic [LINE_BYTES-1:0] stash_line_be;
  logic [    SLOT_W-1:0] core_data_alloc;
  logic [    SLOT_W-1:0] stash_data_alloc;
  logic                  slot_rd_stash_r;

  assign core_data_alloc  = SLOT_W'(int'(index_of(core_alloc)) - BASE_WB);
  assign stash_data_alloc = SLOT_W'(int'(index_of(stash_alloc)) - BASE_ST);

  awl_ingress_wdata #(
      .SLOTS(WB_CREDITS)
  ) u_core_data (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run_r),
      .i_req_push (core_fire && core_write),
      .i_req_slot (core_data_alloc),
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
      .i_req_push (stash_fire && stash_legal),
      .i_req_slot (stash_data_alloc),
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

  assign data_done = (core_data_done ? (ENTRIES'(1) << entry_index(
      CLS_WB, core_data_slot
  )) : '0) | (stash_data_done ? (ENTRIES'(1) << entry_index(
      CLS_ST, stash_data_slot
  )) : '0);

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

  // COMMIT AND RELEASE
  logic [ENTRY_W-1:0] commit_idx;
  logic               commit_wake_trk;
  logic               commit_wake_wb;
  logic               commit_release;
  logic [ENTRY_W-1:0] release_idx;

  assign commit_idx = entry_index(i_commit.op.cls, i_commit.op.slot);
  assign commit_ret = (i_commit.valid && i_commit.ret) ? (ENTRIES'(1) << commit_idx) : '0;
  assign commit_done = (i_commit.valid && !i_commit.ret) ? (ENTRIES'(1) << commit_idx) : '0;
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

  assign commit_any = (commit_done != '0);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    localparam cls_e ECLS = entry_cls(i);

    logic                   accept;
    logic                   acc_err;
    logic                   acc_log;
    logic                   acc_data;
    logic                   acc_pred_valid;
    logic     [ENTRY_W-1:0] acc_pred;
    logic     [ SHADOW-1:0] acc_shadow;
    pipe_op_t               acc_op;

    // ACCEPT SOURCE
    if (ECLS == CLS_RD || ECLS == CLS_WB) begin : g_core
      assign accept = acc_core[i];
      assign acc_err = core_err;
      assign acc_log = core_misroute;
      assign acc_data = (ECLS == CLS_WB);
      assign acc_pred_valid = core_pred_valid;
      assign acc_pred = core_pred;
      assign acc_shadow = core_shadow;
      assign acc_op = core_op;
    end else if (ECLS == CLS_ST) begin : g_stash
      assign accept = acc_stash[i];
      assign acc_err = stash_err;
      assign acc_log = stash_misroute;
      assign acc_data = stash_legal;
      assign acc_pred_valid = stash_pred_valid;
      assign acc_pred = stash_pred;
      assign acc_shadow = stash_shadow;
      assign acc_op = stash_op;
    end else if (ECLS == CLS_MT) begin : g_maint
      assign accept = acc_mt[i];
      assign acc_err = 1'b0;
      assign acc_log = 1'b0;
      assign acc_data = 1'b0;
      assign acc_pred_valid = 1'b0;
      assign acc_pred = '0;
      assign acc_shadow = '0;
      assign acc_op = i_mt_op;
    end else begin : g_internal
      assign accept = acc_in[i];
      assign acc_err = 1'b0;
      assign acc_log = 1'b0;
      assign acc_data = 1'b0;
      assign acc_pred_valid = in_pred_valid;
      assign acc_pred = in_pred;
      assign acc_shadow = in_shadow;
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
        .i_accept         (accept),
        .i_acc_err        (acc_err),
        .i_acc_log        (acc_log),
        .i_acc_data       (acc_data),
        .i_acc_pred_valid (acc_pred_valid),
        .i_acc_pred       (acc_pred),
        .i_acc_shadow     (acc_shadow),
        .i_acc_op         (acc_op),
        .i_tail_taken     (tail_taken[i]),
        .i_data_done      (data_done[i]),
        .i_pick           (pick_vec[i]),
        .i_pick_internal  (pick_internal),
        .i_issue_valid    (issue_valid_r),
        .i_issue_mt       (issue_mt),
        .i_issue_line     (issue_op_r.line),
        .i_issue_cancel   (issue_cancel),
        .i_issued         (o_issue_valid),
        .i_tag_bank_busy  (i_tag_bank_busy),
        .i_tag_bank_stall (i_tag_bank_stall),
        .i_bank_room      (bank_room),
        .i_held           (held_vec[i]),
        .i_commit_ret     (commit_ret[i]),
        .i_commit_done    (commit_done[i]),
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
        .i_ans_load       (ans_load[i]),
        .i_ans_ack        (ans_ack[i]),
        .i_log_load       (log_load[i]),
        .o_op             (entry_op[i]),
        .o_status         (entry_status[i]),
        .o_eligible       (eligible[i]),
        .o_bank_idle      (bank_idle[i]),
        .o_free           (free_vec[i]),
        .o_free_now       (free_now[i]),
        .o_open           (open_vec[i]),
        .o_tail           (tail_vec[i]),
        .o_woken          (woken_vec[i]),
        .o_urgent         (urgent_vec[i]),
        .o_want_trk       (want_trk_vec[i]),
        .o_want_wb        (want_wb_vec[i]),
        .o_line_wait      (line_wait_vec[i]),
        .o_set_wait       (set_wait_vec[i]),
        .o_may_alloc      (may_alloc_vec[i]),
        .o_ans_owed       (ans_owed_vec[i]),
        .o_log_owed       (log_owed_vec[i]),
        .o_in_pipe        (pipe_vec[i]),
        .o_in_issue       (pick_state_vec[i]),
        .o_data_wait      (data_wait_vec[i]),
        .o_release_wait   (release_wait_vec[i])
    );
  end

  // ACCEPT ORDER
  for (genvar i = 0; i < ENTRIES; i++) begin : g_age_row
    assign older[i][i] = 1'b0;
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_age_col
      logic before_r;  // entry i accepted before entry j

      // Two entries accepted together come from different ports, and the lower index counts as
      // older.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          before_r <= 1'b0;
        end else if (accept_vec[i] || accept_vec[j]) begin
          before_r <= accept_vec[j];
        end
      end

      assign older[j][i] = before_r;
      assign older[i][j] = !before_r;
    end
  end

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
      .i_weight_rd    (i_weight_rd),
      .i_weight_wb    (i_weight_wb),
      .i_weight_st    (i_weight_st),
      .i_weight_mt    (i_weight_mt),
      .o_pick         (pick_vec),
      .o_pick_valid   (pick_valid),
      .o_pick_internal(pick_internal)
  );

  always_comb begin
    pick_bits = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (pick_vec[i]) pick_bits |= entry_op[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_idx_r <= index_of(pick_vec);
    issue_op_r  <= pipe_op_t'(pick_bits);
  end

  // ANSWERS
  // Error responses for RD entries, completions for WB and ST entries
  localparam int ANSWERS = 3;

  logic [ANSWERS-1:0]              ans_valid_r;
  logic [ANSWERS-1:0][ENTRY_W-1:0] ans_idx_r;
  logic [ANSWERS-1:0]              ans_ready;
  logic [ANSWERS-1:0][ENTRIES-1:0] ans_next;
  logic [ANSWERS-1:0]              ans_reload;

  assign ans_ready   = {i_scmp_ready, i_ccmp_ready, i_err_rsp_ready};
  assign ans_next[0] = lowest(ans_owed_vec & MASK_RD);
  assign ans_next[1] = lowest(ans_owed_vec & MASK_WB);
  assign ans_next[2] = lowest(ans_owed_vec & MASK_ST);

  always_comb begin
    ans_load = '0;
    ans_ack  = '0;
    for (int a = 0; a < ANSWERS; a++) begin
      ans_reload[a] = !ans_valid_r[a] || ans_ready[a];
      if (ans_reload[a]) ans_load |= ans_next[a];
      if (ans_valid_r[a] && ans_ready[a]) ans_ack |= ENTRIES'(1) << ans_idx_r[a];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r <= '0;
      ans_idx_r   <= '0;
    end else begin
      for (int a = 0; a < ANSWERS; a++) begin
        if (ans_reload[a]) begin
          ans_valid_r[a] <= (ans_next[a] != '0);
          ans_idx_r[a]   <= index_of(ans_next[a]);
        end
      end
    end
  end

  assign o_err_rsp_valid = ans_valid_r[0];
  assign o_err_rsp_src   = entry_op[ans_idx_r[0]].src;
  assign o_err_rsp_tag   = entry_op[ans_idx_r[0]].rtag;
  assign o_ccmp_valid    = ans_valid_r[1];
  assign o_ccmp_src      = entry_op[ans_idx_r[1]].src;
  assign o_ccmp_tag      = entry_op[ans_idx_r[1]].rtag;
  assign o_ccmp_status   = entry_status[ans_idx_r[1]];
  assign o_scmp_valid    = ans_valid_r[2];
  assign o_scmp_src      = entry_op[ans_idx_r[2]].src;
  assign o_scmp_tag      = entry_op[ans_idx_r[2]].rtag;
  assign o_scmp_status   = entry_status[ans_idx_r[2]];

  // MISROUTE LOG
  logic              misroute_r;
  logic [LINE_W-1:0] misroute_line_r;
  logic [LINE_W-1:0] log_line;

  assign log_load = lowest(log_owed_vec);

  always_comb begin
    log_line = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (log_load[i]) log_line |= entry_op[i].line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misroute_r <= 1'b0;
    end else begin
      misroute_r <= (log_load != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    misroute_line_r <= log_line;
  end

  assign o_misroute = misroute_r;
  assign o_misroute_line = misroute_line_r;

  // CREDITS
  localparam int CREDIT_CLASSES = 3;

  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] owed_r;
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] owed_nxt;
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] freed;
  logic [CREDIT_CLASSES-1:0]               return_now;
  logic [CREDIT_CLASSES-1:0]               crd_r;

  assign freed[0] = count_ones(free_now & MASK_RD);
  assign freed[1] = count_ones(free_now & MASK_WB);
  assign freed[2] = count_ones(free_now & MASK_ST);

  always_comb begin
    for (int c = 0; c < CREDIT_CLASSES; c++) begin
      return_now[c] = run_r && (owed_r[c] != '0);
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

  // RESERVATIONS
  logic               resv_trk_valid_r;
  logic [ENTRY_W-1:0] resv_trk_idx_r;
  logic               resv_wb_valid_r;
  logic [ENTRY_W-1:0] resv_wb_idx_r;
  logic [ENTRIES-1:0] trk_oldest;
  logic [ENTRIES-1:0] wb_oldest;
  logic [ENTRIES-1:0] trk_waiting;
  logic [ENTRIES-1:0] wb_waiting;

  // An entry that commits in this cycle no longer needs a reservation.
  assign trk_waiting = want_trk_vec & ~commit_done;
  assign wb_waiting  = want_wb_vec & ~commit_done;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_resv
    assign trk_oldest[i] = trk_waiting[i] && ((older[i] & trk_waiting) == '0);
    assign wb_oldest[i]  = wb_waiting[i] && ((older[i] & wb_waiting) == '0);
  end

  // A reservation stays with its entry until that entry commits, whatever its later returns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_trk_valid_r <= 1'b0;
      resv_trk_idx_r <= '0;
      resv_wb_valid_r <= 1'b0;
      resv_wb_idx_r <= '0;
    end else begin
      if (!resv_trk_valid_r) begin
        resv_trk_valid_r <= (trk_waiting != '0);
        resv_trk_idx_r   <= index_of(trk_oldest);
      end else if (commit_done[resv_trk_idx_r]) begin
        resv_trk_valid_r <= 1'b0;
      end
      if (!resv_wb_valid_r) begin
        resv_wb_valid_r <= (wb_waiting != '0);
        resv_wb_idx_r   <= index_of(wb_oldest);
      end else if (commit_done[resv_wb_idx_r]) begin
        resv_wb_valid_r <= 1'b0;
      end
    end
  end

  assign o_resv_trk_valid = resv_trk_valid_r;
  assign o_resv_trk_cls = entry_op[resv_trk_idx_r].cls;
  assign o_resv_trk_slot = entry_op[resv_trk_idx_r].slot;
  assign o_resv_wb_valid = resv_wb_valid_r;
  assign o_resv_wb_cls = entry_op[resv_wb_idx_r].cls;
  assign o_resv_wb_slot = entry_op[resv_wb_idx_r].slot;

  // UNUSED INPUTS
  // The byte offset of a request address and most commit fields have no use here.
  logic unused_inputs;
  assign unused_inputs = ^{i_creq_addr[OFFSET_W-1:0], i_sreq_addr[OFFSET_W-1:0], i_commit};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CREDIT_CLASSES-1:0][CREDIT_W-1:0] in_use;

  assign in_use[0] = count_ones(~free_vec & MASK_RD);
  assign in_use[1] = count_ones(~free_vec & MASK_WB);
  assign in_use[2] = count_ones(~free_vec & MASK_ST);

  property p_core_has_entry;
    @(posedge i_clk) disable iff (!i_rst_n) core_fire |-> (core_alloc != '0);
  endproperty
  assert property (p_core_has_entry)
  else $error("awl_ingress: core request without a free header entry");

  property p_stash_has_entry;
    @(posedge i_clk) disable iff (!i_rst_n) stash_fire |-> (stash_alloc != '0);
  endproperty
  assert property (p_stash_has_entry)
  else $error("awl_ingress: stash request without a free header entry");

  property p_rd_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[0] + in_use[0]) <= CREDIT_W'(RD_CREDITS);
  endproperty
  assert property (p_rd_credits)
  else $error("awl_ingress: RD credits overflow");

  property p_wb_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[1] + in_use[1]) <= CREDIT_W'(WB_CREDITS);
  endproperty
  assert property (p_wb_credits)
  else $error("awl_ingress: WB credits overflow");

  property p_st_credits;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r[2] + in_use[2]) <= CREDIT_W'(ST_CREDITS);
  endproperty
  assert property (p_st_credits)
  else $error("awl_ingress: ST credits overflow");

  property p_issue_bank_open;
    @(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> !i_tag_bank_stall[tag_bank_of(
        o_issue_op.line[SET_IDX_W-1:0], SET_W
    )];
  endproperty
  assert property (p_issue_bank_open)
  else $error("awl_ingress: issue to a stalled tag bank");

  for (genvar s = 0; s < STAGES; s++) begin : g_line_check
    property p_one_op_per_line;
      @(posedge i_clk) disable iff (!i_rst_n)
      (o_issue_valid && !issue_mt && stage_valid_r[s] && !stage_mt_r[s]) |->
          (stage_line_r[s] != o_issue_op.line);
    endproperty
    assert property (p_one_op_per_line)
    else $error("awl_ingress: two ops to one line in the tag pipeline");
  end

  property p_err_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_err_rsp_valid && !i_err_rsp_ready) |=>
        (o_err_rsp_valid && $stable(
        o_err_rsp_src
    ) && $stable(
        o_err_rsp_tag
    ));
  endproperty
  assert property (p_err_rsp_stable)
  else $error("awl_ingress: error response changed before it was taken");

  property p_ccmp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_ccmp_valid && !i_ccmp_ready) |=>
        (o_ccmp_valid && $stable(
        {o_ccmp_src, o_ccmp_tag, o_ccmp_status}
    ));
  endproperty
  assert property (p_ccmp_stable)
  else $error("awl_ingress: core completion changed before it was taken");

  property p_scmp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_scmp_valid && !i_scmp_ready) |=>
        (o_scmp_valid && $stable(
        {o_scmp_src, o_scmp_tag, o_scmp_status}
    ));
  endproperty
  assert property (p_scmp_stable)
  else $error("awl_ingress: stash completion changed before it was taken");

  property p_mt_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mt_valid && !o_mt_ready) |=> (i_mt_valid && $stable(
        i_mt_op
    ));
  endproperty
  assert property (p_mt_held)
  else $error("awl_ingress: maintenance op withdrawn before it was taken");

  property p_in_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
        i_in_op
    ));
  endproperty
  assert property (p_in_held)
  else $error("awl_ingress: internal op withdrawn before it was taken");

  property p_commit_in_pipe;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit.valid |-> pipe_vec[commit_idx];
  endproperty
  assert property (p_commit_in_pipe)
  else $error("awl_ingress: commit for an entry that has no op in the pipeline");

  property p_release_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_slot_release |-> release_wait_vec[release_idx];
  endproperty
  assert property (p_release_expected)
  else $error("awl_ingress: slot release for an entry that holds no data");

  property p_data_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (data_done & ~data_wait_vec) == '0;
  endproperty
  assert property (p_data_expected)
  else $error("awl_ingress: write data for an entry that is not waiting");

  property p_one_in_issue;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pick_state_vec
    ) && (issue_valid_r == (pick_state_vec != '0));
  endproperty
  assert property (p_one_in_issue)
  else $error("awl_ingress: issue register and entry states disagree");

  property p_issue_entry;
    @(posedge i_clk) disable iff (!i_rst_n) issue_valid_r |-> pick_state_vec[issue_idx_r];
  endproperty
  assert property (p_issue_entry)
  else $error("awl_ingress: issue register names the wrong entry");

  property p_resv_trk_live;
    @(posedge i_clk) disable iff (!i_rst_n) o_resv_trk_valid |-> !free_vec[resv_trk_idx_r];
  endproperty
  assert property (p_resv_trk_live)
  else $error("awl_ingress: tracker reservation held for a free entry");

  property p_resv_wb_live;
    @(posedge i_clk) disable iff (!i_rst_n) o_resv_wb_valid |-> !free_vec[resv_wb_idx_r];
  endproperty
  assert property (p_resv_wb_live)
  else $error("awl_ingress: write-back reservation held for a free entry");

  property p_no_credit_before_run;
    @(posedge i_clk) disable iff (!i_rst_n) (crd_r != '0) |-> $past(
        run_r
    );
  endproperty
  assert property (p_no_credit_before_run)
  else $error("awl_ingress: credit returned before initialization ended");

  // Issue rules, checked against a separate record of returns and a direct compare of lines
  localparam logic [ENTRIES-1:0] MASK_REQUEST = MASK_RD | MASK_WB | MASK_ST;

  logic [ENTRIES-1:0] check_line_wait_r;
  logic [ENTRIES-1:0] check_set_wait_r;
  logic [ENTRIES-1:0] check_issued;
  logic [ENTRIES-1:0] check_line_ahead;
  logic [ENTRIES-1:0] check_set_ahead;
  logic               check_request;
  logic               check_alloc;

  assign check_issued = o_issue_valid ? (ENTRIES'(1) << issue_idx_r) : '0;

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
    assign check_line_ahead[j] = check_line_wait_r[j] && older[issue_idx_r][j] &&
        (entry_op[j].line == o_issue_op.line);
    assign check_set_ahead[j] = check_set_wait_r[j] && older[issue_idx_r][j] &&
        (entry_op[j].line[SET_W-1:0] == o_issue_op.line[SET_W-1:0]);
  end

  assign check_request = MASK_REQUEST[issue_idx_r];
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

  cover property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r && issue_hold &&
                  !issue_stall);
`endif

endmodule
