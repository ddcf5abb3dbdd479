// Line trackers with their readers, searches and AR, fill and invalidate requests.
module awl_mshr_trk
  import awl_pkg::*;
  import awl_mshr_pkg::*;
#(
    parameter int SETS     = 2048,
    parameter int WAYS     = 16,
    parameter int TRACKERS = 64
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input commit_t i_commit,

    // SEARCH
    input  logic                 i_lk_valid,
    input  logic [   LINE_W-1:0] i_lk_line,
    input  logic [SET_IDX_W-1:0] i_lk_set,
    output logic                 o_lk_hit,
    output logic [TRK_IDX_W-1:0] o_lk_idx,
    output logic                 o_lk_mergeable,
    output logic [ MAX_WAYS-1:0] o_lk_held_ways,

    // STATE
    output logic [TRACKERS-1:0] o_free,
    output logic [TRACKERS-1:0] o_sealed,
    output logic                o_evt_close,

    // WRITE-BACK ENTRIES
    input logic [MAX_WB-1:0]             i_wb_busy,
    input logic [MAX_WB-1:0][LINE_W-1:0] i_wb_line,
    input logic [MAX_WB-1:0]             i_wb_release,

    // AR
    output logic                 o_ar_valid,
    input  logic                 i_ar_ready,
    output logic [TRK_IDX_W-1:0] o_ar_trk,
    output logic [   LINE_W-1:0] o_ar_line,

    // FILLS
    input  logic                      i_fill_done_valid,
    input  logic      [TRK_IDX_W-1:0] i_fill_done_trk,
    input  logic      [ AXI_ID_W-1:0] i_fill_done_buf,
    input  logic                      i_fill_done_err,
    output logic                      o_fill_valid,
    input  logic                      i_fill_ready,
    output fill_cmd_t                 o_fill,
    input  logic                      i_fill_closed_valid,
    input  logic      [TRK_IDX_W-1:0] i_fill_closed_trk,

    // INVALIDATE OF A FAILED FILL
    output logic     o_in_valid,
    input  logic     i_in_ready,
    output pipe_op_t o_in_op,

    output logic              o_rd_err,
    output logic [LINE_W-1:0] o_rd_err_line
);

  localparam int SET_W = $clog2(SETS);
  localparam int PICK_W = $clog2(TRACKERS);
  localparam int READER_W = $clog2(MAX_READERS);
  localparam logic [RDR_CNT_W-1:0] FULL_COUNT = RDR_CNT_W'(MAX_READERS);
  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((64'd1 << WAYS) - 64'd1);
  localparam int FIELDS_W = $bits(trk_fields_t);
  localparam int READERS_W = $bits(trk_readers_t);
  localparam int FLOP_LIMIT_BITS = 4096;  // largest RAM that the synthesis wrapper keeps in flops
  // The payload is split in two RAMs, which go on macros wherever the whole payload would.
  localparam bit PAYLOAD_MACROS = (TRACKERS * (FIELDS_W + READERS_W)) > FLOP_LIMIT_BITS;

  // TRACKER STATE
  trk_state_e state_r[TRACKERS];
  trk_state_e state_nxt[TRACKERS];
  trk_state_e state[TRACKERS];
  logic [TRACKERS-1:0] new_r;  // allocated by the last commit
  logic [TRACKERS-1:0] new_nxt;
  logic new_wait_r;
  logic [TRACKERS-1:0][RDR_CNT_W-1:0] count_r;  // readers, 1 to 4
  logic [TRACKERS-1:0][RDR_CNT_W-1:0] count_nxt;
  logic [LINE_W-1:0] line_r[TRACKERS];
  logic [SET_W-1:0] set_r[TRACKERS];
  logic [WAY_IDX_W-1:0] way_r[TRACKERS];
  logic [TRACKERS-1:0] has_way_r;
  logic [PID_W-1:0] pid_r[TRACKERS];
  logic [WB_IDX_W-1:0] wait_r[TRACKERS];
  logic [TRACKERS-1:0] err_r;
  logic [AXI_ID_W-1:0] buf_r[TRACKERS];  // fill buffer holding the line
  logic [TRACKERS-1:0] fields_load;  // trackers taking the commit fields

  // PAYLOAD RAM
  logic payload_wr_en;
  logic [PICK_W-1:0] payload_wr_idx;
  trk_fields_t fields_wr;
  trk_fields_t fields_rd;
  trk_readers_t readers_wr;
  trk_readers_t readers_mask;
  trk_readers_t readers_rd;
  logic [TRACKERS-1:0][MAX_READERS-1:0] slot_open;  // reader slots a write would fill
  logic [MAX_READERS-1:0] slot_write;
  reader_t new_reader;

  // LINE READ PORT
  logic err_read;
  logic [PICK_W-1:0] line_rd_idx;
  logic [LINE_W-1:0] line_rd;

  // STATE VECTORS
  logic [TRACKERS-1:0] open;
  logic [TRACKERS-1:0] mergeable;
  logic [TRACKERS-1:0] ar_pend;
  logic [TRACKERS-1:0] sealed_wait;
  logic [TRACKERS-1:0] err_pend;

  // EVENTS PER TRACKER
  logic commit_live;
  logic alloc;
  logic alloc_wait;
  logic [MAX_WB-1:0] wb_hold;
  logic merge;
  logic err_commit;
  logic [TRACKERS-1:0] hit_alloc;
  logic [TRACKERS-1:0] hit_merge;
  logic [TRACKERS-1:0] hit_fill_done;
  logic [TRACKERS-1:0] hit_closed;
  logic [TRACKERS-1:0] hit_err_commit;
  logic [TRACKERS-1:0] wait_over;
  logic [TRACKERS-1:0] close;

  // SEARCH
  logic [TRACKERS-1:0] lk_match;
  logic [TRK_IDX_W-1:0] lk_idx;
  logic [MAX_WAYS-1:0] lk_held;
  logic lk_hit_r;
  logic [TRK_IDX_W-1:0] lk_idx_r;
  logic lk_mergeable_r;
  logic [MAX_WAYS-1:0] lk_held_r;

  // AR REGISTER
  logic ar_pick_valid;
  logic [PICK_W-1:0] ar_pick_idx;
  logic ar_open;
  logic ar_load;
  logic ar_fire;
  logic ar_valid_r;
  logic [TRK_IDX_W-1:0] ar_trk_r;
  logic [LINE_W-1:0] ar_line_r;

  // FILL COMMAND REGISTER
  logic fill_pick_valid;
  logic [PICK_W-1:0] fill_pick_idx;
  logic fill_load;
  logic fill_fire;
  logic fill_valid_r;
  logic [PICK_W-1:0] fill_trk_r;
  logic [RDR_CNT_W-1:0] fill_count_r;
  logic fill_err_r;
  logic [AXI_ID_W-1:0] fill_buf_r;

  // INVALIDATE REGISTER
  logic in_pick_valid;
  logic [PICK_W-1:0] in_pick_idx;
  logic in_open;
  logic in_load;
  logic in_fire;
  logic in_valid_r;
  pipe_op_t in_op_r;
  pipe_op_t in_op_next;

  // ERROR REPORT AND CLOSE EVENT
  logic rd_err_r;
  logic [LINE_W-1:0] rd_err_line_r;
  logic evt_close_r;

  // COMMIT DECODE
  // A new tracker waits only for an entry that still holds its line and is not freed in this
  // cycle, because the entry may have been freed and taken for another line since the search.
  assign commit_live = i_commit.valid && !i_commit.ret;
  assign alloc = commit_live && i_commit.trk_alloc;
  assign merge = commit_live && i_commit.trk_merge;
  assign err_commit = commit_live && (i_commit.op.op == OP_FILL_ERR);
  always_comb begin
    for (int e = 0; e < MAX_WB; e++) begin
      wb_hold[e] = i_wb_busy[e] && (i_wb_line[e] == i_commit.op.line) && !i_wb_release[e];
    end
  end

  assign alloc_wait = i_commit.trk_wait_wb && wb_hold[i_commit.wb_ref];

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      hit_alloc[t]      = alloc && (i_commit.trk == TRK_IDX_W'(t));
      hit_merge[t]      = merge && (i_commit.trk == TRK_IDX_W'(t));
      hit_err_commit[t] = err_commit && (i_commit.op.trk == TRK_IDX_W'(t));
      hit_fill_done[t]  = i_fill_done_valid && (i_fill_done_trk == TRK_IDX_W'(t));
      hit_closed[t]     = i_fill_closed_valid && (i_fill_closed_trk == TRK_IDX_W'(t));
      wait_over[t]      = i_wb_release[wait_r[t]];
    end
  end

  // CURRENT STATE
  // An allocation is kept for one cycle in new_r and new_wait_r rather than in state_r, so that
  // the commit decode drives one flop per tracker and not the next-state logic. Every reader of
  // the tracker state goes through this decode.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      state[t] = state_r[t];
      if (new_r[t] && (state_r[t] == TRK_FREE)) begin
        state[t] = new_wait_r ? TRK_WAIT_WB : TRK_AR_PEND;
      end
    end
  end

  // STATE VECTORS
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      open[t] = (state[t] != TRK_FREE);
      mergeable[t] = (state[t] inside {TRK_WAIT_WB, TRK_AR_PEND, TRK_AR_OUT, TRK_AR_SENT}) &&
          (count_r[t] != FULL_COUNT);
      o_sealed[t] = (state[t] inside {TRK_SEALED, TRK_FILL_OUT, TRK_FILLING, TRK_ERR_PEND,
                                      TRK_ERR_OUT, TRK_ERR_WAIT});
      ar_pend[t] = (state[t] == TRK_AR_PEND);
      sealed_wait[t] = (state[t] == TRK_SEALED);
      err_pend[t] = (state[t] == TRK_ERR_PEND);
    end
  end

  assign o_free = ~open;

  // NEXT STATE
  // Only one tracker at a time sits in each output register, so a fire needs no index.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      state_nxt[t] = state[t];
      new_nxt[t]   = 1'b0;
      close[t]     = 1'b0;
      unique case (state[t])
        TRK_FREE: begin
          new_nxt[t] = hit_alloc[t];
        end
        TRK_WAIT_WB: begin
          if (wait_over[t]) begin
            state_nxt[t] = TRK_AR_PEND;
          end
        end
        TRK_AR_PEND: begin
          if (ar_load && (ar_pick_idx == PICK_W'(t))) begin
            state_nxt[t] = TRK_AR_OUT;
          end
        end
        TRK_AR_OUT: begin
          if (ar_fire) begin
            state_nxt[t] = TRK_AR_SENT;
          end
        end
        TRK_AR_SENT: begin
          if (hit_fill_done[t]) begin
            state_nxt[t] = TRK_SEALED;
          end
        end
        TRK_SEALED: begin
          if (fill_load && (fill_pick_idx == PICK_W'(t))) begin
            state_nxt[t] = TRK_FILL_OUT;
          end
        end
        TRK_FILL_OUT: begin
          if (fill_fire) begin
            state_nxt[t] = (err_r[t] && has_way_r[t]) ? TRK_ERR_PEND : TRK_FILLING;
          end
        end
        TRK_FILLING: begin
          if (hit_closed[t]) begin
            state_nxt[t] = TRK_FREE;
            close[t]     = 1'b1;
          end
        end
        TRK_ERR_PEND: begin
          if (in_load && (in_pick_idx == PICK_W'(t))) begin
            state_nxt[t] = TRK_ERR_OUT;
          end
        end
        TRK_ERR_OUT: begin
          if (in_fire) begin
            state_nxt[t] = TRK_ERR_WAIT;
          end
        end
        TRK_ERR_WAIT: begin
          if (hit_err_commit[t]) begin
            state_nxt[t] = TRK_FREE;
            close[t]     = 1'b1;
          end
        end
        default: begin
          state_nxt[t] = TRK_FREE;
        end
      endcase

      // A free tracker holds a count of one, ready for its allocation
      count_nxt[t] = open[t] ? count_r[t] : RDR_CNT_W'(1);
      if (hit_merge[t]) begin
        count_nxt[t] = count_r[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TRACKERS; t++) begin
        state_r[t] <= TRK_FREE;
      end
      new_r       <= '0;
      new_wait_r  <= 1'b0;
      count_r     <= '0;
      evt_close_r <= 1'b0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        state_r[t] <= state_nxt[t];
      end
      new_r       <= new_nxt;
      new_wait_r  <= alloc_wait;
      count_r     <= count_nxt;
      evt_close_r <= (close != '0);
    end
  end

  assign o_evt_close = evt_close_r;

  // TRACKER FIELDS
  // Only the allocated tracker loads the commit fields, to keep the wide commit bus from toggling
  // the field flops of every free tracker. The enable is the decode that sets new_r, which stays
  // out of the next-state logic.
  assign fields_load = hit_alloc & ~open;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (fields_load[t]) begin
        line_r[t]    <= i_commit.op.line;
        set_r[t]     <= i_commit.set[SET_W-1:0];
        way_r[t]     <= i_commit.way;
        has_way_r[t] <= i_commit.trk_has_way;
        pid_r[t]     <= i_commit.op.pid;
        wait_r[t]    <= i_commit.wb_ref;
      end
      if (hit_fill_done[t]) begin
        err_r[t] <= i_fill_done_err;
        buf_r[t] <= i_fill_done_buf;
      end
    end
  end

  // PAYLOAD
  // An allocation writes the fields and its reader into every slot, and a merge writes only the
  // slot after the last reader. A tracker is never read for its fill in the cycle it is written,
  // because a merge into a sealed tracker is returned at P4.
  assign new_reader = '{src: i_commit.op.src, rtag: i_commit.op.rtag};
  assign payload_wr_en = alloc || merge;
  assign payload_wr_idx = i_commit.trk[PICK_W-1:0];

  always_comb begin
    fields_wr         = '0;
    fields_wr.line    = i_commit.op.line;
    fields_wr.set     = SET_IDX_W'(i_commit.set[SET_W-1:0]);
    fields_wr.way     = i_commit.way;
    fields_wr.has_way = i_commit.trk_has_way;
    readers_wr        = {MAX_READERS{new_reader}};
  end

  // The reader mask is chosen by the tracker's own state, free for an allocation and open for a
  // merge, so that the wide mask does not wait for the commit outcome.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      slot_open[t] = open[t] ? (MAX_READERS'(1) << count_r[t][READER_W-1:0]) : '1;
    end
  end

  assign slot_write = slot_open[payload_wr_idx];

  always_comb begin
    for (int s = 0; s < MAX_READERS; s++) begin
      readers_mask[s] = {$bits(reader_t) {slot_write[s]}};
    end
  end

  awl_ram_2p #(
      .DEPTH        (TRACKERS),
      .WIDTH        (FIELDS_W),
      .ALWAYS_MACROS(PAYLOAD_MACROS)
  ) u_fields (
      .i_clk    (i_clk),
      .i_rd_en  (fill_load),
      .i_rd_addr(fill_pick_idx),
      .o_rd_data(fields_rd),
      .i_wr_en  (alloc),
      .i_wr_addr(payload_wr_idx),
      .i_wr_data(fields_wr),
      .i_wr_mask('1)
  );

  awl_ram_2p #(
      .DEPTH        (TRACKERS),
      .WIDTH        (READERS_W),
      .ALWAYS_MACROS(PAYLOAD_MACROS)
  ) u_readers (
      .i_clk    (i_clk),
      .i_rd_en  (fill_load),
      .i_rd_addr(fill_pick_idx),
      .o_rd_data(readers_rd),
      .i_wr_en  (payload_wr_en),
      .i_wr_addr(payload_wr_idx),
      .i_wr_data(readers_wr),
      .i_wr_mask(readers_mask)
  );

  // LINE READ PORT
  // AR, the invalidate and the read error report share one read of the line flops. The error report
  // goes first because it is due in the next cycle, then the rare invalidate, then AR.
  assign err_read = i_fill_done_valid && i_fill_done_err;
  assign in_open  = !in_valid_r || i_in_ready;
  assign in_load  = in_pick_valid && in_open && !err_read;
  assign ar_open  = !ar_valid_r || i_ar_ready;
  assign ar_load  = ar_pick_valid && ar_open && !err_read && !in_load;

  always_comb begin
    if (err_read) begin
      line_rd_idx = i_fill_done_trk[PICK_W-1:0];
    end else if (in_load) begin
      line_rd_idx = in_pick_idx;
    end else begin
      line_rd_idx = ar_pick_idx;
    end
  end

  assign line_rd = line_r[line_rd_idx];

  // SEARCH
  always_comb begin
    lk_idx  = '0;
    lk_held = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      lk_match[t] = open[t] && (line_r[t] == i_lk_line);
      if (lk_match[t]) begin
        lk_idx = lk_idx | TRK_IDX_W'(t);
      end
      if (open[t] && has_way_r[t] && (set_r[t] == i_lk_set[SET_W-1:0])) begin
        lk_held[way_r[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_hit_r       <= 1'b0;
      lk_idx_r       <= '0;
      lk_mergeable_r <= 1'b0;
      lk_held_r      <= '0;
    end else begin
      lk_hit_r       <= i_lk_valid && (lk_match != '0);
      lk_idx_r       <= lk_idx;
      lk_mergeable_r <= i_lk_valid && ((lk_match & mergeable) != '0);
      lk_held_r      <= i_lk_valid ? (lk_held & WAY_MASK) : '0;
    end
  end

  assign o_lk_hit       = lk_hit_r;
  assign o_lk_idx       = lk_idx_r;
  assign o_lk_mergeable = lk_mergeable_r;
  assign o_lk_held_ways = lk_held_r;

  // AR
  awl_mshr_pick #(
      .N(TRACKERS)
  ) u_ar_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ar_pend),
      .i_advance(ar_load),
      .o_valid  (ar_pick_valid),
      .o_idx    (ar_pick_idx)
  );

  assign ar_fire = ar_valid_r && i_ar_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_open) begin
      ar_valid_r <= ar_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_trk_r  <= TRK_IDX_W'(ar_pick_idx);
      ar_line_r <= line_rd;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_trk   = ar_trk_r;
  assign o_ar_line  = ar_line_r;

  // FILL COMMAND
  // A tracker is picked no earlier than the cycle after it sealed, so a reader merged in the
  // sealing cycle is already in its list. The payload RAM is read in the cycle of the pick and
  // holds its output until the next pick, which waits until the command is taken.
  // Read IDs are given in rotation, so the fill buffer is the one kept from the fill report and
  // cannot be derived from the tracker number.
  awl_mshr_pick #(
      .N(TRACKERS)
  ) u_fill_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (sealed_wait),
      .i_advance(fill_load),
      .o_valid  (fill_pick_valid),
      .o_idx    (fill_pick_idx)
  );

  assign fill_fire = fill_valid_r && i_fill_ready;
  assign fill_load = fill_pick_valid && (!fill_valid_r || i_fill_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else if (!fill_valid_r || i_fill_ready) begin
      fill_valid_r <= fill_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_load) begin
      fill_trk_r   <= fill_pick_idx;
      fill_count_r <= count_r[fill_pick_idx];
      fill_err_r   <= err_r[fill_pick_idx];
      fill_buf_r   <= buf_r[fill_pick_idx];
    end
  end

  always_comb begin
    o_fill         = '0;
    o_fill.trk     = TRK_IDX_W'(fill_trk_r);
    o_fill.buf_id  = fill_buf_r;
    o_fill.line    = fields_rd.line;
    o_fill.set     = fields_rd.set;
    o_fill.way     = fields_rd.way;
    o_fill.has_way = fields_rd.has_way;
    o_fill.readers = fill_count_r;
    o_fill.reader  = readers_rd;
    o_fill.err     = fill_err_r;
  end

  assign o_fill_valid = fill_valid_r;

  // INVALIDATE OF A FAILED FILL
  awl_mshr_pick #(
      .N(TRACKERS)
  ) u_in_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (err_pend),
      .i_advance(in_load),
      .o_valid  (in_pick_valid),
      .o_idx    (in_pick_idx)
  );

  assign in_fire = in_valid_r && i_in_ready;

  always_comb begin
    in_op_next      = '0;
    in_op_next.cls  = CLS_IN;
    in_op_next.op   = OP_FILL_ERR;
    in_op_next.line = line_rd;
    in_op_next.pid  = pid_r[in_pick_idx];
    in_op_next.way  = way_r[in_pick_idx];
    in_op_next.trk  = TRK_IDX_W'(in_pick_idx);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (in_open) begin
      in_valid_r <= in_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_load) begin
      in_op_r <= in_op_next;
    end
  end

  assign o_in_valid = in_valid_r;
  assign o_in_op    = in_op_r;

  // READ ERROR REPORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_r <= 1'b0;
    end else begin
      rd_err_r <= err_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_read) begin
      rd_err_line_r <= line_rd;
    end
  end

  assign o_rd_err      = rd_err_r;
  assign o_rd_err_line = rd_err_line_r;

  // UNUSED
  logic unused_trk;
  assign unused_trk = ^{i_lk_set, i_commit};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TRACKERS-1:0] same_line;
  logic [TRACKERS-1:0] same_way;
  logic [TRACKERS-1:0] ar_sent;
  logic [TRACKERS-1:0] closable;
  logic [TRACKERS-1:0] err_wait;
  logic [TRACKERS-1:0] new_free;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      same_line[t] = open[t] && (line_r[t] == i_commit.op.line);
      same_way[t] = open[t] && has_way_r[t] && (set_r[t] == i_commit.set[SET_W-1:0]) &&
          (way_r[t] == i_commit.way);
      ar_sent[t] = (state[t] == TRK_AR_SENT);
      closable[t] = (state[t] inside {TRK_FILLING, TRK_ERR_PEND, TRK_ERR_OUT, TRK_ERR_WAIT});
      err_wait[t] = (state[t] == TRK_ERR_WAIT);
      new_free[t] = !new_r[t] || (state_r[t] == TRK_FREE);
    end
  end

  property p_one_tracker_per_line;
    @(posedge i_clk) disable iff (!i_rst_n) alloc |-> (same_line == '0);
  endproperty
  assert property (p_one_tracker_per_line)
  else $error("awl_mshr_trk: second tracker for line %h", i_commit.op.line);

  property p_one_tracker_per_way;
    @(posedge i_clk) disable iff (!i_rst_n) (alloc && i_commit.trk_has_way) |-> (same_way == '0);
  endproperty
  assert property (p_one_tracker_per_way)
  else $error("awl_mshr_trk: two open trackers on set %0d way %0d", i_commit.set, i_commit.way);

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> ((hit_alloc != '0) && ((hit_alloc & open) == '0));
  endproperty
  assert property (p_alloc_free)
  else $error("awl_mshr_trk: allocation of tracker %0d, not free", i_commit.trk);

  property p_new_from_free;
    @(posedge i_clk) disable iff (!i_rst_n) new_free == '1;
  endproperty
  assert property (p_new_from_free)
  else $error("awl_mshr_trk: new tracker not free in state_r");

  property p_alloc_way_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    (alloc && i_commit.trk_has_way) |-> (32'(i_commit.way) < WAYS);
  endproperty
  assert property (p_alloc_way_legal)
  else $error("awl_mshr_trk: allocation into way %0d", i_commit.way);

  property p_alloc_or_merge;
    @(posedge i_clk) disable iff (!i_rst_n) !(alloc && merge);
  endproperty
  assert property (p_alloc_or_merge)
  else $error("awl_mshr_trk: allocation and merge in one commit");

  property p_merge_limit;
    @(posedge i_clk) disable iff (!i_rst_n) merge |-> ((hit_merge & mergeable) != '0);
  endproperty
  assert property (p_merge_limit)
  else $error("awl_mshr_trk: merge into tracker %0d, free, sealed or full", i_commit.trk);

  property p_fill_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_fill_done_valid |-> ((hit_fill_done & ar_sent) != '0);
  endproperty
  assert property (p_fill_expected)
  else $error("awl_mshr_trk: fill for tracker %0d without AR", i_fill_done_trk);

  property p_close_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_fill_closed_valid |-> ((hit_closed & closable) != '0);
  endproperty
  assert property (p_close_expected)
  else $error("awl_mshr_trk: close for tracker %0d without a fill command", i_fill_closed_trk);

  property p_invalidate_expected;
    @(posedge i_clk) disable iff (!i_rst_n) err_commit |-> ((hit_err_commit & err_wait) != '0);
  endproperty
  assert property (p_invalidate_expected)
  else $error("awl_mshr_trk: invalidate commit for tracker %0d not waiting", i_commit.op.trk);

  property p_invalidate_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
    err_commit |-> ((i_commit.op.line == line_r[i_commit.op.trk[PICK_W-1:0]]) &&
                    (i_commit.op.way == way_r[i_commit.op.trk[PICK_W-1:0]]));
  endproperty
  assert property (p_invalidate_matches)
  else
    $error("awl_mshr_trk: invalidate for tracker %0d carries another line or way", i_commit.op.trk);

  property p_fill_buffer_kept;
    @(posedge i_clk) disable iff (!i_rst_n) o_fill_valid |-> (o_fill.buf_id == buf_r[fill_trk_r]);
  endproperty
  assert property (p_fill_buffer_kept)
  else
    $error(
        "awl_mshr_trk: fill command for tracker %0d names buffer %0d, its fill reported %0d",
        fill_trk_r,
        o_fill.buf_id,
        buf_r[fill_trk_r]
    );

  property p_payload_read_not_written;
    @(posedge i_clk) disable iff (!i_rst_n)
    (fill_load && payload_wr_en) |-> (fill_pick_idx != payload_wr_idx);
  endproperty
  assert property (p_payload_read_not_written)
  else $error("awl_mshr_trk: fill read of tracker %0d in the cycle it is written", fill_pick_idx);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
        o_ar_trk
    ) && $stable(
        o_ar_line
    ));
  endproperty
  assert property (p_ar_stable)
  else $error("awl_mshr_trk: AR request changed while stalled");

  property p_fill_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_fill_valid && !i_fill_ready) |=> (o_fill_valid && $stable(
        o_fill
    ));
  endproperty
  assert property (p_fill_stable)
  else $error("awl_mshr_trk: fill command changed while stalled");

  property p_in_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_in_valid && !i_in_ready) |=> (o_in_valid && $stable(
        o_in_op
    ));
  endproperty
  assert property (p_in_stable)
  else $error("awl_mshr_trk: invalidate changed while stalled");

  logic [TRACKERS-1:0] count_legal;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      count_legal[t] = !open[t] || ((count_r[t] != '0) && (count_r[t] <= FULL_COUNT));
    end
  end

  property p_reader_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_legal == '1;
  endproperty
  assert property (p_reader_count_range)
  else $error("awl_mshr_trk: open tracker with no reader or more than four");
`endif

endmodule
