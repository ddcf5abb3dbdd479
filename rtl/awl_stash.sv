// Stash quota decision and the coalescing hint queue.
module awl_stash
  import awl_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic    [ PID_W-1:0] i_q_pid,
    output logic                 o_q_over_quota,
    input  logic    [ PARTS-1:0] i_part_at_max,
    // Each unit reads only its own fields of the shared commit record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t              i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_slot_release,
    input  cls_e                 i_slot_release_cls,
    input  logic    [SLOT_W-1:0] i_slot_release_slot,
    output logic                 o_hint_valid,
    input  logic                 i_hint_ready,
    output logic    [CORE_W-1:0] o_hint_core,
    output logic    [LINE_W-1:0] o_hint_line,
    output logic                 o_hint_drop
);

  localparam int SLOTS = 1 << SLOT_W;
  localparam int COUNT_W = $clog2(HINT_DEPTH + 1);
  localparam int IDX_W = $clog2(HINT_DEPTH);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(HINT_DEPTH);

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [LINE_W-1:0] line;
  } hint_t;

  // Pending hints, one per stash slot
  logic  [     SLOTS-1:0] pend_valid_r;
  logic  [     SLOTS-1:0] pend_valid_nxt;
  hint_t [     SLOTS-1:0] pend_r;
  logic                   record;
  logic                   release_st;
  logic                   move;
  hint_t                  moving;

  // Hint staged on its way from a released slot to the queue
  logic                   stage_valid_r;
  hint_t                  stage_r;
  logic                   popped_valid_r;  // head left in the release cycle
  hint_t                  popped_r;

  // Queue, head at entry 0
  hint_t [HINT_DEPTH-1:0] queue_r;
  hint_t [HINT_DEPTH-1:0] queue_nxt;
  logic  [   COUNT_W-1:0] count_r;
  logic  [   COUNT_W-1:0] count_nxt;
  logic  [     IDX_W-1:0] tail;
  logic  [HINT_DEPTH-1:0] match;
  logic                   popped_match;
  logic                   merge;
  logic                   full;
  logic                   enqueue;
  logic                   drop;
  logic                   pop;
  logic                   drop_r;

  // QUOTA QUERY
  assign o_q_over_quota = i_part_at_max[i_q_pid];

  // PENDING HINTS
  assign record = i_commit.valid && !i_commit.ret && (i_commit.op.cls == CLS_ST)
      && i_commit.op.hint && i_commit.llc_written;
  assign release_st = i_slot_release && (i_slot_release_cls == CLS_ST);
  assign move = release_st && pend_valid_r[i_slot_release_slot];
  assign moving = pend_r[i_slot_release_slot];

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    if (release_st) begin
      pend_valid_nxt[i_slot_release_slot] = 1'b0;
    end
    if (record) begin
      pend_valid_nxt[i_commit.op.slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record) begin
      pend_r[i_commit.op.slot] <= '{core: i_commit.op.core, line: i_commit.op.line};
    end
  end

  // STAGE
  // The release cycle only reads the pending hint, to keep the line match off the slot port. The
  // next cycle decides against the queue of the release cycle, the entries now queued plus the
  // head that left in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= 1'b0;
      popped_valid_r <= 1'b0;
    end else begin
      stage_valid_r  <= move;
      popped_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      stage_r <= moving;
    end
    if (pop) begin
      popped_r <= queue_r[0];
    end
  end

  // MERGE OR DROP
  for (genvar i = 0; i < HINT_DEPTH; i++) begin : g_match
    assign match[i] = (COUNT_W'(i) < count_r) && (queue_r[i] == stage_r);
  end

  assign popped_match = popped_valid_r && (popped_r == stage_r);

  // A hint that found the queue full is dropped even when the head left in the release cycle.
  assign merge = (|match) || popped_match;
  assign full = (count_r == FULL_COUNT) || (popped_valid_r && (count_r == FULL_COUNT - 1'b1));
  assign pop = o_hint_valid && i_hint_ready;
  assign enqueue = stage_valid_r && !merge && !full;
  assign drop = stage_valid_r && !merge && full;

  // QUEUE
  assign tail = pop ? count_r[IDX_W-1:0] - 1'b1 : count_r[IDX_W-1:0];

  always_comb begin
    queue_nxt = queue_r;
    if (pop) begin
      for (int i = 0; i < HINT_DEPTH - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
    end
    if (enqueue) begin
      queue_nxt[tail] = stage_r;
    end
  end

  always_comb begin
    count_nxt = count_r;
    if (enqueue && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !enqueue) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      drop_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      drop_r  <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_hint_valid = (count_r != '0);
  assign o_hint_core  = queue_r[0].core;
  assign o_hint_line  = queue_r[0].line;
  assign o_hint_drop  = drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic queue_unique(input hint_t [HINT_DEPTH-1:0] queue,
                                        input logic [COUNT_W-1:0] count);
    logic unique_hints = 1'b1;
    for (int i = 0; i < HINT_DEPTH; i++) begin
      for (int j = i + 1; j < HINT_DEPTH; j++) begin
        if (COUNT_W'(j) < count) unique_hints &= (queue[i] != queue[j]);
      end
    end
    return unique_hints;
  endfunction

  function automatic logic queued(input hint_t [HINT_DEPTH-1:0] queue,
                                  input logic [COUNT_W-1:0] count, input hint_t hint);
    logic found = 1'b0;
    for (int i = 0; i < HINT_DEPTH; i++) begin
      if (COUNT_W'(i) < count) found |= (queue[i] == hint);
    end
    return found;
  endfunction

  property p_pending_not_overwritten;
    @(posedge i_clk) disable iff (!i_rst_n) record |-> !pend_valid_r[i_commit.op.slot];
  endproperty
  assert property (p_pending_not_overwritten)
  else $error("awl_stash: pending hint of slot %0d overwritten", i_commit.op.slot);

  property p_release_after_record;
    @(posedge i_clk) disable iff (!i_rst_n)
    (record && release_st) |-> (i_slot_release_slot != i_commit.op.slot);
  endproperty
  assert property (p_release_after_record)
  else $error("awl_stash: slot released in the cycle of its hint commit");

  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(popped_valid_r) <= (COUNT_W + 1)'(FULL_COUNT);
  endproperty
  assert property (p_count_bounded)
  else $error("awl_stash: hint queue count out of range");

  property p_queue_unique;
    @(posedge i_clk) disable iff (!i_rst_n) queue_unique(
        queue_r, count_r
    );
  endproperty
  assert property (p_queue_unique)
  else $error("awl_stash: equal hints queued twice");

  property p_popped_unique;
    @(posedge i_clk) disable iff (!i_rst_n) popped_valid_r |-> !queued(
        queue_r, count_r, popped_r
    );
  endproperty
  assert property (p_popped_unique)
  else $error("awl_stash: head that left is still queued");

  property p_stage_load;
    @(posedge i_clk) disable iff (!i_rst_n) move |=> (stage_valid_r && (stage_r == $past(
        moving
    )));
  endproperty
  assert property (p_stage_load)
  else $error("awl_stash: released hint not staged");

  property p_stage_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !move |=> !stage_valid_r;
  endproperty
  assert property (p_stage_idle)
  else $error("awl_stash: hint staged without a release");

  property p_hint_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_hint_valid && !i_hint_ready) |=>
        (o_hint_valid && $stable(
        o_hint_core
    ) && $stable(
        o_hint_line
    ));
  endproperty
  assert property (p_hint_stable)
  else $error("awl_stash: hint changed while stalled");

  property p_merge_one_entry;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {popped_match, match}
    );
  endproperty
  assert property (p_merge_one_entry)
  else $error("awl_stash: new hint matches more than one queued hint");
`endif

endmodule
