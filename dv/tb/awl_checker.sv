// Checks every port of the slice and its commit record against the reference model.
module awl_checker
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int TRACKERS = 64,
    parameter int WB_ENTRIES = 16,
    parameter int RD_CREDITS = 16,
    parameter int WB_CREDITS = 8,
    parameter int ST_CREDITS = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [SLICE_ID_W-1:0] i_slice_id,

    // CORE REQUEST
    input logic                  i_creq_valid,
    input logic                  o_creq_ready,
    input logic [    ADDR_W-1:0] i_creq_addr,
    input logic [           1:0] i_creq_opcode,
    input logic [     PID_W-1:0] i_creq_pid,
    input logic [     SRC_W-1:0] i_creq_src,
    input logic [    RTAG_W-1:0] i_creq_tag,
    input logic                  i_cwd_valid,
    input logic                  o_cwd_ready,
    input logic [    BEAT_W-1:0] i_cwd_data,
    input logic [BEAT_BYTES-1:0] i_cwd_be,
    input logic                  i_cwd_last,

    // CORE RESPONSE AND COMPLETION
    input logic              o_crsp_valid,
    input logic              i_crsp_ready,
    input logic [BEAT_W-1:0] o_crsp_data,
    input logic [ SRC_W-1:0] o_crsp_src,
    input logic [RTAG_W-1:0] o_crsp_tag,
    input logic [       1:0] o_crsp_status,
    input logic              o_crsp_last,
    input logic              o_ccmp_valid,
    input logic              i_ccmp_ready,
    input logic [ SRC_W-1:0] o_ccmp_src,
    input logic [RTAG_W-1:0] o_ccmp_tag,
    input logic [       1:0] o_ccmp_status,

    // CREDIT RETURNS
    input logic o_crd_rd,
    input logic o_crd_wb,
    input logic o_crd_st,

    // STASH REQUEST, DATA AND COMPLETION
    input logic                  i_sreq_valid,
    input logic                  o_sreq_ready,
    input logic [    ADDR_W-1:0] i_sreq_addr,
    input logic [           1:0] i_sreq_opcode,
    input logic [     PID_W-1:0] i_sreq_pid,
    input logic [     SRC_W-1:0] i_sreq_src,
    input logic [    RTAG_W-1:0] i_sreq_tag,
    input logic                  i_sreq_hint,
    input logic [    CORE_W-1:0] i_sreq_core,
    input logic                  i_swd_valid,
    input logic                  o_swd_ready,
    input logic [    BEAT_W-1:0] i_swd_data,
    input logic [BEAT_BYTES-1:0] i_swd_be,
    input logic                  i_swd_last,
    input logic                  o_scmp_valid,
    input logic                  i_scmp_ready,
    input logic [     SRC_W-1:0] o_scmp_src,
    input logic [    RTAG_W-1:0] o_scmp_tag,
    input logic [           1:0] o_scmp_status,

    // HINT
    input logic              o_hint_valid,
    input logic              i_hint_ready,
    input logic [CORE_W-1:0] o_hint_core,
    input logic [LINE_W-1:0] o_hint_line,

    // AXI4 MASTER
    input logic [  AXI_ID_W-1:0] o_axi_awid,
    input logic [    ADDR_W-1:0] o_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] o_axi_awlen,
    input logic [           2:0] o_axi_awsize,
    input logic [           1:0] o_axi_awburst,
    input logic                  o_axi_awlock,
    input logic [           3:0] o_axi_awcache,
    input logic [           2:0] o_axi_awprot,
    input logic [           3:0] o_axi_awqos,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [    BEAT_W-1:0] o_axi_wdata,
    input logic [BEAT_BYTES-1:0] o_axi_wstrb,
    input logic                  o_axi_wlast,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,
    input logic [  AXI_ID_W-1:0] o_axi_arid,
    input logic [    ADDR_W-1:0] o_axi_araddr,
    input logic [ AXI_LEN_W-1:0] o_axi_arlen,
    input logic [           2:0] o_axi_arsize,
    input logic [           1:0] o_axi_arburst,
    input logic                  o_axi_arlock,
    input logic [           3:0] o_axi_arcache,
    input logic [           2:0] o_axi_arprot,
    input logic [           3:0] o_axi_arqos,
    input logic                  o_axi_arvalid,
    input logic                  i_axi_arready,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    // Fill data is checked where it leaves the slice, on the response channel.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    BEAT_W-1:0] i_axi_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_rvalid,
    input logic                  o_axi_rready,

    // APB4 SLAVE
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    // Protection is ignored by the slice, and the interrupt is left to the register tests.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           2:0] i_apb_pprot,
    input logic                  o_irq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] o_apb_prdata,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,

    // COMMIT RECORD, TRACKERS AND SLOT RELEASES
    input commit_t                i_commit,
    input logic    [TRACKERS-1:0] i_trk_free,
    input logic                   i_slot_release,
    input cls_e                   i_slot_release_cls,
    input logic    [  SLOT_W-1:0] i_slot_release_slot
);

  // Records are passed whole and each check reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_W - SET_W;
  localparam int ENTRY_W = TAG_W + 11;
  localparam int ROW_W = WAYS * ENTRY_W;
  localparam longint INIT_CYCLES = longint'(SETS) / 4;
  localparam longint DEFAULT_BOUND = 20000;
  localparam longint QUIET_CYCLES = 32;  // no commit for this long before OCC reads are compared
  localparam int HIST_DEPTH = 64;  // completed writes kept per line for the port-only check
  localparam int DRAIN_CYCLES = 5000;
  localparam int MAX_PRINT = 20;
  localparam int CLASSES = 3;
  localparam int AXI_IDS = 2 ** AXI_ID_W;
  localparam int CREDITS[CLASSES] = '{RD_CREDITS, WB_CREDITS, ST_CREDITS};

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;
  typedef logic [LINE_BYTES-1:0] mask_t;

  awl_ref_model #(
      .SETS(SETS),
      .WAYS(WAYS),
      .TRACKERS(TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_model ();

  // ERRORS
  int error_count;
  int check_errors[string];

  function automatic void fail(string check, string text);
    error_count++;
    if (!check_errors.exists(check)) check_errors[check] = 0;
    check_errors[check]++;
    if (check_errors[check] <= MAX_PRINT) $display("[%0t] CHECK %s: %s", $time, check, text);
    if (check_errors[check] == MAX_PRINT)
      $display("[%0t] CHECK %s: further errors not printed", $time, check);
  endfunction

  function automatic int errors();
    return error_count + u_model.error_count;
  endfunction

  // REQUESTS IN FLIGHT
  typedef struct {
    int                seq;
    cls_e              cls;
    logic [1:0]        opcode;
    line_t             line;
    logic [PID_W-1:0]  pid;
    bit                hint;
    logic [CORE_W-1:0] core;
    bit                misroute;
    bit                maybe_misroute;  // CTRL changed around acceptance
    bit                illegal;
    stash_mode_e       mode;            // stash mode when accepted
    stash_mode_e       mode_alt;        // the other possible mode, CTRL changed around acceptance
    bit                committed;
    longint            accept_cycle;
    bit                late;
    bit                ar_before;       // an AXI read of the line was in flight at acceptance
    bit                credit_due;      // committed or answered (read), completed (write)
    bit                has_slot;        // committed write, its data in slot_id
    int                slot_id;         // {class, slot}
    bit                data_taken;      // slot released
  } req_t;

  req_t reqs[int];  // by {class, source, tag}
  int order_q[logic [LINE_W+1:0]][$];  // uncommitted sequence numbers by {class, line}
  int data_q[2][$];  // writes owed data, core and stash
  int data_beat[2];
  int seq_next;
  int credits_held[CLASSES];
  int credits_not_due[CLASSES];  // accepted requests whose credit may not come back yet

  // WRITE DATA SLOTS
  // A committed write holds the slot named in its commit record until awl_data releases it. A
  // write completed before that keeps its credit not due, here, after its request has gone.
  typedef struct {
    int    key;
    bit    completed;
    cls_e  cls;
    line_t line;
  } slot_hold_t;

  slot_hold_t slot_holds[int];  // by {class, slot}
  int slot_releases;
  int slot_late_releases;  // releases after the completion

  // WRITES SEEN AT THE PORTS
  typedef struct {
    int     seq;
    cls_e   cls;
    longint accept_cycle;
    longint done_cycle;    // completion, -1 while outstanding
    bit     full;
    data_t  data;
    mask_t  be;
    bit     ready;
  } hist_t;

  hist_t hist[line_t][$];
  line_t hist_line[int];

  // CHANNEL STATE
  bit rsp_open;
  int rsp_key;
  logic [BEAT_W-1:0] rsp_beat0;
  logic [1:0] rsp_status;
  int aw_q[$];
  int w_beat;
  data_t w_data;
  mask_t w_strb;
  data_t w_burst_data[$];
  mask_t w_burst_strb[$];
  int ar_q[AXI_IDS][$];
  int r_beat[AXI_IDS];
  bit r_err[AXI_IDS];
  bit aw_held;
  logic [AXI_ID_W+ADDR_W-1:0] aw_payload;
  bit ar_held;
  logic [AXI_ID_W+ADDR_W-1:0] ar_payload;
  bit w_held;
  logic [BEAT_W+BEAT_BYTES:0] w_payload;
  line_t ar_line_q[AXI_IDS][$];
  longint ar_cycle_q[AXI_IDS][$];
  longint aw_cycle[AXI_IDS];  // first AWVALID cycle of the burst each entry has in flight
  bit aw_open[AXI_IDS];
  bit aw_waiting;
  longint aw_valid_first;
  bit ar_waiting;
  longint ar_valid_first;

  // READ OUTCOMES BY PARTITION
  // A read counts as a miss when the model saw no tag hit or when an AXI read of its line was in
  // flight at any time between its acceptance and its response, so every read is classified by
  // its own response and reads in flight at the edges of a window cannot skew a rate.
  int ar_open[line_t];
  longint ar_last[line_t];
  int unsigned read_hits[PARTS];
  int unsigned read_misses[PARTS];
  longint read_latency[PARTS];

  // MAINTENANCE COMPLETION BOUND
  // The bound of the register map: ceil(N / 4) periods of R + ceil(4 / w) x (W - w) + 3 cycles
  // for the walk, with R = 7, plus a wake time and one more period for every returned maintenance
  // operation, one cycle per class IN pick and per RD, WB or ST pick that may have been urgent,
  // and the write-back of the entries occupied at the last commit. The memory latencies are the
  // largest seen on the AXI port while the command runs, from the first cycle of AxVALID to the
  // last R beat or the B, counting the age of every burst still open, so that a memory the test
  // holds back lengthens the bound instead of failing it.
  localparam longint MAINT_OPS = longint'(SETS) * longint'(WAYS);
  localparam longint MAINT_ENTRIES = longint'(MT_DEPTH);
  localparam longint MAINT_ROUNDS = (MAINT_OPS + MAINT_ENTRIES - 1) / MAINT_ENTRIES;
  localparam longint MAINT_HOLD = 7;  // acceptance, pick, P0 to P4
  localparam longint FILL_CLOSE = 20;
  localparam longint URGENT_WAIT = 128;
  localparam longint PICK_TO_COMMIT = 5;
  // The register map gives no figure for the cycles from the START write to the first operation
  // and from the last B to DONE, so the checker allows 16 cycles for them.
  localparam longint MAINT_LATENCY = 16;
  logic [APB_DATA_W-1:0] arb_weight;
  bit maint_busy;
  bit maint_late;  // already reported past the bound
  longint maint_start;
  longint maint_hold;  // start written during the tag walk
  longint maint_period;
  int maint_returns;
  int maint_internal;
  int maint_urgent;
  longint maint_rd_lat;
  longint maint_wr_lat;
  int maint_done_count;
  longint maint_last_time;
  longint maint_last_bound;
  longint maint_worst_time;
  longint maint_worst_bound;
  longint last_pick[int];  // by {class, source, tag}

  // RESET AND PROGRESS
  longint cycle;
  int reads_checked;
  int writes_checked;
  bit reset_seen;
  int reset_cycles;
  longint since_reset;
  bit rready_last;
  bit r_taken_last;
  bit init_done;
  bit credit_seen;
  longint last_commit;
  longint bound;

  initial begin
    error_count = 0;
    cycle = 0;
    reads_checked = 0;
    slot_releases = 0;
    slot_late_releases = 0;
    writes_checked = 0;
    seq_next = 0;
    reset_seen = 1'b0;
    reset_cycles = 0;
    since_reset = 0;
    init_done = 1'b0;
    rready_last = 1'b0;
    r_taken_last = 1'b0;
    credit_seen = 1'b0;
    last_commit = 0;
    maint_done_count = 0;
    maint_worst_time = 0;
    maint_worst_bound = 0;
    ar_last.delete();
    clear_read_counts();
    if (!$value$plusargs("CHK_BOUND=%d", bound)) bound = DEFAULT_BOUND;
    clear_state();
  end

  function automatic void clear_state();
    reqs.delete();
    slot_holds.delete();
    order_q.delete();
    hist.delete();
    hist_line.delete();
    aw_q.delete();
    w_burst_data.delete();
    w_burst_strb.delete();
    for (int ch = 0; ch < 2; ch++) begin
      data_q[ch].delete();
      data_beat[ch] = 0;
    end
    for (int id = 0; id < AXI_IDS; id++) begin
      ar_q[id].delete();
      r_beat[id] = 0;
      r_err[id]  = 1'b0;
    end
    for (int k = 0; k < CLASSES; k++) begin
      credits_held[k] = 0;
      credits_not_due[k] = 0;
    end
    rsp_open = 1'b0;
    rsp_key = 0;
    rsp_beat0 = '0;
    rsp_status = '0;
    w_beat = 0;
    w_data = '0;
    w_strb = '0;
    aw_held = 1'b0;
    ar_held = 1'b0;
    w_held = 1'b0;
    aw_payload = '0;
    ar_payload = '0;
    w_payload = '0;
    for (int id = 0; id < AXI_IDS; id++) begin
      ar_line_q[id].delete();
      ar_cycle_q[id].delete();
      aw_cycle[id] = 0;
      aw_open[id]  = 1'b0;
    end
    aw_waiting = 1'b0;
    ar_waiting = 1'b0;
    ar_open.delete();
    last_pick.delete();
    arb_weight = 32'h0000_1224;
    maint_busy = 1'b0;
    u_model.reset_state();
  endfunction

  function automatic int key_of(cls_e cls, logic [SRC_W-1:0] src, logic [RTAG_W-1:0] tag);
    return int'({cls[1:0], src, tag});
  endfunction

  function automatic string req_text(req_t r);
    return $sformatf("%s opcode %0d line %h pid %0d", r.cls.name(), r.opcode, r.line, r.pid);
  endfunction

  // RESET AND INITIALIZATION
  function automatic void check_outputs_quiet(string phase);
    if (o_creq_ready || o_sreq_ready || o_cwd_ready || o_swd_ready)
      fail("reset", $sformatf("request or write data ready high %s", phase));
    if (o_crsp_valid || o_ccmp_valid || o_scmp_valid || o_hint_valid)
      fail("reset", $sformatf("response, completion or hint valid high %s", phase));
    if (o_axi_awvalid || o_axi_wvalid || o_axi_arvalid)
      fail("reset", $sformatf("AXI valid high %s", phase));
  endfunction

  // Every cycle with i_rst_n low is checked, the first one included, because that is the cycle
  // in which an output driven only from reset registers is still high.
  function automatic bit handle_reset();
    string phase;
    if (!i_rst_n) begin
      reset_seen = 1'b1;
      reset_cycles++;
      since_reset = 0;
      init_done   = 1'b0;
      credit_seen = 1'b0;
      if (reset_cycles == 1) clear_state();
      if (reset_cycles == 1) phase = "in the first cycle of reset";
      else phase = "in reset";
      check_outputs_quiet(phase);
      if (o_axi_bready || o_axi_rready) fail("reset", $sformatf("AXI ready high %s", phase));
      if (o_crd_rd || o_crd_wb || o_crd_st) fail("reset", $sformatf("credit returned %s", phase));
      if (o_apb_pready) fail("reset", $sformatf("PREADY high %s", phase));
      return 1'b1;
    end
    reset_cycles = 0;
    if (!reset_seen) return 1'b1;
    since_reset++;
    if (since_reset == 1 && (o_axi_bready || o_axi_rready))
      fail("reset", "BREADY or RREADY high in the first cycle after reset");
    if (since_reset >= 2 && !o_axi_bready)
      fail("axi", $sformatf("BREADY low in cycle %0d after reset", since_reset));
    if (!init_done && (o_creq_ready || o_sreq_ready || o_crd_rd || o_crd_wb || o_crd_st)) begin
      if (since_reset < INIT_CYCLES)
        fail("reset", $sformatf(
             "port active %0d cycles after reset, the walk takes %0d", since_reset, INIT_CYCLES));
      init_done = 1'b1;
    end
    if (!init_done) check_outputs_quiet("during the tag initialization walk");
    if (!credit_seen && (o_crd_rd || o_crd_wb || o_crd_st)) credit_seen = 1'b1;
    return 1'b0;
  endfunction

  // APB
  function automatic void monitor_apb();
    bit quiet;
    if (!(i_apb_psel && i_apb_penable && o_apb_pready)) return;
    if (i_apb_pwrite && i_apb_pstrb != 4'hF && !o_apb_pslverr)
      fail("apb", $sformatf(
           "write to %h with strobes %h completed without PSLVERR", i_apb_paddr, i_apb_pstrb));
    if (o_apb_pslverr) return;
    if (i_apb_pwrite) begin
      u_model.apb_write(i_apb_paddr, i_apb_pwdata);
      maint_write({i_apb_paddr[APB_ADDR_W-1:2], 2'b00}, i_apb_pwdata);
    end else begin
      if ({i_apb_paddr[APB_ADDR_W-1:2], 2'b00} == 12'h054) maint_status(o_apb_prdata);
      quiet = reqs.size() == 0 && cycle - last_commit > QUIET_CYCLES;
      u_model.apb_read({i_apb_paddr[APB_ADDR_W-1:2], 2'b00}, o_apb_prdata, quiet);
    end
  endfunction

  // MAINTENANCE COMMANDS
  function automatic longint period_of(logic [APB_DATA_W-1:0] weights);
    longint total = 0;
    longint mt;
    longint turns;
    for (int k = 0; k < 4; k++) total += (weights[4*k+:4] == 0) ? 1 : longint'(weights[4*k+:4]);
    mt = (weights[15:12] == 0) ? 1 : longint'(weights[15:12]);
    turns = (MAINT_ENTRIES + mt - 1) / mt;
    return MAINT_HOLD + turns * (total - mt) + MAINT_ENTRIES - 1;
  endfunction

  function automatic longint maint_bound();
    longint drain;
    longint wake;
    longint rd_lat;
    longint wr_lat;
    rd_lat = maint_rd_lat;
    wr_lat = maint_wr_lat;
    for (int id = 0; id < AXI_IDS; id++) begin
      if (ar_cycle_q[id].size() > 0 && cycle - ar_cycle_q[id][0] > rd_lat)
        rd_lat = cycle - ar_cycle_q[id][0];
      if (aw_open[id] && cycle - aw_cycle[id] > wr_lat) wr_lat = cycle - aw_cycle[id];
    end
    if (ar_waiting && cycle - ar_valid_first > rd_lat) rd_lat = cycle - ar_valid_first;
    if (aw_waiting && cycle - aw_valid_first > wr_lat) wr_lat = cycle - aw_valid_first;
    drain = wr_lat + 2 * WB_ENTRIES;
    wake  = (rd_lat + FILL_CLOSE > drain) ? rd_lat + FILL_CLOSE : drain;
    return maint_hold + MAINT_LATENCY + MAINT_ROUNDS * maint_period +
        longint'(maint_returns) * (wake + maint_period) + longint'(maint_internal) +
        longint'(maint_urgent) + drain;
  endfunction

  function automatic void maint_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    longint period;
    if (addr == 12'h008) begin
      arb_weight = data;
      period = period_of(data);
      if (maint_busy && period > maint_period) maint_period = period;
    end else if (addr == 12'h040 && data[31]) begin
      maint_busy = 1'b1;
      maint_late = 1'b0;
      maint_start = cycle;
      maint_hold = init_done ? 0 : INIT_CYCLES;
      maint_period = period_of(arb_weight);
      maint_returns = 0;
      maint_internal = 0;
      maint_urgent = 0;
      maint_rd_lat = 0;
      maint_wr_lat = 0;
    end
  endfunction

  // Completion shows only in MAINT_STATUS, so a read that still shows BUSY past the bound is the
  // failure, and the time to the first read that shows completion is what gets reported. A read
  // returns the value of its setup phase, one cycle before the access phase seen here.
  function automatic void maint_status(logic [APB_DATA_W-1:0] data);
    longint elapsed;
    longint limit;
    if (!maint_busy) return;
    elapsed = cycle - 1 - maint_start;
    limit   = maint_bound();
    if (data[0]) begin
      if (elapsed > limit && !maint_late) begin
        fail("maintenance bound", $sformatf(
             "command started in cycle %0d still busy after %0d cycles, bound %0d (%0d returns)",
             maint_start,
             elapsed,
             limit,
             maint_returns
             ));
        maint_late = 1'b1;
      end
      return;
    end
    maint_busy = 1'b0;
    maint_done_count++;
    maint_last_time  = elapsed;
    maint_last_bound = limit;
    if (elapsed > maint_worst_time) begin
      maint_worst_time  = elapsed;
      maint_worst_bound = limit;
    end
    $display(
        "CHECKER: maintenance command of cycle %0d seen complete after %0d cycles, bound %0d (period %0d, %0d returns, %0d IN picks, %0d urgent picks, read latency %0d, write latency %0d)",
        maint_start, elapsed, limit, maint_period, maint_returns, maint_internal, maint_urgent,
        maint_rd_lat, maint_wr_lat);
  endfunction

  // READ OUTCOMES
  function automatic void count_read(req_t r, bit model_miss);
    bit miss;
    miss = model_miss || r.ar_before ||
        (ar_last.exists(r.line) && ar_last[r.line] >= r.accept_cycle);
    if (miss) read_misses[r.pid]++;
    else read_hits[r.pid]++;
    read_latency[r.pid] += cycle - r.accept_cycle;
  endfunction

  function automatic void clear_read_counts();
    for (int p = 0; p < PARTS; p++) begin
      read_hits[p] = 0;
      read_misses[p] = 0;
      read_latency[p] = 0;
    end
  endfunction

  // CREDITS AND REQUESTS
  function automatic void accept(cls_e cls, logic [ADDR_W-1:0] addr, logic [1:0] opcode,
                                 logic [PID_W-1:0] pid, logic [SRC_W-1:0] src,
                                 logic [RTAG_W-1:0] tag, bit hint, logic [CORE_W-1:0] core);
    req_t r;
    int key = key_of(cls, src, tag);
    bit routed_now;
    bit routed_before;
    bit needs_data;
    hist_t h;
    if (credits_held[int'(cls)] == 0)
      fail("stimulus", $sformatf("%s request sent without a credit", cls.name()));
    else credits_held[int'(cls)]--;
    if (reqs.exists(key)) begin
      fail("stimulus", $sformatf(
           "%s source %0d tag %0d reused while in flight", cls.name(), src, tag));
      return;
    end
    r = '{cls: CLS_RD, mode: STASH_OFF, mode_alt: STASH_OFF, default: '0};
    r.seq = seq_next++;
    r.cls = cls;
    r.opcode = opcode;
    r.line = addr[ADDR_W-1:OFFSET_W];
    r.pid = pid;
    r.hint = hint;
    r.core = core;
    r.accept_cycle = cycle;
    r.illegal = (cls == CLS_ST) ? opcode inside {OPC_READ, OPC_RESERVED} : opcode == OPC_RESERVED;
    routed_now = !u_model.misroute_en || slice_of(r.line) == i_slice_id;
    routed_before = !u_model.misroute_en_prev || slice_of(r.line) == i_slice_id;
    r.misroute = !routed_now;
    r.maybe_misroute = u_model.ctrl_window() && routed_now != routed_before;
    r.mode = u_model.stash_mode;
    r.mode_alt = u_model.ctrl_window() ? u_model.stash_mode_prev : u_model.stash_mode;
    r.ar_before = ar_open.exists(r.line);
    needs_data = (cls != CLS_RD) && !r.illegal;
    credits_not_due[int'(cls)]++;
    reqs[key] = r;
    if (needs_data) data_q[cls==CLS_ST].push_back(r.seq);
    if (r.illegal || (r.misroute && !r.maybe_misroute)) return;
    order_q[{cls[1:0], r.line}].push_back(r.seq);
    if (!needs_data) return;
    u_model.add_write(r.seq, opcode == OPC_WRITE_FULL);
    h = '{cls: CLS_RD, default: '0};
    h.seq = r.seq;
    h.cls = cls;
    h.accept_cycle = cycle;
    h.done_cycle = -1;
    h.full = opcode == OPC_WRITE_FULL;
    hist[r.line].push_back(h);
    if (hist[r.line].size() > HIST_DEPTH) begin
      hist_line.delete(hist[r.line][0].seq);
      void'(hist[r.line].pop_front());
    end
    hist_line[r.seq] = r.line;
  endfunction

  function automatic void monitor_requests();
    if (credit_seen && !(o_creq_ready && o_sreq_ready))
      fail("credits", "request ready low after the first credit");
    if (i_creq_valid && o_creq_ready)
      accept(i_creq_opcode inside {OPC_READ, OPC_RESERVED} ? CLS_RD : CLS_WB, i_creq_addr,
             i_creq_opcode, i_creq_pid, i_creq_src, i_creq_tag, 1'b0, '0);
    if (i_sreq_valid && o_sreq_ready)
      accept(CLS_ST, i_sreq_addr, i_sreq_opcode, i_sreq_pid, i_sreq_src, i_sreq_tag, i_sreq_hint,
             i_sreq_core);
  endfunction

  // A read's credit is due once it has committed or been answered. A write's is due once its
  // completion has been taken and, when it committed, its slot has been released. A misrouted or
  // illegal write never takes a slot, so its completion alone makes its credit due. The slice may
  // return only due credits.
  function automatic void credit_due(int key);
    if (!reqs.exists(key) || reqs[key].credit_due) return;
    reqs[key].credit_due = 1'b1;
    credits_not_due[int'(reqs[key].cls)]--;
  endfunction

  function automatic void check_credits_due();
    string waiting;
    int shown;
    int in_slot;
    for (int k = 0; k < CLASSES; k++) begin
      if (credits_held[k] + credits_not_due[k] <= CREDITS[k]) continue;
      waiting = "";
      shown   = 0;
      in_slot = 0;
      foreach (reqs[key]) begin
        if (int'(reqs[key].cls) == k && !reqs[key].credit_due && shown < 3) begin
          waiting = {
            waiting,
            $sformatf(
                "; %s accepted at cycle %0d%s",
                req_text(
                    reqs[key]
                ),
                reqs[key].accept_cycle,
                reqs[key].has_slot ? $sformatf(
                    ", slot %0d %s",
                    reqs[key].slot_id % (1 << SLOT_W),
                    reqs[key].data_taken ? "released" : "held"
                ) : ""
            )
          };
          shown++;
        end
      end
      foreach (slot_holds[id]) begin
        if (int'(slot_holds[id].cls) == k && slot_holds[id].completed) begin
          if (in_slot < 3)
            waiting = {
              waiting,
              $sformatf(
                  "; completed write of line %h still in slot %0d",
                  slot_holds[id].line,
                  id % (1 << SLOT_W)
              )
            };
          in_slot++;
        end
      end
      fail("credit return", $sformatf(
           "%s credit returned early: %0d held by the requester and %0d requests not yet committed, completed or out of their slots (%0d completed with the data in the slot), %0d configured%s",
           cls_e'(k),
           credits_held[k],
           credits_not_due[k],
           in_slot,
           CREDITS[k],
           waiting
           ));
    end
  endfunction

  function automatic void monitor_credits();
    if (o_crd_rd) credits_held[int'(CLS_RD)]++;
    if (o_crd_wb) credits_held[int'(CLS_WB)]++;
    if (o_crd_st) credits_held[int'(CLS_ST)]++;
    for (int k = 0; k < CLASSES; k++) begin
      if (credits_held[k] > CREDITS[k])
        fail("credits", $sformatf(
             "%s credits held %0d, configured %0d", cls_e'(k), credits_held[k], CREDITS[k]));
    end
  endfunction

  // WRITE DATA
  function automatic void take_data(int channel, logic [BEAT_W-1:0] data, logic [BEAT_BYTES-1:0] be,
                                    logic last);
    int seq;
    int beat = data_beat[channel];
    if (data_q[channel].size() == 0) begin
      fail("stimulus", $sformatf(
           "%s write data with no write waiting for it", channel != 0 ? "stash" : "core"));
      return;
    end
    seq = data_q[channel][0];
    if (last != (beat == BEATS - 1))
      fail("stimulus", $sformatf("write data last %0b on beat %0d", last, beat));
    u_model.write_beat(seq, beat, data, be);
    if (hist_line.exists(seq)) begin
      foreach (hist[hist_line[seq]][i]) begin
        if (hist[hist_line[seq]][i].seq == seq) begin
          hist[hist_line[seq]][i].data[BEAT_W*beat+:BEAT_W] = data;
          hist[hist_line[seq]][i].be[BEAT_BYTES*beat+:BEAT_BYTES] =
              hist[hist_line[seq]][i].full ? '1 : be;
          if (beat == BEATS - 1) hist[hist_line[seq]][i].ready = 1'b1;
        end
      end
    end
    if (beat == BEATS - 1) begin
      void'(data_q[channel].pop_front());
      data_beat[channel] = 0;
    end else begin
      data_beat[channel] = beat + 1;
    end
  endfunction

  function automatic void monitor_write_data();
    if (i_cwd_valid && o_cwd_ready) take_data(0, i_cwd_data, i_cwd_be, i_cwd_last);
    if (i_swd_valid && o_swd_ready) take_data(1, i_swd_data, i_swd_be, i_swd_last);
  endfunction

  function automatic void forget_order(req_t r);
    logic [LINE_W+1:0] order_key = {r.cls[1:0], r.line};
    if (!order_q.exists(order_key)) return;
    foreach (order_q[order_key][i]) begin
      if (order_q[order_key][i] == r.seq) begin
        order_q[order_key].delete(i);
        break;
      end
    end
    if (order_q[order_key].size() == 0) order_q.delete(order_key);
  endfunction

  function automatic void forget_hist(int seq);
    if (!hist_line.exists(seq)) return;
    foreach (hist[hist_line[seq]][i]) begin
      if (hist[hist_line[seq]][i].seq == seq) begin
        hist[hist_line[seq]].delete(i);
        break;
      end
    end
    hist_line.delete(seq);
  endfunction

  // COMMIT RECORD
  function automatic op_e op_of(req_t r);
    case (r.opcode)
      OPC_WRITE_FULL: return OP_WRITE_FULL;
      OPC_WRITE_PART: return OP_WRITE_PART;
      default: return OP_READ;
    endcase
  endfunction

  // A pick can be urgent once its entry has waited 128 cycles since its acceptance or its last
  // pick. Eligibility and cancelled picks are not visible here, so every pick that comes that late
  // is counted, which can only lengthen the bound.
  function automatic void note_pick(commit_t c);
    int key;
    longint pick;
    longint since;
    key = key_of(c.op.cls, c.op.src, c.op.rtag);
    if (!reqs.exists(key)) return;
    pick  = cycle - PICK_TO_COMMIT;
    since = reqs[key].accept_cycle;
    if (last_pick.exists(key) && last_pick[key] > since) since = last_pick[key];
    if (maint_busy && pick - since >= URGENT_WAIT) maint_urgent++;
    last_pick[key] = pick;
  endfunction

  function automatic void monitor_commit();
    commit_t c = i_commit;
    req_t r;
    if (!c.valid) return;
    last_commit = cycle;
    if (maint_busy && c.op.cls == CLS_MT && c.ret) maint_returns++;
    if (maint_busy && c.op.cls == CLS_IN) maint_internal++;
    if (c.op.cls inside {CLS_RD, CLS_WB, CLS_ST}) note_pick(c);
    // A returned parity repair still drops its way (interface, "Commit record").
    if (c.ret && c.par_repair) u_model.parity_repair(c);
    if (c.op.cls inside {CLS_RD, CLS_WB, CLS_ST}) begin
      if (!take_commit(c, r)) return;
    end else begin
      if (c.ret) return;
      r = '{cls: CLS_RD, seq: -1, mode: STASH_OFF, mode_alt: STASH_OFF, default: '0};
    end
    u_model.req_mode = r.mode;
    u_model.req_mode_alt = r.mode_alt;
    u_model.commit(c, r.seq, r.hint, r.core);
  endfunction

  // Matches a request's commit; returns 1 when the model must apply it.
  function automatic bit take_commit(commit_t c, output req_t r);
    int key;
    logic [LINE_W+1:0] order_key;
    key = key_of(c.op.cls, c.op.src, c.op.rtag);
    if (!reqs.exists(key)) begin
      fail("commit record", $sformatf(
           "%s commit of line %h for source %0d tag %0d, none in flight",
           c.op.cls.name(),
           c.op.line,
           c.op.src,
           c.op.rtag
           ));
      r = '{cls: CLS_RD, mode: STASH_OFF, mode_alt: STASH_OFF, default: '0};
      return 1'b0;
    end
    r = reqs[key];
    if (r.committed) fail("commit record", $sformatf("second commit of %s", req_text(r)));
    if (r.illegal || (r.misroute && !r.maybe_misroute))
      fail("misroute", $sformatf("%s entered the pipeline", req_text(r)));
    if (c.op.line != r.line || c.op.pid != r.pid || c.op.op != op_of(r))
      fail("commit record", $sformatf(
           "commit of %s carries op %s line %h pid %0d",
           req_text(
               r
           ),
           c.op.op.name(),
           c.op.line,
           c.op.pid
           ));
    if (c.ret) begin
      if (c.reason == RET_NONE)
        fail("commit record", $sformatf("%s returned without a reason", req_text(r)));
      return 1'b0;
    end
    if (r.committed || r.illegal) return 1'b0;

    // Same-class order on one line
    order_key = {r.cls[1:0], r.line};
    if (order_q.exists(
            order_key
        ) && order_q[order_key].size() > 0 && order_q[order_key][0] != r.seq) begin
      if (!reqs_maybe(order_q[order_key][0]))
        fail("ordering", $sformatf(
             "%s committed ahead of an older %s request to the same line", req_text(r), r.cls.name()
             ));
    end
    forget_order(r);
    r.committed = 1'b1;
    r.misroute = 1'b0;
    r.maybe_misroute = 1'b0;
    if (r.cls != CLS_RD) begin
      r.has_slot = 1'b1;
      r.slot_id  = slot_id_of(r.cls, c.op.slot);
      if (slot_holds.exists(r.slot_id))
        fail("slot release", $sformatf(
             "%s committed with slot %0d, which still holds the data of line %h",
             req_text(
                 r
             ),
             c.op.slot,
             slot_holds[r.slot_id].line
             ));
      slot_holds[r.slot_id] = '{key: key, completed: 1'b0, cls: r.cls, line: r.line};
    end
    reqs[key] = r;
    if (r.cls == CLS_RD) credit_due(key);
    return 1'b1;
  endfunction

  function automatic int slot_id_of(cls_e cls, logic [SLOT_W-1:0] slot);
    return int'({cls[1:0], slot});
  endfunction

  // A release takes the data of the write that committed with that slot. Releases are taken
  // before the commit of the same cycle, because awl_data never releases a slot in the cycle of
  // its commit.
  function automatic void monitor_slot_release();
    int id;
    slot_hold_t h;
    if (!i_slot_release) return;
    id = slot_id_of(i_slot_release_cls, i_slot_release_slot);
    if (!slot_holds.exists(id)) begin
      fail("slot release", $sformatf(
           "%s slot %0d released, no committed write holds it",
           i_slot_release_cls.name(),
           i_slot_release_slot
           ));
      return;
    end
    h = slot_holds[id];
    slot_holds.delete(id);
    slot_releases++;
    if (h.completed) begin
      slot_late_releases++;
      credits_not_due[int'(h.cls)]--;
    end else if (reqs.exists(h.key)) begin
      reqs[h.key].data_taken = 1'b1;
    end
  endfunction

  function automatic bit reqs_maybe(int seq);
    foreach (reqs[k]) begin
      if (reqs[k].seq == seq) return reqs[k].maybe_misroute;
    end
    return 1'b0;
  endfunction

  // RESPONSES
  // A read accepted after a write's completion returns, in each byte of that write, its data or
  // the data of a write that may be ordered after it. A write is ordered before the completed one
  // when it completed before that one was accepted, or is older in the same class.
  function automatic void check_after_completion(req_t r, data_t data, mask_t skip);
    hist_t done;
    hist_t other;
    mask_t wrong;
    if (!hist.exists(r.line)) return;
    foreach (hist[r.line][i]) begin
      done = hist[r.line][i];
      if (done.done_cycle < 0 || done.done_cycle > r.accept_cycle) continue;
      if (!done.ready) begin
        fail("read after completion", $sformatf(
             "read of %h answered before the data of a completed write arrived", r.line));
        continue;
      end
      wrong = done.be & ~skip & ~u_model.equal_bytes(data, done.data);
      foreach (hist[r.line][j]) begin
        other = hist[r.line][j];
        if (j == i || !other.ready) continue;
        if (other.done_cycle >= 0 && other.done_cycle <= done.accept_cycle) continue;
        if (other.cls == done.cls && other.seq < done.seq) continue;
        wrong &= ~(other.be & u_model.equal_bytes(data, other.data));
      end
      if (wrong != 0)
        fail("read after completion", $sformatf(
             "read of %h byte %0d: expected %h from the write completed at cycle %0d or a later write, seen %h",
             r.line,
             u_model.first_byte(
                 wrong
             ),
             done.data[8*u_model.first_byte(
                 wrong
             )+:8],
             done.done_cycle,
             data[8*u_model.first_byte(
                 wrong
             )+:8]
             ));
    end
  endfunction

  function automatic void finish_read(int key, data_t data, logic [1:0] status);
    req_t r = reqs[key];
    bit resolved;
    data_t expected;
    mask_t skip;
    mask_t wrong;
    bit poison_ok;
    bit expect_err;
    if (r.illegal || (r.misroute && !r.maybe_misroute) || (r.maybe_misroute && !r.committed)) begin
      if (status != STATUS_ERR || data != '0)
        fail("read data", $sformatf(
             "%s: status %0d data %h, expected ERR with zero data", req_text(r), status, data));
    end else if (r.committed) begin
      resolved = u_model.snap[r.seq].resolved;
      expected = u_model.snap[r.seq].data;
      poison_ok = u_model.snap[r.seq].poison_ok;
      expect_err = u_model.snap[r.seq].inst >= 0 &&
          u_model.inst_err.exists(u_model.snap[r.seq].inst);
      if (!resolved) begin
        fail("read data", $sformatf(
             "%s answered before the data of an earlier write arrived", req_text(r)));
      end else if (expect_err) begin
        if (status != STATUS_ERR || data != '0)
          fail(
              "read data", $sformatf(
              "%s: status %0d data %h, expected ERR after an RRESP error", req_text(r), status, data
              ));
      end else if (status == STATUS_ERR || (status == STATUS_POISON && !poison_ok) ||
                   status == 2'd3) begin
        fail("read data", $sformatf("%s: status %0d, expected OK", req_text(r), status));
      end else begin
        skip  = u_model.snap[r.seq].dont_care | ((status == STATUS_POISON) ? mask_t'(8'hFF) : '0);
        wrong = ~skip & ~u_model.equal_bytes(data, expected);
        if (wrong != 0)
          fail("read data", $sformatf(
               "%s byte %0d: expected %h, seen %h; expected line %h, seen %h",
               req_text(
                   r
               ),
               u_model.first_byte(
                   wrong
               ),
               expected[8*u_model.first_byte(
                   wrong
               )+:8],
               data[8*u_model.first_byte(
                   wrong
               )+:8],
               expected,
               data
               ));
      end
      count_read(r, u_model.snap[r.seq].miss);
      if (status != STATUS_ERR) begin
        skip = (status == STATUS_POISON) ? mask_t'(8'hFF) : '0;
        skip |= u_model.snap[r.seq].dont_care;
        check_after_completion(r, data, skip);
      end
      u_model.snap.delete(r.seq);
    end
    reads_checked++;
    forget_order(r);
    credit_due(key);
    reqs.delete(key);
  endfunction

  function automatic void monitor_response();
    int key = key_of(CLS_RD, o_crsp_src, o_crsp_tag);
    if (rsp_open && !o_crsp_valid) fail("response beats", "valid low between the two beats");
    // A refused read is answered from the cycle its response is presented.
    if (o_crsp_valid && reqs.exists(
            key
        ) && reqs[key].cls == CLS_RD && !reqs[key].committed &&
            (reqs[key].illegal || reqs[key].misroute || reqs[key].maybe_misroute))
      credit_due(key);
    if (!(o_crsp_valid && i_crsp_ready)) return;
    if (!rsp_open) begin
      if (o_crsp_last) begin
        fail("response beats", $sformatf(
             "source %0d tag %0d: last on beat 0", o_crsp_src, o_crsp_tag));
        return;
      end
      if (!reqs.exists(key) || reqs[key].cls != CLS_RD) begin
        fail("response", $sformatf(
             "response to source %0d tag %0d, no read in flight", o_crsp_src, o_crsp_tag));
        return;
      end
      if (!reqs[key].committed && !reqs[key].illegal && !reqs[key].misroute &&
          !reqs[key].maybe_misroute)
        fail("ordering", $sformatf("%s answered before its commit", req_text(reqs[key])));
      rsp_open = 1'b1;
      rsp_key = key;
      rsp_beat0 = o_crsp_data;
      rsp_status = o_crsp_status;
    end else begin
      rsp_open = 1'b0;
      if (key != rsp_key || !o_crsp_last || o_crsp_status != rsp_status) begin
        fail("response beats", $sformatf(
             "beat 1 of source %0d tag %0d status %0d last %0b follows beat 0 of key %h status %0d",
             o_crsp_src,
             o_crsp_tag,
             o_crsp_status,
             o_crsp_last,
             rsp_key,
             rsp_status
             ));
      end
      finish_read(rsp_key, {o_crsp_data, rsp_beat0}, rsp_status);
    end
  endfunction

  function automatic void finish_write(cls_e cls, logic [SRC_W-1:0] src, logic [RTAG_W-1:0] tag,
                                       logic [1:0] status);
    int   key = key_of(cls, src, tag);
    req_t r;
    if (!reqs.exists(key)) begin
      fail("completion", $sformatf(
           "%s completion to source %0d tag %0d, no write in flight", cls.name(), src, tag));
      return;
    end
    r = reqs[key];
    if (r.illegal || (r.misroute && !r.maybe_misroute) || (r.maybe_misroute && !r.committed)) begin
      if (status != STATUS_ERR)
        fail("completion", $sformatf("%s: status %0d, expected ERR", req_text(r), status));
      u_model.drop_write(r.seq);
      forget_hist(r.seq);
    end else begin
      if (!r.committed) fail("ordering", $sformatf("%s completed before its commit", req_text(r)));
      if (status != STATUS_OK)
        fail("completion", $sformatf("%s: status %0d, expected OK", req_text(r), status));
      if (hist_line.exists(r.seq)) begin
        foreach (hist[hist_line[r.seq]][i]) begin
          if (hist[hist_line[r.seq]][i].seq == r.seq) hist[hist_line[r.seq]][i].done_cycle = cycle;
        end
      end
    end
    writes_checked++;
    forget_order(r);
    if (r.has_slot && !r.data_taken && slot_holds.exists(r.slot_id))
      slot_holds[r.slot_id].completed = 1'b1;
    else credit_due(key);
    reqs.delete(key);
  endfunction

  function automatic void monitor_completions();
    if (o_ccmp_valid && i_ccmp_ready) finish_write(CLS_WB, o_ccmp_src, o_ccmp_tag, o_ccmp_status);
    if (o_scmp_valid && i_scmp_ready) finish_write(CLS_ST, o_scmp_src, o_scmp_tag, o_scmp_status);
  endfunction

  // AXI
  function automatic void check_ax(
      string channel, logic [ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len, logic [2:0] size,
      logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if (addr[OFFSET_W-1:0] != 0 || len != AXI_LEN_LINE || size != AXI_SIZE_BEAT ||
        burst != AXI_BURST_INCR || lock || cache != AXI_CACHE_ATTR || prot != 0 || qos != 0)
      fail("axi", $sformatf(
           "%s addr %h len %0d size %0d burst %0d lock %0b cache %h prot %0d qos %0d",
           channel,
           addr,
           len,
           size,
           burst,
           lock,
           cache,
           prot,
           qos
           ));
  endfunction

  function automatic void monitor_axi_write();
    if (aw_held && !(o_axi_awvalid && {o_axi_awid, o_axi_awaddr} == aw_payload))
      fail("axi", "AW valid or payload changed before AWREADY");
    aw_held = o_axi_awvalid && !i_axi_awready;
    if (o_axi_awvalid && !aw_waiting) begin
      aw_waiting = 1'b1;
      aw_valid_first = cycle;
    end
    aw_payload = {o_axi_awid, o_axi_awaddr};
    if (w_held && !(o_axi_wvalid && {o_axi_wdata, o_axi_wstrb, o_axi_wlast} == w_payload))
      fail("axi", "W valid or payload changed before WREADY");
    w_held = o_axi_wvalid && !i_axi_wready;
    w_payload = {o_axi_wdata, o_axi_wstrb, o_axi_wlast};
    if (w_beat == 1 && !o_axi_wvalid) fail("axi", "W beats of one burst not contiguous");

    if (o_axi_awvalid && i_axi_awready) begin
      check_ax("AW", o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst, o_axi_awlock,
               o_axi_awcache, o_axi_awprot, o_axi_awqos);
      aw_q.push_back(int'(o_axi_awid));
      aw_cycle[o_axi_awid] = aw_valid_first;
      aw_open[o_axi_awid] = 1'b1;
      aw_waiting = 1'b0;
      u_model.axi_aw(int'(o_axi_awid), o_axi_awaddr[ADDR_W-1:OFFSET_W]);
    end

    if (o_axi_wvalid && i_axi_wready) begin
      if (o_axi_wlast != (w_beat == BEATS - 1))
        fail("axi", $sformatf("WLAST %0b on beat %0d", o_axi_wlast, w_beat));
      w_data[BEAT_W*w_beat+:BEAT_W] = o_axi_wdata;
      w_strb[BEAT_BYTES*w_beat+:BEAT_BYTES] = o_axi_wstrb;
      if (w_beat == BEATS - 1) begin
        w_burst_data.push_back(w_data);
        w_burst_strb.push_back(w_strb);
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end

    while (aw_q.size() > 0 && w_burst_data.size() > 0) begin
      u_model.axi_w(aw_q.pop_front(), w_burst_data.pop_front(), w_burst_strb.pop_front());
    end

    if (i_axi_bvalid && o_axi_bready) begin
      u_model.axi_b(int'(i_axi_bid), i_axi_bresp);
      if (maint_busy && cycle - aw_cycle[i_axi_bid] > maint_wr_lat)
        maint_wr_lat = cycle - aw_cycle[i_axi_bid];
      aw_open[i_axi_bid] = 1'b0;
    end
  endfunction

  function automatic void monitor_axi_read();
    int id = int'(i_axi_rid);
    if (ar_held && !(o_axi_arvalid && {o_axi_arid, o_axi_araddr} == ar_payload))
      fail("axi", "AR valid or payload changed before ARREADY");
    ar_held = o_axi_arvalid && !i_axi_arready;
    if (o_axi_arvalid && !ar_waiting) begin
      ar_waiting = 1'b1;
      ar_valid_first = cycle;
    end
    ar_payload = {o_axi_arid, o_axi_araddr};

    if (o_axi_arvalid && i_axi_arready) begin
      check_ax("AR", o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst, o_axi_arlock,
               o_axi_arcache, o_axi_arprot, o_axi_arqos);
      ar_q[o_axi_arid].push_back(u_model.axi_ar(int'(o_axi_arid), o_axi_araddr[ADDR_W-1:OFFSET_W]));
      ar_line_q[o_axi_arid].push_back(o_axi_araddr[ADDR_W-1:OFFSET_W]);
      ar_cycle_q[o_axi_arid].push_back(ar_valid_first);
      ar_waiting = 1'b0;
      ar_open[o_axi_araddr[ADDR_W-1:OFFSET_W]]++;
      ar_last[o_axi_araddr[ADDR_W-1:OFFSET_W]] = cycle;
    end

    // RREADY falls only in the cycle after a beat was taken, and the input stage is empty in
    // the second cycle after reset.
    if (since_reset >= 2 && !o_axi_rready && (since_reset == 2 || (rready_last && !r_taken_last)))
      fail("axi", $sformatf(
           "RREADY low in cycle %0d after reset with no R beat taken in the cycle before",
           since_reset
           ));
    rready_last  = o_axi_rready;
    r_taken_last = i_axi_rvalid && o_axi_rready;

    if (!(i_axi_rvalid && o_axi_rready)) return;
    if (ar_q[id].size() == 0) begin
      fail("axi", $sformatf("R beat with ID %0d and no read outstanding", id));
      return;
    end
    r_err[id] |= i_axi_rresp != AXI_RESP_OKAY;
    if (i_axi_rlast != (r_beat[id] == BEATS - 1))
      fail("axi", $sformatf("RLAST %0b on beat %0d of ID %0d", i_axi_rlast, r_beat[id], id));
    if (r_beat[id] == BEATS - 1) begin
      u_model.axi_r_done(id, ar_q[id].pop_front(), r_err[id]);
      close_ar(id);
      r_beat[id] = 0;
      r_err[id]  = 1'b0;
    end else begin
      r_beat[id]++;
    end
  endfunction

  function automatic void close_ar(int id);
    line_t  line;
    longint latency;
    if (ar_line_q[id].size() == 0) return;
    line = ar_line_q[id].pop_front();
    latency = cycle - ar_cycle_q[id].pop_front();
    if (maint_busy && latency > maint_rd_lat) maint_rd_lat = latency;
    if (!ar_open.exists(line)) return;
    ar_open[line]--;
    if (ar_open[line] <= 0) ar_open.delete(line);
  endfunction

  function automatic void monitor_progress();
    if (cycle % 64 != 0) return;
    u_model.check_wb_age(bound);
    foreach (reqs[k]) begin
      if (!reqs[k].late && cycle - reqs[k].accept_cycle > bound) begin
        fail("progress", $sformatf(
             "%s accepted at cycle %0d unanswered after %0d cycles",
             req_text(
                 reqs[k]
             ),
             reqs[k].accept_cycle,
             bound
             ));
        reqs[k].late = 1'b1;
      end
    end
  endfunction

  // PER CYCLE
  // Port values are read before the clock edge updates them, so stimulus must change after the
  // edge (nonblocking assignments or a clocking block).
  always @(posedge i_clk) sample ();

  function automatic void sample ();
    cycle++;
    u_model.tick(cycle);
    if (handle_reset()) return;
    monitor_apb();
    monitor_requests();
    monitor_credits();
    monitor_write_data();
    if (o_hint_valid && i_hint_ready) u_model.hint(o_hint_core, o_hint_line);
    u_model.note_trk_free(i_trk_free);
    monitor_slot_release();
    monitor_commit();
    u_model.hint_cycle(i_slot_release, i_slot_release_cls, int'(i_slot_release_slot),
                       o_hint_valid && i_hint_ready, o_hint_core, o_hint_line);
    u_model.settle();
    monitor_response();
    monitor_completions();
    check_credits_due();
    monitor_axi_write();
    monitor_axi_read();
    monitor_progress();
  endfunction

  // TASKS FOR TESTS
  task automatic init_line(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data);
    u_mem.poke_line(line, data);
    u_model.init_line(line, data);
  endtask

  // The tag RAMs of a netlist are macro tiles, so its tag rows are not checked.
`ifndef AWL_NETLIST
  function automatic logic [ROW_W-1:0] tag_row(int set);
    int row = set >> 2;
    case (tag_bank_of(
        SET_IDX_W'(set), SET_W
    ))
      2'd0: return u_dut.u_tagpipe.g_bank[0].u_ram.mem[row];
      2'd1: return u_dut.u_tagpipe.g_bank[1].u_ram.mem[row];
      2'd2: return u_dut.u_tagpipe.g_bank[2].u_ram.mem[row];
      default: return u_dut.u_tagpipe.g_bank[3].u_ram.mem[row];
    endcase
  endfunction
`endif

  // Tests call these from many places and the simulator copies a task body into every call site,
  // so the work runs once in the process below and the tasks only hand it over.
  typedef enum logic [1:0] {
    REQ_QUIESCENT,
    REQ_MEMORY,
    REQ_FINAL
  } test_req_e;

  test_req_e test_req;
  bit test_busy = 1'b0;
  event test_go;

  task automatic check_quiescent();
    run_request(REQ_QUIESCENT);
  endtask

  task automatic check_memory();
    run_request(REQ_MEMORY);
  endtask

  task automatic final_check();
    run_request(REQ_FINAL);
  endtask

  task automatic run_request(test_req_e kind);
    wait (!test_busy);
    test_busy = 1'b1;
    test_req  = kind;
    ->test_go;
    wait (!test_busy);
  endtask

  initial begin
    forever begin
      @(test_go);
      case (test_req)
        REQ_QUIESCENT: quiescent_now();
        REQ_MEMORY: u_model.check_memory();
        default: finish_now();
      endcase
      test_busy = 1'b0;
    end
  end

  function automatic void quiescent_now();
`ifndef AWL_NETLIST
    logic [ROW_W-1:0] rows[SETS];
    for (int s = 0; s < SETS; s++) rows[s] = tag_row(s);
    u_model.check_rows(rows);
`endif
    u_model.check_idle();
    foreach (reqs[k])
    fail("progress", $sformatf("%s still in flight at a quiescent point", req_text(reqs[k])));
    foreach (slot_holds[id])
    fail("slot release", $sformatf(
         "%s slot %0d still holds the data of line %h at a quiescent point",
         slot_holds[id].cls.name(),
         id % (1 << SLOT_W),
         slot_holds[id].line
         ));
    for (int k = 0; k < CLASSES; k++) begin
      if (credits_held[k] != CREDITS[k])
        fail("credits", $sformatf(
             "%s credits held %0d at a quiescent point, expected %0d",
             cls_e'(k),
             credits_held[k],
             CREDITS[k]
             ));
    end
  endfunction

  task automatic finish_now();
    int waited = 0;
    int bypass_checked;
    while (waited < DRAIN_CYCLES && (reqs.size() > 0 || slot_holds.size() > 0)) begin
      @(posedge i_clk);
      waited++;
    end
    foreach (reqs[k])
      fail("progress", $sformatf(
           "%s accepted at cycle %0d never answered", req_text(reqs[k]), reqs[k].accept_cycle));
    foreach (slot_holds[id])
      fail("slot release", $sformatf(
           "%s slot %0d of line %h never released",
           slot_holds[id].cls.name(),
           id % (1 << SLOT_W),
           slot_holds[id].line
           ));
    if (maint_busy && !maint_late && cycle - maint_start > maint_bound())
      fail("maintenance bound", $sformatf(
           "command started in cycle %0d not seen complete after %0d cycles, bound %0d",
           maint_start,
           cycle - maint_start,
           maint_bound()
           ));
    if (maint_done_count > 0)
      $display(
          "CHECKER: %0d maintenance commands, longest %0d cycles against a bound of %0d",
          maint_done_count,
          maint_worst_time,
          maint_worst_bound
      );
    $display("CHECKER: %0d reads, %0d writes, %0d commits, %0d write-backs, %0d hints checked",
             reads_checked, writes_checked, u_model.commits_seen, u_model.write_backs_checked,
             u_model.hints_checked);
    $display("CHECKER: %0d ARs checked against the read ID rotation, at most %0d reads of one ID",
             u_model.ars_checked, u_model.id_reads_peak);
    $display("CHECKER: %0d slot releases, %0d of them after the write's completion", slot_releases,
             slot_late_releases);
    $display(
        "CHECKER: %0d hint merges (%0d into the leaving head), %0d drops (%0d while the head left)",
        u_model.hint_merges, u_model.hint_edge_merges, u_model.hint_drops, u_model.hint_edge_drops);
    $display("CHECKER: hint queue delays from the slot release still possible:%s",
             u_model.hint_lags_text());
    for (int lag = 0; lag < u_model.HINT_LAGS; lag++) begin
      if (!u_model.hint_lag_alive[lag])
        $display(
            "CHECKER:   delay %0d ruled out in cycle %0d: %s",
            lag,
            u_model.hint_lag_out_cycle[lag],
            u_model.hint_lag_error[lag]
        );
    end
    $display(
        "CHECKER: %0d victims checked against the tiers (%0d invalid, %0d over maximum, %0d above minimum, %0d other, %0d at the requester's maximum), %0d skipped",
        u_model.victim_checks, u_model.victim_tiers[0], u_model.victim_tiers[1],
        u_model.victim_tiers[2], u_model.victim_tiers[3], u_model.victim_tiers[4],
        u_model.victim_skips);
    bypass_checked = 0;
    for (int kind = 0; kind < 4; kind++) bypass_checked += u_model.bypass_counts[kind];
    $display(
        "CHECKER: %0d misses without allocation checked (%0d no-allocate, %0d empty mask, %0d quota without own line, %0d stash; modes off %0d, way mask %0d, quota %0d), %0d skipped",
        bypass_checked, u_model.bypass_counts[0], u_model.bypass_counts[1],
        u_model.bypass_counts[2], u_model.bypass_counts[3], u_model.bypass_modes[0],
        u_model.bypass_modes[1], u_model.bypass_modes[2], u_model.bypass_counts[4]);
    $display("CHECKER: %0d errors, %0d in the model", error_count, u_model.error_count);
    foreach (check_errors[name]) $display("CHECKER:   %s %0d", name, check_errors[name]);
    foreach (u_model.check_errors[name])
      $display("CHECKER:   %s %0d", name, u_model.check_errors[name]);
  endtask

endmodule
