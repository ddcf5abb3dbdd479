// Per-way tag compare, parity check and replacement tier of a raw tag row.
module awl_tagpipe_keys
  import awl_pkg::*;
#(
    parameter int WAYS  = 16,
    parameter int SET_W = 11
) (
    input  logic [tag_row_w(WAYS, SET_W)-1:0]      i_row,
    input  logic [                LINE_W-1:0]      i_line,
    input  logic [                 PID_W-1:0]      i_pid,
    input  logic [             WAY_IDX_W-1:0]      i_way,
    input  logic [                 PARTS-1:0]      i_over_max,
    input  logic [                 PARTS-1:0]      i_above_min,
    input  logic [                LINE_W-1:0]      i_maint_lo,
    input  logic [                LINE_W-1:0]      i_maint_hi,
    output logic [                  WAYS-1:0]      o_match,
    output logic [                  WAYS-1:0]      o_perr_tag,
    output logic [                  WAYS-1:0]      o_perr_state,
    output logic [                  WAYS-1:0][1:0] o_tier,
    output logic                                   o_way_in_range,
    output logic                                   o_line_in_range,
    output logic [                       1:0]      o_own_tier,
    output logic                                   o_tag_parity
);

  localparam int TAG_W = tag_w(SET_W);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             valid;
    logic             dirty;
    logic [PID_W-1:0] pid;
    logic [1:0]       rrpv;
    logic             tag_parity;
    logic             state_parity;
  } way_entry_t;

  way_entry_t [WAYS-1:0] row;
  logic [TAG_W-1:0] tag;
  logic [LINE_W-1:0] way_line;

  assign row = i_row;
  assign tag = i_line[LINE_W-1:SET_W];

  function automatic logic [1:0] tier_of(input logic [PID_W-1:0] pid,
                                         input logic [PARTS-1:0] over_max,
                                         input logic [PARTS-1:0] above_min);
    if (over_max[pid]) return 2'd1;
    if (above_min[pid]) return 2'd2;
    return 2'd3;
  endfunction

  // PER WAY
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    assign o_match[way] = (row[way].tag == tag);
    assign o_perr_tag[way] = ^{row[way].tag, row[way].tag_parity};
    assign o_perr_state[way] = ^{row[way].valid, row[way].dirty, row[way].pid, row[way].rrpv,
                                 row[way].state_parity};
    assign o_tier[way] = (!row[way].valid || o_perr_tag[way] || o_perr_state[way]) ? 2'd0 : tier_of(
        row[way].pid, i_over_max, i_above_min
    );
  end

  // OPERATION
  assign way_line = {row[i_way].tag, i_line[SET_W-1:0]};
  assign o_way_in_range = (way_line >= i_maint_lo) && (way_line <= i_maint_hi);
  assign o_line_in_range = (i_line >= i_maint_lo) && (i_line <= i_maint_hi);
  assign o_own_tier = tier_of(i_pid, i_over_max, i_above_min);
  assign o_tag_parity = ^tag;

endmodule
