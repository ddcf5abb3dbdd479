// States and widths of the line trackers and write-back entries.
package awl_mshr_pkg;

  import awl_pkg::*;

  // Forwards in flight to one entry sit in one data bank queue and the forward FIFO, so they stay
  // well below this count's range.
  localparam int FWD_CNT_W = 5;

  typedef enum logic [3:0] {
    TRK_FREE     = 4'd0,
    TRK_WAIT_WB  = 4'd1,  // AR held until the write-back entry of the line is freed
    TRK_AR_PEND  = 4'd2,
    TRK_AR_OUT   = 4'd3,  // in the AR register
    TRK_AR_SENT  = 4'd4,
    TRK_SEALED   = 4'd5,  // fill arrived, no more readers
    TRK_FILL_OUT = 4'd6,  // in the fill command register
    TRK_FILLING  = 4'd7,  // fill command taken, close awaited
    TRK_ERR_PEND = 4'd8,  // failed fill with a way, invalidate to send
    TRK_ERR_OUT  = 4'd9,  // in the internal operation register
    TRK_ERR_WAIT = 4'd10  // invalidate sent, its commit awaited
  } trk_state_e;

  typedef enum logic [2:0] {
    ENTRY_FREE       = 3'd0,
    ENTRY_DATA_WAIT  = 3'd1,
    ENTRY_DATA_READY = 3'd2,  // queued for AW
    ENTRY_ISSUED     = 3'd3,  // AW sent, B awaited
    ENTRY_DRAINING   = 3'd4   // B arrived, forwards still to be read
  } entry_state_e;

  // Tracker fields read only by index, one row per tracker in the payload RAM. A merge writes one
  // reader slot under the write mask.
  typedef struct packed {
    logic [LINE_W-1:0]         line;
    logic [SET_IDX_W-1:0]      set;
    logic [WAY_IDX_W-1:0]      way;
    logic                      has_way;
    reader_t [MAX_READERS-1:0] reader;
  } trk_payload_t;

endpackage
