// Issue register, the shadow of the operations in P1 to P4, and the data bank room.
module awl_ingress_issue
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int ENTRIES = 40,
    parameter int SHADOW = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // PICK
    input logic     [ENTRIES-1:0] i_pick,
    input logic                   i_pick_valid,
    input pipe_op_t               i_pick_op,
    input logic                   i_hold,

    // ISSUE
    input  logic     [      TAG_BANKS-1:0]                      i_tag_bank_stall,
    input  logic     [     DATA_BANKS-1:0][   BANK_Q_CNT_W-1:0] i_bank_q_free,
    output logic                                                o_issue_valid,
    output pipe_op_t                                            o_issue_op,
    output logic                                                o_pending,
    output logic     [$clog2(ENTRIES)-1:0]                      o_pending_idx,
    output logic                                                o_pending_mt,
    output logic                                                o_cancel,
    output logic     [    PIPE_STAGES-1:0]                      o_stage_valid,
    output logic     [    PIPE_STAGES-1:0][$clog2(ENTRIES)-1:0] o_stage_idx,

    // SHADOW AND ROOM
    input  logic [    LINE_W-1:0] i_core_line,
    input  logic [    LINE_W-1:0] i_stash_line,
    input  logic [    LINE_W-1:0] i_in_line,
    output logic [    SHADOW-1:0] o_core_shadow,
    output logic [    SHADOW-1:0] o_stash_shadow,
    output logic [    SHADOW-1:0] o_in_shadow,
    output logic [DATA_BANKS-1:0] o_bank_room
);

  localparam int SET_W = $clog2(SETS);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int STAGES = PIPE_STAGES;
  localparam int ROOM_W = BANK_Q_CNT_W + 1;

  // ISSUE REGISTER
  logic                   issue_valid_r;
  logic     [ENTRY_W-1:0] issue_idx_r;
  pipe_op_t               issue_op_r;
  logic                   issue_mt;
  logic                   issue_stall;
  logic     [ENTRY_W-1:0] pick_idx;

  always_comb begin
    pick_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (i_pick[i]) pick_idx |= ENTRY_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= i_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_idx_r <= pick_idx;
    issue_op_r  <= i_pick_op;
  end

  assign issue_mt = (issue_op_r.cls == CLS_MT);

  // The tag pipeline may raise a bank stall after the pick, so the stall is checked again here and
  // the op goes back to its entry instead of issuing. The hold is checked again too, because an
  // older entry returned by the commit of the pick cycle was not yet marked as waiting.
  assign issue_stall = i_tag_bank_stall[tag_bank_of(issue_op_r.line[SET_IDX_W-1:0], SET_W)];
  assign o_cancel = issue_valid_r && (issue_stall || i_hold);
  assign o_issue_valid = issue_valid_r && !o_cancel;
  assign o_issue_op = issue_op_r;
  assign o_pending = issue_valid_r;
  assign o_pending_idx = issue_idx_r;
  assign o_pending_mt = issue_mt;

  // PIPELINE SHADOW
  logic [STAGES-1:0]              stage_valid_r;
  logic [STAGES-1:0]              stage_mt_r;
  logic [STAGES-1:0][ LINE_W-1:0] stage_line_r;
  logic [STAGES-1:0][ENTRY_W-1:0] stage_idx_r;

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
    stage_idx_r  <= {stage_idx_r[STAGES-2:0], issue_idx_r};
  end

  assign o_stage_valid = stage_valid_r;
  assign o_stage_idx   = stage_idx_r;

  function automatic logic [SHADOW-1:0] shadow_of(input logic [LINE_W-1:0] line);
    logic [SHADOW-1:0] hit;
    hit[0] = issue_valid_r && !issue_mt && (issue_op_r.line == line);
    for (int s = 1; s < SHADOW; s++) begin
      hit[s] = stage_valid_r[s-1] && !stage_mt_r[s-1] && (stage_line_r[s-1] == line);
    end
    return hit;
  endfunction

  // The function reads the pipeline shadow as well as its argument, so it is called from an
  // always_comb block, which is sensitive to both.
  always_comb begin
    o_core_shadow  = shadow_of(i_core_line);
    o_stash_shadow = shadow_of(i_stash_line);
    o_in_shadow    = shadow_of(i_in_line);
  end

  // DATA BANK ROOM
  // Every op in P0 to P4 may still claim two queue slots of its bank.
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
      o_bank_room[b] = (ROOM_W'(i_bank_q_free[b]) >= need);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_issue_bank_open;
    @(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> !i_tag_bank_stall[tag_bank_of(
        o_issue_op.line[SET_IDX_W-1:0], SET_W
    )];
  endproperty
  assert property (p_issue_bank_open)
  else $error("awl_ingress_issue: issue to a stalled tag bank");

  for (genvar s = 0; s < STAGES; s++) begin : g_line_check
    property p_one_op_per_line;
      @(posedge i_clk) disable iff (!i_rst_n)
      (o_issue_valid && !issue_mt && stage_valid_r[s] && !stage_mt_r[s]) |->
          (stage_line_r[s] != o_issue_op.line);
    endproperty
    assert property (p_one_op_per_line)
    else $error("awl_ingress_issue: two ops to one line in the tag pipeline");
  end

  cover property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r && i_hold && !issue_stall);
`endif

endmodule
