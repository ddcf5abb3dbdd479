// Shared widths, encodings and records of the cache slice.
package awl_pkg;

  // Every unit imports the whole package and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */

  // ADDRESS AND DATA
  localparam int ADDR_W = 48;
  localparam int OFFSET_W = 6;
  localparam int LINE_W = ADDR_W - OFFSET_W;  // line address, addr[47:6]
  localparam int LINE_BITS = 512;
  localparam int LINE_BYTES = 64;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = 32;
  localparam int BEATS = 2;
  localparam int WORDS = 8;  // 64-bit SECDED words per line
  localparam int CHECK_W = 8;
  localparam int CHECK_BITS = WORDS * CHECK_W;

  // Check pattern XORed into a word that held a double-bit error before a merge. Its syndrome has
  // even weight, so the word decodes as uncorrectable whatever its data.
  localparam logic [CHECK_W-1:0] SECDED_POISON = 8'h03;

  // INDEX WIDTHS AT THE LARGEST SIZE
  localparam int MAX_SETS = 2048;
  localparam int SET_IDX_W = 11;
  localparam int MAX_WAYS = 16;
  localparam int WAY_IDX_W = 4;
  localparam int MAX_TRACKERS = 64;
  localparam int TRK_IDX_W = 6;
  localparam int MAX_WB = 16;
  localparam int WB_IDX_W = 4;
  localparam int MAX_READERS = 4;  // reads merged into one tracker
  localparam int RDR_CNT_W = 3;
  localparam int SLOT_W = 4;  // header entry index within a class
  localparam int PARTS = 32;
  localparam int PID_W = 5;
  localparam int SRC_W = 8;
  localparam int RTAG_W = 6;
  localparam int CORE_W = 6;
  localparam int SLICE_ID_W = 5;
  localparam int OCC_W = 16;  // lines per partition, up to 32768
  localparam int TAG_BANKS = 4;
  localparam int TAG_BANK_W = 2;
  localparam int DATA_BANKS = 4;
  localparam int DATA_BANK_W = 2;
  localparam int BANK_Q_DEPTH = 8;  // commands per data bank queue
  localparam int BANK_Q_CNT_W = 4;
  localparam int FILL_BUFS = 16;  // one per AXI read ID
  localparam int HINT_DEPTH = 32;
  localparam int MT_DEPTH = 4;  // maintenance header entries
  localparam int IN_DEPTH = 4;  // internal header entries
  localparam int PIPE_STAGES = 4;  // tag pipeline P1 to P4, behind the issue register
  localparam int WEIGHT_W = 4;
  localparam int RESV_CNT_W = SLOT_W + 3;  // reservations of one pool, at most every header entry

  // AXI
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;  // two beats
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;  // 32 bytes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_ATTR = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // PORT ENCODINGS
  typedef enum logic [1:0] {
    OPC_READ       = 2'd0,
    OPC_WRITE_FULL = 2'd1,
    OPC_WRITE_PART = 2'd2,
    OPC_RESERVED   = 2'd3
  } opcode_e;

  typedef enum logic [1:0] {
    STATUS_OK     = 2'd0,
    STATUS_ERR    = 2'd1,
    STATUS_POISON = 2'd2
  } status_e;

  typedef enum logic [1:0] {
    STASH_OFF  = 2'd0,
    STASH_LLC  = 2'd1,
    STASH_HINT = 2'd2
  } stash_mode_e;

  typedef enum logic [1:0] {
    ENF_OFF   = 2'd0,
    ENF_MASK  = 2'd1,
    ENF_QUOTA = 2'd2
  } enf_mode_e;

  // CLASSES AND OPERATIONS
  typedef enum logic [2:0] {
    CLS_RD = 3'd0,  // core reads
    CLS_WB = 3'd1,  // core writes
    CLS_ST = 3'd2,  // stash writes
    CLS_MT = 3'd3,  // maintenance engine
    CLS_IN = 3'd4   // internal (fill error invalidate)
  } cls_e;

  typedef enum logic [2:0] {
    OP_READ       = 3'd0,
    OP_WRITE_FULL = 3'd1,
    OP_WRITE_PART = 3'd2,
    OP_CLEAN      = 3'd3,  // maintenance, one set and way
    OP_INVALIDATE = 3'd4,  // maintenance, one set and way
    OP_FILL_ERR   = 3'd5   // drop the way installed for a failed fill
  } op_e;

  typedef enum logic [2:0] {
    RET_NONE      = 3'd0,
    RET_SET_FULL  = 3'd1,  // every candidate way held by a tracker
    RET_TRK_FULL  = 3'd2,  // no tracker free for this operation
    RET_WB_FULL   = 3'd3,  // no write-back entry free for this operation
    RET_LINE_BUSY = 3'd4,  // tracker or write-back entry owns the line
    RET_BANK_FULL = 3'd5,  // data bank queue short of slots, replay at once
    RET_REPLAY    = 3'd6   // merge lost to a closing tracker, replay at once
  } ret_e;

  typedef enum logic [1:0] {
    WB_VICTIM  = 2'd0,  // dirty victim, data from a bank read
    WB_CLEAN   = 2'd1,  // maintenance clean or invalidate, data from a bank read
    WB_THROUGH = 2'd2,  // full line from an ingress slot, not allocated
    WB_AROUND  = 2'd3   // partial line with byte enables from an ingress slot
  } wb_kind_e;

  // RESERVATIONS
  // Reservations held by an issued operation
  typedef struct packed {
    logic trk;
    logic wb;
  } resv_hold_t;

  // Older holders of the operation in P3, less the operation in P4, which is flagged apart
  typedef struct packed {
    logic [RESV_CNT_W-1:0] trk;
    logic [RESV_CNT_W-1:0] wb;
    logic                  trk_p4;
    logic                  wb_p4;
  } resv_rank_t;

  // PARTITION TABLE ENTRY
  typedef struct packed {
    logic [MAX_WAYS-1:0] way_mask;
    logic [OCC_W-1:0]    min_lines;
    logic [OCC_W-1:0]    max_lines;
    enf_mode_e           mode;
    logic                no_alloc;
  } part_entry_t;

  localparam part_entry_t PART_ENTRY_RESET = '{
      way_mask: '1,
      min_lines: '0,
      max_lines: '1,
      mode: ENF_OFF,
      no_alloc: 1'b0
  };

  // OPERATION ISSUED INTO THE TAG PIPELINE
  typedef struct packed {
    cls_e                 cls;
    logic [SLOT_W-1:0]    slot;    // header entry of its class
    op_e                  op;
    logic [LINE_W-1:0]    line;    // maintenance ops carry their set in the low bits
    logic [PID_W-1:0]     pid;
    logic [SRC_W-1:0]     src;
    logic [RTAG_W-1:0]    rtag;
    logic                 stash;   // stash port write with stash mode not off
    logic                 hint;    // hint after the line is written
    logic [CORE_W-1:0]    core;
    logic [WAY_IDX_W-1:0] way;     // maintenance and fill error ops
    logic                 by_pid;  // maintenance match by partition, else by range
    logic [TRK_IDX_W-1:0] trk;     // fill error op
  } pipe_op_t;

  // DECISION LEAVING P4
  typedef struct packed {
    logic                 valid;
    logic                 ret;              // returned to its entry, no other effect
    ret_e                 reason;
    pipe_op_t             op;
    logic [SET_IDX_W-1:0] set;
    logic [WAY_IDX_W-1:0] way;              // hit way, allocated way or maintenance way
    logic                 hit;              // tag hit on a valid way with no open tracker
    // tracker
    logic                 trk_alloc;
    logic                 trk_merge;
    logic [TRK_IDX_W-1:0] trk;
    logic                 trk_has_way;      // allocated tracker installs into set and way
    logic                 trk_wait_wb;      // AR waits for the B of entry wb_ref
    // write-back entries
    logic                 wb_alloc;
    wb_kind_e             wb_kind;
    logic [WB_IDX_W-1:0]  wb;
    logic [LINE_W-1:0]    wb_line;
    logic                 wb_fwd;           // respond from the line store of entry wb_ref
    logic [WB_IDX_W-1:0]  wb_ref;
    // data bank and line store commands, executed in this order
    logic                 bank_rd_wb;       // victim or cleaned line into the store of entry wb
    logic                 bank_rd_rsp;      // read for response
    logic                 bank_wr_full;     // slot data into set and way
    logic                 bank_wr_part;     // slot data merged into set and way
    logic                 store_from_slot;  // slot data into the store of entry wb
    // occupancy
    logic                 occ_inc;          // op.pid gains a line
    logic                 occ_dec;
    logic [PID_W-1:0]     occ_dec_pid;      // owner of the evicted or dropped line
    // write completion
    logic                 complete;
    status_e              status;
    // stash outcome
    logic                 llc_written;      // the line is written into the cache
    // events
    logic                 evict;            // a valid line left the cache
    logic                 par_repair;       // returned op that dropped a way with bad parity
  } commit_t;

  // FILL COMMAND FROM THE TRACKERS TO THE DATA BANKS
  typedef struct packed {
    logic [SRC_W-1:0]  src;
    logic [RTAG_W-1:0] rtag;
  } reader_t;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]      trk;
    logic [AXI_ID_W-1:0]       buf_id;   // fill buffer, equal to the read ID
    logic [LINE_W-1:0]         line;
    logic [SET_IDX_W-1:0]      set;
    logic [WAY_IDX_W-1:0]      way;
    logic                      has_way;
    logic [RDR_CNT_W-1:0]      readers;  // 1 to 4
    reader_t [MAX_READERS-1:0] reader;
    logic                      err;
  } fill_cmd_t;

  // TAG ROW FORMAT
  // A way holds its tag, valid, dirty, owner, RRPV, tag parity and state parity, and a row holds
  // every way of one set.
  localparam int TAG_STATE_W = 1 + 1 + PID_W + 2 + 1 + 1;

  function automatic int tag_w(input int set_w);
    return LINE_W - set_w;
  endfunction

  function automatic int tag_entry_w(input int set_w);
    return tag_w(set_w) + TAG_STATE_W;
  endfunction

  function automatic int tag_row_w(input int ways, input int set_w);
    return ways * tag_entry_w(set_w);
  endfunction

  // HELPERS
  function automatic logic [TAG_BANK_W-1:0] tag_bank_of(input logic [SET_IDX_W-1:0] set,
                                                        input int set_w);
    logic [TAG_BANK_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < SET_IDX_W; i += TAG_BANK_W) begin
      for (int j = 0; j < TAG_BANK_W; j++) begin
        if (i + j < set_w) fold[j] ^= set[i+j];
      end
    end
    return fold;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_BANK_W-1:0] data_bank_of(input logic [SET_IDX_W-1:0] set);
    return set[DATA_BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Upstream slice hash: XOR of the line address in 5-bit chunks, low chunk first.
  function automatic logic [SLICE_ID_W-1:0] slice_of(input logic [LINE_W-1:0] line);
    logic [SLICE_ID_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < LINE_W; i++) fold[i%SLICE_ID_W] ^= line[i];
    return fold;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
