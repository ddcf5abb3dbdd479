// P3 forwarding: the newest row of the set, and the window checks of the search results.
module awl_tagpipe_fwd
  import awl_pkg::*;
#(
    parameter int WAYS = 16,
    parameter int SET_W = 11,
    parameter int TRACKERS = 64,
    parameter int WB_ENTRIES = 16,
    parameter int HIST = 3,
    localparam int ROW_W = tag_row_w(WAYS, SET_W),
    localparam int TAG_W = tag_w(SET_W)
) (
    // OPERATION, ITS ROW AND SEARCH
    // Only the line and the way of the operation are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t                               i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [             ROW_W-1:0]      i_row,
    input logic     [              WAYS-1:0][1:0] i_tier,
    input logic     [              WAYS-1:0]      i_perr_tag,
    input logic     [              WAYS-1:0]      i_perr_state,
    input logic     [              WAYS-1:0]      i_held,
    input logic                                   i_way_in_range,
    input logic     [  $clog2(TRACKERS)-1:0]      i_trk_idx,
    input logic     [$clog2(WB_ENTRIES)-1:0]      i_wb_idx,

    // WINDOW, NEWEST FIRST
    input logic [HIST-1:0]                                          i_win_sel,
    input logic [HIST-1:0]                                          i_win_newest,
    input logic                                                     i_win_none,
    input logic [HIST-1:0][              WAYS-1:0][TAG_STATE_W-1:0] i_win_state,
    input logic [HIST-1:0]                                          i_win_tag_set,
    input logic [HIST-1:0][         WAY_IDX_W-1:0]                  i_win_tag_way,
    input logic [HIST-1:0][             TAG_W-1:0]                  i_win_tag,
    input logic [HIST-1:0][              WAYS-1:0][            1:0] i_win_tier,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_perr_tag,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_perr_state,
    input logic [HIST-1:0][              WAYS-1:0]                  i_win_kill,
    input logic [HIST-1:0]                                          i_win_alloc,
    input logic [HIST-1:0][         WAY_IDX_W-1:0]                  i_win_alloc_way,
    input logic [HIST-1:0]                                          i_win_held,
    input logic [HIST-1:0]                                          i_win_in_range,
    input logic [HIST-1:0]                                          i_win_trk_take,
    input logic [HIST-1:0][  $clog2(TRACKERS)-1:0]                  i_win_trk,
    input logic [HIST-1:0]                                          i_win_wb_take,
    input logic [HIST-1:0][$clog2(WB_ENTRIES)-1:0]                  i_win_wb,
    input logic [HIST-1:0][            LINE_W-1:0]                  i_win_wb_line,

    // FORWARDED STATE
    output logic [ROW_W-1:0]      o_row,
    output logic [ WAYS-1:0][1:0] o_tier,
    output logic [ WAYS-1:0]      o_perr_tag,
    output logic [ WAYS-1:0]      o_perr_state,
    output logic [ WAYS-1:0]      o_kill,
    output logic [ WAYS-1:0]      o_held,
    output logic                  o_way_in_range,
    output logic                  o_trk_taken,
    output logic                  o_wb_taken,
    output logic                  o_line_in_wb
);

  localparam int WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [TAG_STATE_W-1:0] state;
  } way_bits_t;

  way_bits_t [WAYS-1:0] row;

  // NEWEST ROW OF THE SAME SET
  // The newest same-set entry gives the state of every way, selected by a one-hot registered in
  // P2. Tags are the raw row with the tag change of each same-set entry laid over it, oldest
  // first, because the commits before the window are already in the raw row.
  way_bits_t [WAYS-1:0] raw;

  assign raw = i_row;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      row[way].tag   = raw[way].tag;
      row[way].state = i_win_none ? raw[way].state : '0;
      for (int k = 0; k < HIST; k++) begin
        if (i_win_newest[k]) begin
          row[way].state = row[way].state | i_win_state[k][way];
        end
      end
    end
    for (int k = HIST - 1; k >= 0; k--) begin
      if (i_win_sel[k]) begin
        for (int way = 0; way < WAYS; way++) begin
          if (i_win_tag_set[k] && (i_win_tag_way[k][WAY_W-1:0] == WAY_W'(way))) begin
            row[way].tag = i_win_tag[k];
          end
        end
      end
    end
  end

  assign o_row = row;

  // KEYS AND HELD WAYS
  always_comb begin
    o_tier = i_win_none ? i_tier : '0;
    o_perr_tag = i_win_none ? i_perr_tag : '0;
    o_perr_state = i_win_none ? i_perr_state : '0;
    for (int k = 0; k < HIST; k++) begin
      if (i_win_newest[k]) begin
        o_tier = o_tier | i_win_tier[k];
        o_perr_tag = o_perr_tag | i_win_perr_tag[k];
        o_perr_state = o_perr_state | i_win_perr_state[k];
      end
    end
  end

  always_comb begin
    o_kill = '0;
    o_held = i_held;
    o_way_in_range = i_way_in_range;
    for (int k = HIST - 1; k >= 0; k--) begin
      if (i_win_sel[k]) begin
        o_kill = o_kill | i_win_kill[k];
        if (i_win_held[k]) begin
          o_held[i_win_alloc_way[k][WAY_W-1:0]] = 1'b1;
        end
        if (i_win_alloc[k] && (i_win_alloc_way[k] == i_op.way)) begin
          o_way_in_range = i_win_in_range[k];
        end
      end
    end
  end

  // Search results are two cycles old here. A tracker or entry taken by a commit after the search
  // (P4 to P6) is no longer the one that the search found, so the merge or forward is replayed.
  always_comb begin
    o_trk_taken = 1'b0;
    o_wb_taken  = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      if (i_win_trk_take[k] && (i_win_trk[k] == i_trk_idx)) begin
        o_trk_taken = 1'b1;
      end
      if (i_win_wb_take[k] && (i_win_wb[k] == i_wb_idx)) begin
        o_wb_taken = 1'b1;
      end
    end
  end

  // A commit after the search that wrote this very line back (a victim or a clean of the same
  // set) left an entry that the search could not see, so the line counts as busy.
  always_comb begin
    o_line_in_wb = 1'b0;
    for (int k = 0; k < HIST; k++) begin
      if (i_win_wb_take[k] && (i_win_wb_line[k] == i_op.line)) begin
        o_line_in_wb = 1'b1;
      end
    end
  end

endmodule
