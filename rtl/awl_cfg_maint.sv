// Maintenance engine: walks every set and way with clean or invalidate operations.
module awl_cfg_maint
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int WB_ENTRIES = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_invalidate,
    input  logic                      i_by_pid,
    input  logic     [     PID_W-1:0] i_pid,
    input  logic     [    LINE_W-1:0] i_lo,
    input  logic     [    LINE_W-1:0] i_hi,
    input  logic                      i_init_done,
    output logic                      o_mt_valid,
    input  logic                      i_mt_ready,
    output pipe_op_t                  o_mt_op,
    output logic     [    LINE_W-1:0] o_maint_lo,
    output logic     [    LINE_W-1:0] o_maint_hi,
    // Only the class, return flag and write-back allocation are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t                   i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [WB_ENTRIES-1:0] i_wb_free,
    input  logic                      i_wr_err,
    output logic                      o_busy,
    output logic                      o_finish,
    output logic                      o_wr_err
);

  localparam int OPS = SETS * WAYS;
  localparam int COUNT_W = $clog2(OPS + 1);
  localparam int WB_W = (WB_ENTRIES > 1) ? $clog2(WB_ENTRIES) : 1;
  localparam logic [COUNT_W-1:0] LAST_OP = COUNT_W'(OPS - 1);
  localparam logic [SET_IDX_W-1:0] LAST_SET = SET_IDX_W'(SETS - 1);
  localparam logic [WAY_IDX_W-1:0] LAST_WAY = WAY_IDX_W'(WAYS - 1);

  typedef enum logic [1:0] {
    MT_IDLE,  // no command
    MT_HOLD,  // started during the tag init walk
    MT_WALK,  // issuing and counting commits
    MT_FLUSH  // waiting for the write-back entries seen at the last commit
  } mt_state_e;

  mt_state_e                  state_r;
  mt_state_e                  state_nxt;

  // COMMAND
  logic                       invalidate_r;
  logic                       by_pid_r;
  logic      [     PID_W-1:0] pid_r;
  logic      [    LINE_W-1:0] lo_r;
  logic      [    LINE_W-1:0] hi_r;

  // WALK
  logic      [ SET_IDX_W-1:0] set_r;
  logic      [ WAY_IDX_W-1:0] way_r;
  logic                       issued_all_r;
  logic      [   COUNT_W-1:0] committed_r;
  logic      [   COUNT_W-1:0] issued_r;
  logic                       issue;
  logic                       mt_commit;
  logic                       last_commit;

  // FLUSH
  logic      [WB_ENTRIES-1:0] pending_r;
  logic      [WB_ENTRIES-1:0] pending_nxt;
  logic      [WB_ENTRIES-1:0] last_alloc;
  logic                       wr_err_r;

  // COMMAND REGISTERS
  // The range and match fields are copied at the start, so software can set up the next command
  // while this one runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      invalidate_r <= 1'b0;
      by_pid_r     <= 1'b0;
      pid_r        <= '0;
      lo_r         <= '0;
      hi_r         <= '0;
    end else if (i_start && (state_r == MT_IDLE)) begin
      invalidate_r <= i_invalidate;
      by_pid_r     <= i_by_pid;
      pid_r        <= i_pid;
      lo_r         <= i_lo;
      hi_r         <= i_hi;
    end
  end

  // STATE
  assign issue = o_mt_valid && i_mt_ready;
  assign mt_commit = i_commit.valid && !i_commit.ret && (i_commit.op.cls == CLS_MT);
  assign last_commit = mt_commit && (committed_r == LAST_OP);
  assign o_finish = (state_r == MT_FLUSH) && ((pending_r & ~i_wb_free) == '0);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      MT_IDLE: begin
        if (i_start) begin
          state_nxt = i_init_done ? MT_WALK : MT_HOLD;
        end
      end
      MT_HOLD: begin
        if (i_init_done) begin
          state_nxt = MT_WALK;
        end
      end
      MT_WALK: begin
        if (last_commit) begin
          state_nxt = MT_FLUSH;
        end
      end
      MT_FLUSH: begin
        if (o_finish) begin
          state_nxt = MT_IDLE;
        end
      end
      default: state_nxt = MT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MT_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ISSUE CURSOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r        <= '0;
      way_r        <= '0;
      issued_all_r <= 1'b0;
      issued_r     <= '0;
    end else if (state_r == MT_IDLE) begin
      set_r        <= '0;
      way_r        <= '0;
      issued_all_r <= 1'b0;
      issued_r     <= '0;
    end else if (issue) begin
      issued_r <= issued_r + 1'b1;
      if (way_r == LAST_WAY) begin
        way_r <= '0;
        if (set_r == LAST_SET) begin
          issued_all_r <= 1'b1;
        end else begin
          set_r <= set_r + 1'b1;
        end
      end else begin
        way_r <= way_r + 1'b1;
      end
    end
  end

  assign o_mt_valid = (state_r == MT_WALK) && !issued_all_r;

  always_comb begin
    o_mt_op        = '0;
    o_mt_op.cls    = CLS_MT;
    o_mt_op.op     = invalidate_r ? OP_INVALIDATE : OP_CLEAN;
    o_mt_op.line   = LINE_W'(set_r);
    o_mt_op.way    = way_r;
    o_mt_op.by_pid = by_pid_r;
    o_mt_op.pid    = pid_r;
  end

  assign o_maint_lo = lo_r;
  assign o_maint_hi = hi_r;

  // COMMIT COUNT
  // Returned operations are retried by the ingress and can commit in any order, so completion
  // counts commits rather than tracking which set and way is done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
    end else if (state_r == MT_IDLE) begin
      committed_r <= '0;
    end else if (mt_commit) begin
      committed_r <= committed_r + 1'b1;
    end
  end

  // WRITE-BACK FLUSH
  // The free vector is registered in the trackers, so it shows the entries allocated up to the
  // previous cycle. The entry taken by the last commit itself is added here.
  always_comb begin
    last_alloc = '0;
    if (i_commit.valid && !i_commit.ret && i_commit.wb_alloc) begin
      last_alloc[i_commit.wb[WB_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    pending_nxt = pending_r & ~i_wb_free;
    if (state_r == MT_WALK) begin
      pending_nxt = ~i_wb_free | last_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  // WRITE ERRORS SEEN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_err_r <= 1'b0;
    end else if (state_r == MT_IDLE) begin
      wr_err_r <= 1'b0;
    end else if (i_wr_err) begin
      wr_err_r <= 1'b1;
    end
  end

  assign o_wr_err = wr_err_r || i_wr_err;
  assign o_busy   = (state_r != MT_IDLE);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_command;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == MT_IDLE);
  endproperty
  assert property (p_one_command)
  else $error("awl_cfg_maint: command started while one runs");

  property p_commit_in_walk;
    @(posedge i_clk) disable iff (!i_rst_n) mt_commit |-> (state_r == MT_WALK);
  endproperty
  assert property (p_commit_in_walk)
  else $error("awl_cfg_maint: maintenance commit outside a walk");

  property p_commit_after_issue;
    @(posedge i_clk) disable iff (!i_rst_n) mt_commit |-> (committed_r < issued_r);
  endproperty
  assert property (p_commit_after_issue)
  else $error("awl_cfg_maint: more commits than issued operations");

  property p_op_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_mt_valid && !i_mt_ready) |=> (o_mt_valid && $stable(
        o_mt_op
    ));
  endproperty
  assert property (p_op_held)
  else $error("awl_cfg_maint: operation changed while stalled");

  property p_issue_count;
    @(posedge i_clk) disable iff (!i_rst_n) issued_all_r |-> (32'(issued_r) == OPS);
  endproperty
  assert property (p_issue_count)
  else $error("awl_cfg_maint: walk issued %0d operations", issued_r);

  property p_cursor_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_mt_valid |-> ((32'(set_r) < SETS) && (32'(way_r) < WAYS));
  endproperty
  assert property (p_cursor_in_range)
  else $error("awl_cfg_maint: operation for set %0d way %0d", set_r, way_r);

  property p_walk_after_init;
    @(posedge i_clk) disable iff (!i_rst_n) o_mt_valid |-> i_init_done;
  endproperty
  assert property (p_walk_after_init)
  else $error("awl_cfg_maint: operation issued during the tag init walk");

  logic [WB_ENTRIES-1:0] flush_added;  // entries that would join the flush set
  assign flush_added = pending_nxt & ~pending_r;

  property p_flush_set_shrinks;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == MT_FLUSH) |-> (flush_added == '0);
  endproperty
  assert property (p_flush_set_shrinks)
  else $error("awl_cfg_maint: write-back entry added to the flush set after the last commit");

  property p_finish_ends_command;
    @(posedge i_clk) disable iff (!i_rst_n) o_finish |=> (state_r == MT_IDLE);
  endproperty
  assert property (p_finish_ends_command)
  else $error("awl_cfg_maint: command still busy after its completion");
`endif

endmodule
