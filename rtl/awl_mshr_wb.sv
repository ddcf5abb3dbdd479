// Write-back entries with their forward counts, search and AW requests.
module awl_mshr_wb
  import awl_pkg::*;
  import awl_mshr_pkg::*;
#(
    parameter int WB_ENTRIES = 16
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input commit_t i_commit,

    // SEARCH
    input  logic                i_lk_valid,
    input  logic [  LINE_W-1:0] i_lk_line,
    output logic                o_lk_hit,
    output logic [WB_IDX_W-1:0] o_lk_idx,
    output logic                o_lk_fwd_ok,

    // STATE
    output logic [WB_ENTRIES-1:0]             o_free,
    output logic                              o_evt_free,
    output logic [    MAX_WB-1:0]             o_busy,
    output logic [    MAX_WB-1:0][LINE_W-1:0] o_line,
    output logic [    MAX_WB-1:0]             o_release,

    // AW AND B
    output logic                o_aw_valid,
    input  logic                i_aw_ready,
    output logic [WB_IDX_W-1:0] o_aw_wb,
    output logic [  LINE_W-1:0] o_aw_line,
    input  logic                i_b_valid,
    input  logic [WB_IDX_W-1:0] i_b_wb,
    input  logic                i_b_err,

    // LINE STORE
    input logic                i_ready_valid,
    input logic [WB_IDX_W-1:0] i_ready_idx,
    input logic                i_fwd_done_valid,
    input logic [WB_IDX_W-1:0] i_fwd_done_idx,

    output logic              o_wr_err,
    output logic [LINE_W-1:0] o_wr_err_line
);

  localparam int QUEUE_CNT_W = $clog2(WB_ENTRIES + 1);
  localparam logic [FWD_CNT_W-1:0] FWD_ONE = FWD_CNT_W'(1);

  // ENTRY STATE
  entry_state_e                                  state_r       [WB_ENTRIES];
  entry_state_e                                  state_nxt     [WB_ENTRIES];
  logic         [ WB_ENTRIES-1:0][FWD_CNT_W-1:0] fwd_r;
  logic         [ WB_ENTRIES-1:0][FWD_CNT_W-1:0] fwd_nxt;
  wb_kind_e                                      kind_r        [WB_ENTRIES];
  logic         [     LINE_W-1:0]                line_r        [WB_ENTRIES];

  // EVENTS PER ENTRY
  logic                                          commit_live;
  logic         [ WB_ENTRIES-1:0]                busy;
  logic         [ WB_ENTRIES-1:0]                fwd_ok;
  logic         [ WB_ENTRIES-1:0]                hit_alloc;
  logic         [ WB_ENTRIES-1:0]                hit_fwd;
  logic         [ WB_ENTRIES-1:0]                hit_ready;
  logic         [ WB_ENTRIES-1:0]                hit_aw;
  logic         [ WB_ENTRIES-1:0]                hit_b;
  logic         [ WB_ENTRIES-1:0]                hit_fwd_done;
  logic         [ WB_ENTRIES-1:0]                last_forward;
  logic         [ WB_ENTRIES-1:0]                release_now;

  // SEARCH
  logic         [ WB_ENTRIES-1:0]                lk_match;
  logic         [   WB_IDX_W-1:0]                lk_idx;
  logic                                          lk_hit_r;
  logic         [   WB_IDX_W-1:0]                lk_idx_r;
  logic                                          lk_fwd_ok_r;

  // AW QUEUE
  logic                                          aw_fire;
  logic                                          queue_full;
  logic                                          queue_empty;
  logic         [   WB_IDX_W-1:0]                queue_head;
  logic         [QUEUE_CNT_W-1:0]                queue_count;
  logic         [     LINE_W-1:0]                head_line;

  // ERROR REPORT AND FREE EVENT
  logic                                          wr_err_r;
  logic         [     LINE_W-1:0]                wr_err_line_r;
  logic         [     LINE_W-1:0]                b_line;
  logic                                          evt_free_r;

  // EVENT DECODE
  assign commit_live = i_commit.valid && !i_commit.ret;
  assign aw_fire = o_aw_valid && i_aw_ready;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      hit_alloc[e]    = commit_live && i_commit.wb_alloc && (i_commit.wb == WB_IDX_W'(e));
      hit_fwd[e]      = commit_live && i_commit.wb_fwd && (i_commit.wb_ref == WB_IDX_W'(e));
      hit_ready[e]    = i_ready_valid && (i_ready_idx == WB_IDX_W'(e));
      hit_aw[e]       = aw_fire && (queue_head == WB_IDX_W'(e));
      hit_b[e]        = i_b_valid && (i_b_wb == WB_IDX_W'(e));
      hit_fwd_done[e] = i_fwd_done_valid && (i_fwd_done_idx == WB_IDX_W'(e));
    end
  end

  // STATE VECTORS
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      busy[e] = (state_r[e] != ENTRY_FREE);
      fwd_ok[e] = (state_r[e] inside {ENTRY_DATA_WAIT, ENTRY_DATA_READY, ENTRY_ISSUED}) &&
          (kind_r[e] != WB_AROUND);
    end
  end

  assign o_free = ~busy;

  // RELEASE
  // An entry leaves once its B is in and no forward is left to read, and never in the cycle a
  // forward to it commits, because that forward still has to read the line store.
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      last_forward[e] = (fwd_r[e] == '0) || ((fwd_r[e] == FWD_ONE) && hit_fwd_done[e]);
      release_now[e] = (((state_r[e] == ENTRY_ISSUED) && hit_b[e]) ||
                        (state_r[e] == ENTRY_DRAINING)) && last_forward[e] && !hit_fwd[e];
    end
  end

  // NEXT STATE
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      state_nxt[e] = state_r[e];
      unique case (state_r[e])
        ENTRY_FREE: begin
          if (hit_alloc[e]) begin
            state_nxt[e] = ENTRY_DATA_WAIT;
          end
        end
        ENTRY_DATA_WAIT: begin
          if (hit_ready[e]) begin
            state_nxt[e] = ENTRY_DATA_READY;
          end
        end
        ENTRY_DATA_READY: begin
          if (hit_aw[e]) begin
            state_nxt[e] = ENTRY_ISSUED;
          end
        end
        ENTRY_ISSUED: begin
          if (hit_b[e]) begin
            state_nxt[e] = release_now[e] ? ENTRY_FREE : ENTRY_DRAINING;
          end
        end
        ENTRY_DRAINING: begin
          if (release_now[e]) begin
            state_nxt[e] = ENTRY_FREE;
          end
        end
        default: begin
          state_nxt[e] = ENTRY_FREE;
        end
      endcase

      fwd_nxt[e] = fwd_r[e];
      if (hit_alloc[e]) begin
        fwd_nxt[e] = '0;
      end else if (hit_fwd[e] && !hit_fwd_done[e]) begin
        fwd_nxt[e] = fwd_r[e] + 1'b1;
      end else if (!hit_fwd[e] && hit_fwd_done[e]) begin
        fwd_nxt[e] = fwd_r[e] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        state_r[e] <= ENTRY_FREE;
      end
      fwd_r      <= '0;
      evt_free_r <= 1'b0;
    end else begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        state_r[e] <= state_nxt[e];
      end
      fwd_r      <= fwd_nxt;
      evt_free_r <= (release_now != '0);
    end
  end

  assign o_evt_free = evt_free_r;

  // ENTRY FIELDS
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (hit_alloc[e]) begin
        kind_r[e] <= i_commit.wb_kind;
        line_r[e] <= i_commit.wb_line;
      end
    end
  end

  // VIEW FOR THE TRACKERS
  always_comb begin
    o_busy    = '0;
    o_line    = '0;
    o_release = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      o_busy[e]    = busy[e];
      o_line[e]    = line_r[e];
      o_release[e] = release_now[e];
    end
  end

  // SEARCH
  always_comb begin
    lk_idx = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      lk_match[e] = busy[e] && (line_r[e] == i_lk_line);
      if (lk_match[e]) begin
        lk_idx = lk_idx | WB_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_hit_r    <= 1'b0;
      lk_idx_r    <= '0;
      lk_fwd_ok_r <= 1'b0;
    end else begin
      lk_hit_r    <= i_lk_valid && (lk_match != '0);
      lk_idx_r    <= lk_idx;
      lk_fwd_ok_r <= i_lk_valid && ((lk_match & fwd_ok) != '0);
    end
  end

  assign o_lk_hit    = lk_hit_r;
  assign o_lk_idx    = lk_idx_r;
  assign o_lk_fwd_ok = lk_fwd_ok_r;

  // AW QUEUE
  // Entries queue for AW in the order their data became ready.
  awl_fifo #(
      .WIDTH(WB_IDX_W),
      .DEPTH(WB_ENTRIES)
  ) u_aw_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ready_valid),
      .i_data (i_ready_idx),
      .o_full (queue_full),
      .i_pop  (aw_fire),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  always_comb begin
    head_line = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (queue_head == WB_IDX_W'(e)) begin
        head_line = head_line | line_r[e];
      end
    end
  end

  assign o_aw_valid = !queue_empty;
  assign o_aw_wb    = queue_head;
  assign o_aw_line  = head_line;

  // WRITE ERROR REPORT
  always_comb begin
    b_line = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (i_b_wb == WB_IDX_W'(e)) begin
        b_line = b_line | line_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_err_r <= 1'b0;
    end else begin
      wr_err_r <= i_b_valid && i_b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) begin
      wr_err_line_r <= b_line;
    end
  end

  assign o_wr_err      = wr_err_r;
  assign o_wr_err_line = wr_err_line_r;

  // UNUSED
  logic unused_wb;
  assign unused_wb = ^{i_commit, queue_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WB_ENTRIES-1:0] same_line;
  logic [WB_ENTRIES-1:0] pending;
  logic [WB_ENTRIES-1:0] queued;
  logic [WB_ENTRIES-1:0] issued;
  logic [WB_ENTRIES-1:0] forward_target;
  logic [WB_ENTRIES-1:0] fwd_empty;
  logic [WB_ENTRIES-1:0] fwd_full;
  logic [WB_ENTRIES-1:0] head_sel;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      head_sel[e] = (queue_head == WB_IDX_W'(e));
      same_line[e] = busy[e] && (line_r[e] == i_commit.wb_line);
      pending[e] = (state_r[e] == ENTRY_DATA_WAIT);
      queued[e] = (state_r[e] == ENTRY_DATA_READY);
      issued[e] = (state_r[e] == ENTRY_ISSUED);
      forward_target[e] = busy[e] && (kind_r[e] != WB_AROUND) && (line_r[e] == i_commit.op.line);
      fwd_empty[e] = (fwd_r[e] == '0);
      fwd_full[e] = (fwd_r[e] == '1);
    end
  end

  property p_one_entry_per_line;
    @(posedge i_clk) disable iff (!i_rst_n)
    (commit_live && i_commit.wb_alloc) |-> (same_line == '0);
  endproperty
  assert property (p_one_entry_per_line)
  else $error("awl_mshr_wb: second entry for line %h", i_commit.wb_line);

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    (commit_live && i_commit.wb_alloc) |-> ((hit_alloc != '0) && ((hit_alloc & busy) == '0));
  endproperty
  assert property (p_alloc_free)
  else $error("awl_mshr_wb: allocation of entry %0d, not free", i_commit.wb);

  property p_forward_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    (commit_live && i_commit.wb_fwd) |-> ((hit_fwd & forward_target) != '0);
  endproperty
  assert property (p_forward_legal)
  else
    $error("awl_mshr_wb: forward from entry %0d, free, partial or another line", i_commit.wb_ref);

  property p_ready_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_ready_valid |-> ((hit_ready & pending) != '0);
  endproperty
  assert property (p_ready_expected)
  else $error("awl_mshr_wb: data ready for entry %0d, not pending", i_ready_idx);

  property p_b_after_aw;
    @(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> ((hit_b & issued) != '0);
  endproperty
  assert property (p_b_after_aw)
  else $error("awl_mshr_wb: B for entry %0d, which has no AW", i_b_wb);

  property p_aw_queued;
    @(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> ((head_sel & queued) != '0);
  endproperty
  assert property (p_aw_queued)
  else $error("awl_mshr_wb: AW for entry %0d, not ready", o_aw_wb);

  property p_forward_count_positive;
    @(posedge i_clk) disable iff (!i_rst_n) i_fwd_done_valid |-> ((hit_fwd_done & fwd_empty) == '0);
  endproperty
  assert property (p_forward_count_positive)
  else $error("awl_mshr_wb: forward done for entry %0d with none pending", i_fwd_done_idx);

  property p_forward_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) (hit_fwd & fwd_full) == '0;
  endproperty
  assert property (p_forward_count_range)
  else $error("awl_mshr_wb: forward count overflow");

  property p_no_free_on_forward;
    @(posedge i_clk) disable iff (!i_rst_n) (release_now & hit_fwd) == '0;
  endproperty
  assert property (p_no_free_on_forward)
  else $error("awl_mshr_wb: entry freed in the cycle a forward to it commits");

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_ready_valid |-> !queue_full;
  endproperty
  assert property (p_queue_room)
  else $error("awl_mshr_wb: AW queue overflow");

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
        o_aw_wb
    ) && $stable(
        o_aw_line
    ));
  endproperty
  assert property (p_aw_stable)
  else $error("awl_mshr_wb: AW request changed while stalled");

  property p_free_no_forwards;
    @(posedge i_clk) disable iff (!i_rst_n) (busy | fwd_empty) == '1;
  endproperty
  assert property (p_free_no_forwards)
  else $error("awl_mshr_wb: free entry with forwards outstanding");
`endif

endmodule
