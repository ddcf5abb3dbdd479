// Bank commands and row addressing of the data banks.
package awl_data_pkg;

  import awl_pkg::*;

  localparam int WORD_W = LINE_BITS / WORDS;
  localparam int ROW_BITS = LINE_BITS + CHECK_BITS;  // one data SRAM row
  localparam int ROW_W = SET_IDX_W - DATA_BANK_W + WAY_IDX_W;  // row index at the largest size
  localparam int RSP_DEPTH = 2;  // read results held per bank
  localparam int FWD_DEPTH = 4;  // forwards waiting for the response port
  localparam logic [1:0] FLIP_SINGLE = 2'b01;
  localparam logic [1:0] FLIP_DOUBLE = 2'b11;

  typedef enum logic [2:0] {
    CMD_RD_RSP  = 3'd0,  // read for a response
    CMD_RD_WB   = 3'd1,  // read into the line store
    CMD_WR_FULL = 3'd2,  // slot data written whole
    CMD_WR_PART = 3'd3,  // slot data merged by read-modify-write
    CMD_FWD     = 3'd4   // answer from the line store, no SRAM access
  } bank_cmd_e;

  typedef struct packed {
    bank_cmd_e           kind;
    logic [ROW_W-1:0]    row;
    logic [LINE_W-1:0]   line;
    logic [SRC_W-1:0]    src;
    logic [RTAG_W-1:0]   rtag;
    logic [WB_IDX_W-1:0] wb;
    cls_e                cls;
    logic [SLOT_W-1:0]   slot;
  } bank_cmd_t;

  typedef struct packed {
    cls_e                cls;
    logic [SLOT_W-1:0]   slot;
    logic [WB_IDX_W-1:0] wb;
    logic                full;  // all byte enables set
  } copy_cmd_t;

  typedef struct packed {
    logic [WB_IDX_W-1:0] wb;
    logic [SRC_W-1:0]    src;
    logic [RTAG_W-1:0]   rtag;
  } fwd_cmd_t;

  // Row {set >> 2, way} of the bank that holds the set.
  function automatic logic [ROW_W-1:0] row_of(input logic [SET_IDX_W-1:0] set,
                                              input logic [WAY_IDX_W-1:0] way, input int way_bits);
    logic [ROW_W-1:0] upper;
    upper = ROW_W'(set >> DATA_BANK_W);
    return (upper << way_bits) | ROW_W'(way);
  endfunction

endpackage
