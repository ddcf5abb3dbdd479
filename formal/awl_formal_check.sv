// Tracker ownership, write-back accounting and answer bounds checked from the slice's records.
module awl_formal_check
  import awl_pkg::*;
#(
    parameter int SETS       = 2048,
    parameter int WAYS       = 16,
    parameter int TRACKERS   = 64,
    parameter int WB_ENTRIES = 16,
    parameter int RSP_BOUND  = 4096,  // cycles from accept to answer
    parameter int WB_BOUND   = 4096   // cycles from write-back decision to B
) (
    input logic i_clk,
    input logic i_rst_n,

    // SLICE INTERNALS
    input commit_t                  i_commit,
    input logic    [  TRACKERS-1:0] i_trk_free,
    input logic    [WB_ENTRIES-1:0] i_wb_free,

    // AXI WRITE CHANNELS
    input logic                i_awvalid,
    input logic                i_awready,
    input logic [AXI_ID_W-1:0] i_awid,
    input logic [  ADDR_W-1:0] i_awaddr,
    input logic                i_wvalid,
    input logic                i_wready,
    input logic                i_wlast,
    input logic                i_bvalid,
    input logic                i_bready,
    input logic [AXI_ID_W-1:0] i_bid,

    // CORE AND STASH PORTS
    input logic              i_watch_core,   // follow the core request accepted now
    input logic              i_watch_stash,  // follow the stash request accepted now
    input logic              i_creq_valid,
    input logic              i_creq_ready,
    input logic [       1:0] i_creq_opcode,
    input logic [ SRC_W-1:0] i_creq_src,
    input logic [RTAG_W-1:0] i_creq_tag,
    input logic              i_crsp_valid,
    input logic              i_crsp_ready,
    input logic [ SRC_W-1:0] i_crsp_src,
    input logic [RTAG_W-1:0] i_crsp_tag,
    input logic              i_crsp_last,
    input logic              i_ccmp_valid,
    input logic              i_ccmp_ready,
    input logic [ SRC_W-1:0] i_ccmp_src,
    input logic [RTAG_W-1:0] i_ccmp_tag,
    input logic              i_sreq_valid,
    input logic              i_sreq_ready,
    input logic [ SRC_W-1:0] i_sreq_src,
    input logic [RTAG_W-1:0] i_sreq_tag,
    input logic              i_scmp_valid,
    input logic              i_scmp_ready,
    input logic [ SRC_W-1:0] i_scmp_src,
    input logic [RTAG_W-1:0] i_scmp_tag
);

  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int CELLS = SETS * WAYS;
  localparam int CELL_W = SET_W + WAY_W;
  localparam int ENTRY_W = $clog2(WB_ENTRIES);
  localparam int QUEUE_W = $clog2(WB_ENTRIES + 1);
  localparam int AGE_W = $clog2(((RSP_BOUND > WB_BOUND) ? RSP_BOUND : WB_BOUND) + 2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef enum logic [1:0] {
    WATCH_READ  = 2'd0,  // core read or reserved opcode, answered on the response channel
    WATCH_WRITE = 2'd1,  // core write, answered by a completion
    WATCH_STASH = 2'd2   // stash port request, answered by a completion
  } watch_e;

  // COMMIT DECODE
  logic                    live;
  logic                    write_op;
  logic                    install;
  logic                    clean_only;
  logic   [    CELL_W-1:0] cell_idx;
  logic                    old_valid;
  logic                    old_dirty;
  logic   [    LINE_W-1:0] old_line;

  // SHADOW OF THE TAG ARRAY
  logic   [     CELLS-1:0] cell_valid_r;
  logic   [     CELLS-1:0] cell_dirty_r;
  logic   [    LINE_W-1:0] cell_line_r      [     CELLS];

  // SHADOW OF THE TRACKER LINES
  logic   [    LINE_W-1:0] trk_line_r       [  TRACKERS];
  logic   [  TRACKERS-1:0] trk_clash;

  // WRITE-BACK OBLIGATIONS
  logic   [WB_ENTRIES-1:0] ob_active_r;
  logic   [WB_ENTRIES-1:0] ob_aw_r;
  logic   [WB_ENTRIES-1:0] ob_w_r;
  logic   [WB_ENTRIES-1:0] ob_b_r;
  logic   [    LINE_W-1:0] ob_line_r        [WB_ENTRIES];
  logic   [     AGE_W-1:0] ob_age_r         [WB_ENTRIES];
  logic   [WB_ENTRIES-1:0] ob_freed;
  logic   [WB_ENTRIES-1:0] ob_late;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;
  logic   [   ENTRY_W-1:0] aw_entry;
  logic   [   ENTRY_W-1:0] b_entry;

  // W ORDER
  logic   [   ENTRY_W-1:0] w_queue_r        [WB_ENTRIES];
  logic   [   ENTRY_W-1:0] w_head_r;
  logic   [   QUEUE_W-1:0] w_count_r;
  logic                    w_beat_r;
  logic   [   ENTRY_W-1:0] w_entry;

  // WATCHED REQUEST
  logic                    core_take;
  logic                    stash_take;
  logic                    watch_start;
  logic                    watch_done;
  logic                    watch_r;
  watch_e                  watch_kind_r;
  logic   [     SRC_W-1:0] watch_src_r;
  logic   [    RTAG_W-1:0] watch_tag_r;
  logic   [     AGE_W-1:0] watch_age_r;

  // PROPERTY TERMS
  logic                    evict_dirty;
  logic                    evict_written;
  logic                    clean_written;
  logic                    evict_wb;
  logic                    install_on_dirty;
  logic                    live_hit;
  logic                    hit_found;
  logic                    aw_owed;
  logic                    w_owed;
  logic                    b_owed;
  logic   [WB_ENTRIES-1:0] freed_early;
  logic                    wb_late;
  logic                    rsp_late;

  assign live = i_commit.valid && !i_commit.ret;
  assign write_op = i_commit.bank_wr_full || i_commit.bank_wr_part;
  assign install  = live && ((i_commit.trk_alloc && i_commit.trk_has_way) ||
                             (i_commit.bank_wr_full && !i_commit.hit));
  assign clean_only = live && i_commit.wb_alloc && (i_commit.wb_kind == WB_CLEAN) &&
      !i_commit.evict;
  assign cell_idx = CELL_W'({i_commit.set[SET_W-1:0], i_commit.way[WAY_W-1:0]});
  assign old_valid = cell_valid_r[cell_idx];
  assign old_dirty = cell_dirty_r[cell_idx];
  assign old_line = cell_line_r[cell_idx];

  // LINES LEAVING THE CACHE
  // A dirty line may leave only with a write-back entry for that same line in the same commit.
  assign evict_dirty = live && i_commit.evict && old_valid && old_dirty;
  assign evict_written = i_commit.wb_alloc && i_commit.bank_rd_wb && (i_commit.wb_line == old_line);
  assign install_on_dirty = install && old_valid && old_dirty;
  assign live_hit = live && i_commit.hit;
  assign hit_found = old_valid && (old_line == i_commit.op.line);

  // A clean clears the dirty bit of its cell, so it must read that dirty line into its entry.
  assign clean_written = old_valid && old_dirty && i_commit.bank_rd_wb &&
      (i_commit.wb_line == old_line);

  // A victim or invalidate write-back carries an evicted dirty line, never a clean one.
  assign evict_wb = live && i_commit.wb_alloc && ((i_commit.wb_kind == WB_VICTIM) ||
                                                  ((i_commit.wb_kind == WB_CLEAN) && i_commit.evict));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CELLS; c++) begin
        cell_valid_r[c] <= 1'b0;
        cell_dirty_r[c] <= 1'b0;
      end
    end else if (i_commit.valid) begin
      if (i_commit.ret && i_commit.par_repair) begin
        cell_valid_r[cell_idx] <= 1'b0;
        cell_dirty_r[cell_idx] <= 1'b0;
      end
      if (live && i_commit.evict) begin
        cell_valid_r[cell_idx] <= 1'b0;
        cell_dirty_r[cell_idx] <= 1'b0;
      end
      if (clean_only) begin
        cell_dirty_r[cell_idx] <= 1'b0;
      end
      if (live && i_commit.hit && write_op) begin
        cell_dirty_r[cell_idx] <= 1'b1;
      end
      if (install) begin
        cell_valid_r[cell_idx] <= 1'b1;
        cell_dirty_r[cell_idx] <= i_commit.bank_wr_full;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (install) begin
      cell_line_r[cell_idx] <= i_commit.op.line;
    end
  end

  // TRACKER LINES
  always_ff @(posedge i_clk) begin
    if (live && i_commit.trk_alloc) begin
      trk_line_r[i_commit.trk[$clog2(TRACKERS)-1:0]] <= i_commit.op.line;
    end
  end

  always_comb begin
    trk_clash = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int u = t + 1; u < TRACKERS; u++) begin
        if (!i_trk_free[t] && !i_trk_free[u] && (trk_line_r[t] == trk_line_r[u])) begin
          trk_clash[t] = 1'b1;
        end
      end
    end
  end

  // WRITE-BACK ENTRIES
  assign aw_fire = i_awvalid && i_awready;
  assign w_fire = i_wvalid && i_wready;
  assign b_fire = i_bvalid && i_bready;
  assign aw_entry = ENTRY_W'(i_awid);
  assign b_entry = ENTRY_W'(i_bid);
  assign w_entry = w_queue_r[w_head_r];

  assign aw_owed = ob_active_r[aw_entry] && !ob_aw_r[aw_entry] &&
      (i_awaddr[ADDR_W-1:OFFSET_W] == ob_line_r[aw_entry]);
  assign w_owed = (w_count_r != '0) && (i_wlast == w_beat_r);
  assign b_owed = ob_active_r[b_entry] && ob_aw_r[b_entry] && ob_w_r[b_entry] && !ob_b_r[b_entry];

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      ob_freed[e] = ob_active_r[e] && i_wb_free[e];
      ob_late[e]  = ob_active_r[e] && (32'(ob_age_r[e]) >= WB_BOUND);
    end
  end

  assign freed_early = ob_freed & ~ob_b_r;
  assign wb_late = ob_late != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ob_active_r <= '0;
      ob_aw_r     <= '0;
      ob_w_r      <= '0;
      ob_b_r      <= '0;
    end else begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (ob_freed[e]) begin
          ob_active_r[e] <= 1'b0;
        end
        if (aw_fire && (aw_entry == ENTRY_W'(e))) begin
          ob_aw_r[e] <= 1'b1;
        end
        if (w_fire && i_wlast && (w_count_r != '0) && (w_entry == ENTRY_W'(e))) begin
          ob_w_r[e] <= 1'b1;
        end
        if (b_fire && (b_entry == ENTRY_W'(e))) begin
          ob_b_r[e] <= 1'b1;
        end
        if (live && i_commit.wb_alloc && (i_commit.wb[ENTRY_W-1:0] == ENTRY_W'(e))) begin
          ob_active_r[e] <= 1'b1;
          ob_aw_r[e]     <= 1'b0;
          ob_w_r[e]      <= 1'b0;
          ob_b_r[e]      <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (live && i_commit.wb_alloc && (i_commit.wb[ENTRY_W-1:0] == ENTRY_W'(e))) begin
        ob_line_r[e] <= i_commit.wb_line;
        ob_age_r[e]  <= '0;
      end else if (ob_age_r[e] != AGE_MAX) begin
        ob_age_r[e] <= ob_age_r[e] + 1'b1;
      end
    end
  end

  // W bursts follow AW order, two beats each.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_head_r  <= '0;
      w_count_r <= '0;
      w_beat_r  <= 1'b0;
    end else begin
      if (w_fire) begin
        w_beat_r <= !w_beat_r;
      end
      if (w_fire && i_wlast && (w_count_r != '0)) begin
        w_head_r <= (32'(w_head_r) == WB_ENTRIES - 1) ? '0 : w_head_r + 1'b1;
      end
      w_count_r <= w_count_r + QUEUE_W'(aw_fire) - QUEUE_W'(w_fire && i_wlast && (w_count_r != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      w_queue_r[ENTRY_W'((32'(w_head_r)+32'(w_count_r))%WB_ENTRIES)] <= aw_entry;
    end
  end

  // WATCHED REQUEST
  assign core_take   = i_creq_valid && i_creq_ready;
  assign stash_take  = i_sreq_valid && i_sreq_ready;
  assign watch_start = !watch_r && ((i_watch_core && core_take) || (i_watch_stash && stash_take));

  always_comb begin
    unique case (watch_kind_r)
      WATCH_READ:
      watch_done = i_crsp_valid && i_crsp_ready && i_crsp_last && (i_crsp_src == watch_src_r) &&
          (i_crsp_tag == watch_tag_r);
      WATCH_WRITE:
      watch_done = i_ccmp_valid && i_ccmp_ready && (i_ccmp_src == watch_src_r) &&
          (i_ccmp_tag == watch_tag_r);
      default:
      watch_done = i_scmp_valid && i_scmp_ready && (i_scmp_src == watch_src_r) &&
          (i_scmp_tag == watch_tag_r);
    endcase
  end

  assign rsp_late = watch_r && (32'(watch_age_r) >= RSP_BOUND);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
    end else if (watch_start) begin
      watch_r <= 1'b1;
    end else if (watch_done) begin
      watch_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_start) begin
      if (i_watch_core && core_take) begin
        watch_kind_r <= i_creq_opcode inside {OPC_WRITE_FULL, OPC_WRITE_PART} ?
            WATCH_WRITE : WATCH_READ;
        watch_src_r <= i_creq_src;
        watch_tag_r <= i_creq_tag;
      end else begin
        watch_kind_r <= WATCH_STASH;
        watch_src_r  <= i_sreq_src;
        watch_tag_r  <= i_sreq_tag;
      end
      watch_age_r <= '0;
    end else if (watch_age_r != AGE_MAX) begin
      watch_age_r <= watch_age_r + 1'b1;
    end
  end

  // REACH
  // Sticky marks of a dirty eviction, a B and a watched read answered, to show that the
  // environment lets traffic through.
  logic reach_evict_r;
  logic reach_b_r;
  logic reach_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reach_evict_r <= 1'b0;
      reach_b_r     <= 1'b0;
      reach_read_r  <= 1'b0;
    end else begin
      if (evict_dirty && evict_written) begin
        reach_evict_r <= 1'b1;
      end
      if (b_fire) begin
        reach_b_r <= 1'b1;
      end
      if (watch_done && (watch_kind_r == WATCH_READ)) begin
        reach_read_r <= 1'b1;
      end
    end
  end

  // UNUSED
  logic unused_check;
  assign unused_check = ^{i_commit, i_awaddr[OFFSET_W-1:0], i_awid, i_bid, reach_evict_r, reach_b_r, reach_read_r};

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef AWL_FORMAL_TRK
      a_one_tracker_per_line : assert (trk_clash == '0);
`endif
`ifdef AWL_FORMAL_WB_EVICT
      a_wb_evict_written : assert (!evict_dirty || evict_written);
      a_wb_clean_written : assert (!clean_only || clean_written);
      a_wb_evict_dirty : assert (!evict_wb || (evict_dirty && evict_written));
      a_wb_install_evicts : assert (!install_on_dirty || i_commit.evict);
      a_wb_hit_found : assert (!live_hit || hit_found);
`endif
`ifdef AWL_FORMAL_WB_ENTRY
      a_wb_aw_owed : assert (!aw_fire || aw_owed);
      a_wb_w_owed : assert (!w_fire || w_owed);
      a_wb_b_owed : assert (!b_fire || b_owed);
      a_wb_free_after_b : assert (freed_early == '0);
`endif
`ifdef AWL_FORMAL_REACH_TRAFFIC
      a_reach_traffic : assert (!(reach_evict_r && reach_b_r && reach_read_r));
`endif
`ifdef AWL_FORMAL_PROGRESS
      a_wb_within_bound : assert (!wb_late);
      a_rsp_within_bound : assert (!rsp_late);
`endif
    end
  end
`else
  property p_one_tracker_per_line;
    @(posedge i_clk) disable iff (!i_rst_n) (live && i_commit.trk_alloc) |=> (trk_clash == '0);
  endproperty
  assert property (p_one_tracker_per_line)
  else $error("awl_formal_check: two open trackers hold one line");

  property p_wb_evict_written;
    @(posedge i_clk) disable iff (!i_rst_n) evict_dirty |-> evict_written;
  endproperty
  assert property (p_wb_evict_written)
  else
    $error(
        "awl_formal_check: dirty line %h left set %0d way %0d unwritten",
        old_line,
        i_commit.set,
        i_commit.way
    );

  property p_wb_clean_written;
    @(posedge i_clk) disable iff (!i_rst_n) clean_only |-> clean_written;
  endproperty
  assert property (p_wb_clean_written)
  else
    $error(
        "awl_formal_check: clean of set %0d way %0d wrote line %h, the way holds %h",
        i_commit.set,
        i_commit.way,
        i_commit.wb_line,
        old_line
    );

  property p_wb_evict_dirty;
    @(posedge i_clk) disable iff (!i_rst_n) evict_wb |-> (evict_dirty && evict_written);
  endproperty
  assert property (p_wb_evict_dirty)
  else
    $error(
        "awl_formal_check: write-back of line %h without a dirty eviction of set %0d way %0d",
        i_commit.wb_line,
        i_commit.set,
        i_commit.way
    );

  property p_wb_install_evicts;
    @(posedge i_clk) disable iff (!i_rst_n) install_on_dirty |-> i_commit.evict;
  endproperty
  assert property (p_wb_install_evicts)
  else $error("awl_formal_check: dirty line %h overwritten without eviction", old_line);

  property p_wb_hit_found;
    @(posedge i_clk) disable iff (!i_rst_n) live_hit |-> hit_found;
  endproperty
  assert property (p_wb_hit_found)
  else
    $error("awl_formal_check: hit on line %h in a way that holds %h", i_commit.op.line, old_line);

  property p_wb_aw_owed;
    @(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> aw_owed;
  endproperty
  assert property (p_wb_aw_owed)
  else $error("awl_formal_check: AW %0d for line %h not owed", i_awid, i_awaddr[ADDR_W-1:OFFSET_W]);

  property p_wb_w_owed;
    @(posedge i_clk) disable iff (!i_rst_n) w_fire |-> w_owed;
  endproperty
  assert property (p_wb_w_owed)
  else $error("awl_formal_check: W beat without its AW or with a wrong last");

  property p_wb_b_owed;
    @(posedge i_clk) disable iff (!i_rst_n) b_fire |-> b_owed;
  endproperty
  assert property (p_wb_b_owed)
  else $error("awl_formal_check: B %0d before its AW and W", i_bid);

  property p_wb_free_after_b;
    @(posedge i_clk) disable iff (!i_rst_n) (ob_freed != '0) |-> (freed_early == '0);
  endproperty
  assert property (p_wb_free_after_b)
  else $error("awl_formal_check: write-back entry freed before its B");

  property p_wb_within_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (ob_active_r != '0) |-> !wb_late;
  endproperty
  assert property (p_wb_within_bound)
  else $error("awl_formal_check: write-back not acknowledged within %0d cycles", WB_BOUND);

  property p_rsp_within_bound;
    @(posedge i_clk) disable iff (!i_rst_n) watch_r |-> !rsp_late;
  endproperty
  assert property (p_rsp_within_bound)
  else
    $error(
        "awl_formal_check: request %0h/%0h not answered within %0d cycles",
        watch_src_r,
        watch_tag_r,
        RSP_BOUND
    );
`endif

endmodule
