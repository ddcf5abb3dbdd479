// Self-checking testbench of the data banks against a behavioural line memory.
module awl_data_tb
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int WB_ENTRIES = 16,
    parameter int SEED = 1,
    parameter int RANDOM_CYCLES = 30000,
    parameter int RATE_CYCLES = 20000
);

  localparam int SET_BITS = $clog2(SETS);
  localparam int ROWS = SETS * WAYS;
  localparam int KEYS = 1 << (SRC_W + RTAG_W);
  localparam int TRACKERS = 64;
  localparam int USED_SETS = (SETS < 16) ? SETS : 16;
  localparam int TAGS = WAYS + 6;
  localparam int SLOTS = 8;
  localparam int RATE_WARMUP = 1000;
  localparam int PIPE_DELAY = 5;  // issue to commit in the tag pipeline

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_be_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  commit_t commit;
  logic [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] bank_q_free;
  logic slot_rd_valid;
  cls_e slot_rd_cls;
  logic [SLOT_W-1:0] slot_rd_slot;
  line_data_t slot_rd_data;
  line_be_t slot_rd_be;
  logic slot_release;
  cls_e slot_release_cls;
  logic [SLOT_W-1:0] slot_release_slot;
  logic rsp_valid;
  logic rsp_ready;
  logic [BEAT_W-1:0] rsp_data;
  logic [SRC_W-1:0] rsp_src;
  logic [RTAG_W-1:0] rsp_tag;
  logic [1:0] rsp_status;
  logic rsp_last;
  logic err_rsp_valid;
  logic err_rsp_ready;
  logic [SRC_W-1:0] err_rsp_src;
  logic [RTAG_W-1:0] err_rsp_tag;
  logic r_valid;
  logic [AXI_ID_W-1:0] r_id;
  logic r_beat;
  logic [BEAT_W-1:0] r_data;
  logic [FILL_BUFS-1:0] fill_buf_busy;
  logic fill_valid;
  logic fill_ready;
  fill_cmd_t fill;
  logic fill_closed_valid;
  logic [TRK_IDX_W-1:0] fill_closed_trk;
  logic wb_ready_valid;
  logic [WB_IDX_W-1:0] wb_ready_idx;
  logic fwd_done_valid;
  logic [WB_IDX_W-1:0] fwd_done_idx;
  logic ls_rd_valid;
  logic [WB_IDX_W-1:0] ls_rd_idx;
  logic ls_rd_beat;
  logic [BEAT_W-1:0] ls_rdata;
  logic [BEAT_BYTES-1:0] ls_rstrb;
  logic inj_single;
  logic inj_double;
  logic inj_done;
  logic [DATA_BANKS-1:0] ecc_corr;
  logic [DATA_BANKS-1:0] ecc_uncorr;
  logic [DATA_BANKS-1:0][LINE_W-1:0] ecc_line;

  awl_data #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_commit           (commit),
      .o_bank_q_free      (bank_q_free),
      .o_slot_rd_valid    (slot_rd_valid),
      .o_slot_rd_cls      (slot_rd_cls),
      .o_slot_rd_slot     (slot_rd_slot),
      .i_slot_rd_data     (slot_rd_data),
      .i_slot_rd_be       (slot_rd_be),
      .o_slot_release     (slot_release),
      .o_slot_release_cls (slot_release_cls),
      .o_slot_release_slot(slot_release_slot),
      .o_rsp_valid        (rsp_valid),
      .i_rsp_ready        (rsp_ready),
      .o_rsp_data         (rsp_data),
      .o_rsp_src          (rsp_src),
      .o_rsp_tag          (rsp_tag),
      .o_rsp_status       (rsp_status),
      .o_rsp_last         (rsp_last),
      .i_err_rsp_valid    (err_rsp_valid),
      .o_err_rsp_ready    (err_rsp_ready),
      .i_err_rsp_src      (err_rsp_src),
      .i_err_rsp_tag      (err_rsp_tag),
      .i_r_valid          (r_valid),
      .i_r_id             (r_id),
      .i_r_beat           (r_beat),
      .i_r_data           (r_data),
      .o_fill_buf_busy    (fill_buf_busy),
      .i_fill_valid       (fill_valid),
      .o_fill_ready       (fill_ready),
      .i_fill             (fill),
      .o_fill_closed_valid(fill_closed_valid),
      .o_fill_closed_trk  (fill_closed_trk),
      .o_wb_ready_valid   (wb_ready_valid),
      .o_wb_ready_idx     (wb_ready_idx),
      .o_fwd_done_valid   (fwd_done_valid),
      .o_fwd_done_idx     (fwd_done_idx),
      .i_ls_rd_valid      (ls_rd_valid),
      .i_ls_rd_idx        (ls_rd_idx),
      .i_ls_rd_beat       (ls_rd_beat),
      .o_ls_rdata         (ls_rdata),
      .o_ls_rstrb         (ls_rstrb),
      .i_inj_single       (inj_single),
      .i_inj_double       (inj_double),
      .o_inj_done         (inj_done),
      .o_ecc_corr         (ecc_corr),
      .o_ecc_uncorr       (ecc_uncorr),
      .o_ecc_line         (ecc_line)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_below(int limit);
    return int'(rand32() % int'(limit));
  endfunction

  function automatic line_data_t rand_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) value[i*32+:32] = rand32();
    return value;
  endfunction

  function automatic line_be_t rand_be();
    line_be_t value;
    value = {rand32(), rand32()};
    if (value == '0) value[rand_below(LINE_BYTES)] = 1'b1;
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old_data, line_data_t new_data,
                                             line_be_t be);
    line_data_t value;
    for (int i = 0; i < LINE_BYTES; i++)
    value[i*8+:8] = be[i] ? new_data[i*8+:8] : old_data[i*8+:8];
    return value;
  endfunction

  // SCOREBOARD STATE
  int errors;
  int checks;
  int cycle;
  int seen_status[3];
  int seen_fills;
  int seen_store_lines;
  int seen_forwards;
  int seen_ecc;
  int seen_w_beats;
  int seen_releases;
  int seen_fill_beat1;
  int seen_fill_held;
  int seen_accept_pop_last;  // fill accepted as its bank pops its last queued command
  int seen_accept_pop_behind;  // fill accepted as its bank pops, with more commands queued
  int seen_older_one_pop;  // one command ahead of a fill write, popped
  int seen_ready_consecutive;  // fill writes of one bank ready in consecutive cycles
  int seen_write_after_accept;  // fill write granted in the cycle after its accept
  int seen_write_after_pop;  // fill write granted in the cycle after the last command ahead left
  int seen_reset_pending;  // reset with a fill bank write still due
  int seen_reset_ready;  // reset in the cycle a fill write becomes ready
  int seen_close_exact;  // fill closes checked against their earliest cycle

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Rows of the data banks, by set * WAYS + way.
  line_data_t row_data[ROWS];  // what a read returns
  bit row_valid[ROWS];
  bit row_dirty[ROWS];
  bit row_lock[ROWS];  // miss allocated, fill not closed
  int row_err[ROWS];  // word 0: 0 clean, 1 single, 2 double
  logic [LINE_W-1:0] row_line[ROWS];

  // Where a line lives.
  int line_row[logic [LINE_W-1:0]];
  int line_trk[logic [LINE_W-1:0]];
  int line_wb[logic [LINE_W-1:0]];
  line_data_t memory[logic [LINE_W-1:0]];

  function automatic line_data_t memory_read(logic [LINE_W-1:0] line);
    line_data_t value;
    if (memory.exists(line)) return memory[line];
    for (int i = 0; i < LINE_BITS / 64; i++) value[i*64+:64] = {line[31:0] ^ 32'h5a5a0000, 32'(i)};
    return value;
  endfunction

  // Responses owed, by {src, tag}.
  bit exp_valid[KEYS];
  line_data_t exp_data[KEYS];
  status_e exp_status[KEYS];
  int next_key;
  int owed;

  function automatic int new_key();
    for (int tries = 0; tries < KEYS; tries++) begin
      next_key = (next_key + 1) % KEYS;
      if (!exp_valid[next_key]) return next_key;
    end
    $fatal(1, "no free response key");
    return 0;
  endfunction

  function automatic void expect_rsp(int key, line_data_t data, status_e status);
    exp_valid[key]  = 1'b1;
    exp_data[key]   = data;
    exp_status[key] = status;
    owed++;
  endfunction

  // Ingress data slots: class WB is index 0, ST index 1.
  line_data_t slot_data[2][SLOTS];
  line_be_t slot_be[2][SLOTS];
  bit slot_busy[2][SLOTS];
  int slots_owed;

  // The slot line comes in the cycle after its read. In every other cycle the port carries
  // random data, so a line taken in the wrong cycle shows up as a data mismatch.
  bit slot_read_last;
  int slot_read_cls;
  int slot_read_slot;
  int seen_slot_reads;

  // Trackers and the AXI read side.
  typedef struct {
    bit open;
    bit sent;  // fill command sent
    logic [LINE_W-1:0] line;
    int set;
    int way;
    bit has_way;
    bit err;
    int readers;
    int reader_key[MAX_READERS];
    line_data_t data;
    int due;
    int beats;
    int accepted;  // cycle of the fill command handshake
    int ahead;  // commands in the bank queue at the accept
    int popped;  // of those, the ones that have left
    int clear;  // cycle in which the last of them left, -1 until then
  } tracker_t;
  tracker_t trk[TRACKERS];
  int id_open[FILL_BUFS];  // tracker with beat 0 sent, -1 if none
  bit id_draining[FILL_BUFS];
  int fill_q[$];
  bit first_beats_first;
  int axi_latency_min;
  int axi_latency_max;

  // Write-back entries.
  typedef enum {
    WB_FREE,
    WB_WAIT,
    WB_READY,
    WB_WRITTEN
  } wb_state_e;
  typedef struct {
    wb_state_e state;
    wb_kind_e kind;
    logic [LINE_W-1:0] line;
    line_data_t data;
    line_be_t be;
    bit poison;
    int fwd;
    int b_due;
  } wb_entry_t;
  wb_entry_t wb[WB_ENTRIES];
  int w_entry;  // entry being read on W, -1 if none
  int w_beat;
  int w_pipe_entry[2];
  int w_pipe_beat[2];
  bit w_pipe_again[2];  // a repeated read that leaves the entry's state alone
  bit w_stream;  // W reads in every cycle, repeating ready entries when it has nothing new
  bit w_hold;  // W starts no new entry
  bit w_stream_beat;

  // ECC events expected in bank order.
  typedef struct {
    logic [LINE_W-1:0] line;
    bit uncorr;
  } ecc_event_t;
  ecc_event_t ecc_q[DATA_BANKS][$];

  // Commits decided this cycle and those still in the modelled tag pipeline.
  int bank_pushes_last[DATA_BANKS];
  commit_t pipe_q[$];
  int pipe_bank_q[$];
  int pipe_due_q[$];
  bit use_pipe;

  // Bank pops, recovered from the registered free count and the commands pushed.
  int free_prev[DATA_BANKS];
  int pushes_prev[DATA_BANKS];
  bit pops_known;
  bit close_exact;  // every fill close must come in its earliest cycle

  // Stimulus controls.
  bit random_on;
  int backpressure;  // percent of cycles with the response port stalled
  bit stall_long;  // response port ready in two cycles of every ten
  bit err_rsp_on;
  int lines_out;
  int inj_kind;  // 0 none, 1 single, 2 double

  // HELPERS
  function automatic int set_of(int key);
    return key / WAYS;
  endfunction

  function automatic int bank_of_key(int key);
    return set_of(key) % DATA_BANKS;
  endfunction

  function automatic logic [LINE_W-1:0] make_line(int tag, int set);
    return (LINE_W'(tag) << SET_BITS) | LINE_W'(set);
  endfunction

  function automatic bit line_busy(logic [LINE_W-1:0] line);
    return line_row.exists(line) || line_trk.exists(line) || line_wb.exists(line);
  endfunction

  function automatic int bank_room(int bank);
    return int'(bank_q_free[bank]) - bank_pushes_last[bank];
  endfunction

  function automatic int free_slot(output int cls);
    int start;
    start = rand_below(2 * SLOTS);
    for (int i = 0; i < 2 * SLOTS; i++) begin
      int index;
      index = (start + i) % (2 * SLOTS);
      if (!slot_busy[index/SLOTS][index%SLOTS]) begin
        cls = index / SLOTS;
        return index % SLOTS;
      end
    end
    cls = 0;
    return -1;
  endfunction

  function automatic int free_wb();
    int start;
    start = rand_below(WB_ENTRIES);
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (wb[(start+i)%WB_ENTRIES].state == WB_FREE) return (start + i) % WB_ENTRIES;
    end
    return -1;
  endfunction

  function automatic int free_trk();
    int start;
    start = rand_below(TRACKERS);
    for (int i = 0; i < TRACKERS; i++) begin
      if (!trk[(start+i)%TRACKERS].open) return (start + i) % TRACKERS;
    end
    return -1;
  endfunction

  function automatic void note_ecc(int key, logic [LINE_W-1:0] line);
    ecc_event_t event_entry;
    if (row_err[key] == 0) return;
    event_entry.line   = line;
    event_entry.uncorr = (row_err[key] == 2);
    ecc_q[bank_of_key(key)].push_back(event_entry);
  endfunction

  function automatic commit_t base_commit(int key);
    commit_t c;
    c = '0;
    c.valid = 1'b1;
    c.set = SET_IDX_W'(set_of(key));
    c.way = WAY_IDX_W'(key % WAYS);
    return c;
  endfunction

  // Commits go out now, or through the modelled pipeline in the rate test.
  commit_t commit_nxt;
  bit commit_taken;

  function automatic void send(commit_t c, int bank, int pushes);
    commit_nxt   = c;
    commit_taken = 1'b1;
    bank_pushes_last[bank] += pushes;
  endfunction

  function automatic int take_slot(output int cls, input line_data_t data, input line_be_t be);
    int s;
    s = free_slot(cls);
    if (s < 0) return -1;
    slot_busy[cls][s] = 1'b1;
    slot_data[cls][s] = data;
    slot_be[cls][s]   = be;
    slots_owed++;
    return s;
  endfunction

  // OPERATIONS
  function automatic bit op_read(int key);
    commit_t c;
    int k;
    if (commit_taken || !row_valid[key] || row_lock[key] || bank_room(bank_of_key(key)) < 1)
      return 0;
    k = new_key();
    c = base_commit(key);
    c.hit = 1'b1;
    c.bank_rd_rsp = 1'b1;
    c.op.line = row_line[key];
    c.op.src = k[RTAG_W+:SRC_W];
    c.op.rtag = k[RTAG_W-1:0];
    expect_rsp(k, row_data[key], row_err[key] == 2 ? STATUS_POISON : STATUS_OK);
    note_ecc(key, row_line[key]);
    send(c, bank_of_key(key), 1);
    return 1;
  endfunction

  function automatic bit op_write(int key, bit full, line_data_t data, line_be_t be);
    commit_t c;
    int cls;
    int s;
    if (commit_taken || !row_valid[key] || row_lock[key] || bank_room(bank_of_key(key)) < 1)
      return 0;
    s = take_slot(cls, data, be);
    if (s < 0) return 0;
    c = base_commit(key);
    c.hit = 1'b1;
    c.op.cls = cls ? CLS_ST : CLS_WB;
    c.op.slot = SLOT_W'(s);
    c.op.line = row_line[key];
    if (full) begin
      c.bank_wr_full = 1'b1;
      row_data[key]  = data;
      row_err[key]   = inj_kind;
      if (inj_kind == 2) row_data[key][1:0] ^= 2'b11;
    end else begin
      c.bank_wr_part = 1'b1;
      note_ecc(key, row_line[key]);
      row_data[key] = merge_bytes(row_data[key], data, be);
      if (row_err[key] == 1 || (row_err[key] == 2 && (&be[7:0]))) row_err[key] = 0;
    end
    row_dirty[key] = 1'b1;
    send(c, bank_of_key(key), 1);
    return 1;
  endfunction

  // A miss that takes way (set, way) for line, evicting the old line first when it is dirty.
  function automatic bit op_miss(int key, logic [LINE_W-1:0] line, bit is_write, bit has_way,
                                 bit err, int latency);
    commit_t c;
    int t;
    int e;
    int k;
    int cls;
    int s;
    bit victim;
    line_data_t data;
    if (commit_taken || line_busy(line)) return 0;
    if (has_way && (row_lock[key] || bank_room(bank_of_key(key)) < 2)) return 0;
    victim = has_way && row_valid[key] && row_dirty[key];
    e = victim ? free_wb() : 0;
    if (e < 0) return 0;
    t = is_write ? 0 : free_trk();
    if (t < 0) return 0;
    s = is_write ? free_slot(cls) : 0;
    if (s < 0) return 0;
    c = base_commit(key);
    if (!has_way) c.set = SET_IDX_W'(line % SETS);
    c.op.line = line;
    if (victim) begin
      c.bank_rd_wb = 1'b1;
      c.wb_alloc = 1'b1;
      c.wb = WB_IDX_W'(e);
      c.wb_kind = WB_VICTIM;
      c.wb_line = row_line[key];
      note_ecc(key, row_line[key]);
      wb[e].state = WB_WAIT;
      wb[e].kind = WB_VICTIM;
      wb[e].line = row_line[key];
      wb[e].data = row_data[key];
      wb[e].be = '1;
      wb[e].poison = (row_err[key] == 2);
      wb[e].fwd = 0;
      line_wb[row_line[key]] = e;
    end
    if (has_way && row_valid[key]) begin
      line_row.delete(row_line[key]);
      row_valid[key] = 1'b0;
    end
    if (is_write) begin
      data = rand_line();
      s = take_slot(cls, data, '1);
      c.op.cls = cls ? CLS_ST : CLS_WB;
      c.op.slot = SLOT_W'(s);
      c.bank_wr_full = 1'b1;
      row_valid[key] = 1'b1;
      row_dirty[key] = 1'b1;
      row_err[key] = 0;
      row_data[key] = data;
      row_line[key] = line;
      line_row[line] = key;
      send(c, bank_of_key(key), victim ? 2 : 1);
      return 1;
    end
    k = new_key();
    c.trk_alloc = 1'b1;
    c.trk = TRK_IDX_W'(t);
    c.trk_has_way = has_way;
    c.op.src = k[RTAG_W+:SRC_W];
    c.op.rtag = k[RTAG_W-1:0];
    trk[t].open = 1'b1;
    trk[t].sent = 1'b0;
    trk[t].line = line;
    trk[t].set = int'(line % SETS);
    trk[t].way = key % WAYS;
    trk[t].has_way = has_way;
    trk[t].err = err;
    trk[t].readers = 1;
    trk[t].reader_key[0] = k;
    trk[t].data = memory_read(line);
    trk[t].due = cycle + latency;
    trk[t].beats = 0;
    line_trk[line] = t;
    if (has_way) row_lock[key] = 1'b1;
    expect_rsp(k, err ? '0 : trk[t].data, err ? STATUS_ERR : STATUS_OK);
    send(c, bank_of_key(key), victim ? 1 : 0);
    return 1;
  endfunction

  function automatic bit op_merge(int t);
    commit_t c;
    int k;
    if (commit_taken || !trk[t].open || trk[t].sent || trk[t].beats != 0 ||
        trk[t].readers == MAX_READERS)
      return 0;
    k = new_key();
    c = '0;
    c.valid = 1'b1;
    c.set = SET_IDX_W'(trk[t].set);
    c.trk_merge = 1'b1;
    c.trk = TRK_IDX_W'(t);
    c.op.line = trk[t].line;
    c.op.src = k[RTAG_W+:SRC_W];
    c.op.rtag = k[RTAG_W-1:0];
    trk[t].reader_key[trk[t].readers] = k;
    trk[t].readers++;
    expect_rsp(k, trk[t].err ? '0 : trk[t].data, trk[t].err ? STATUS_ERR : STATUS_OK);
    send(c, trk[t].set % DATA_BANKS, 0);
    return 1;
  endfunction

  // Write-through (full) or write-around (partial) into a write-back entry.
  function automatic bit op_store(logic [LINE_W-1:0] line, bit full);
    commit_t c;
    int e;
    int cls;
    int s;
    line_data_t data;
    line_be_t be;
    if (commit_taken || line_busy(line)) return 0;
    e = free_wb();
    if (e < 0) return 0;
    data = rand_line();
    be = full ? '1 : rand_be();
    s = take_slot(cls, data, be);
    if (s < 0) return 0;
    c = '0;
    c.valid = 1'b1;
    c.set = SET_IDX_W'(line % SETS);
    c.op.line = line;
    c.op.cls = cls ? CLS_ST : CLS_WB;
    c.op.slot = SLOT_W'(s);
    c.wb_alloc = 1'b1;
    c.wb = WB_IDX_W'(e);
    c.wb_kind = full ? WB_THROUGH : WB_AROUND;
    c.wb_line = line;
    c.store_from_slot = 1'b1;
    wb[e].state = WB_WAIT;
    wb[e].kind = c.wb_kind;
    wb[e].line = line;
    wb[e].data = data;
    wb[e].be = be;
    wb[e].poison = 1'b0;
    wb[e].fwd = 0;
    line_wb[line] = e;
    send(c, 0, 0);
    return 1;
  endfunction

  function automatic bit op_forward(int e);
    commit_t c;
    int k;
    int set;
    if (commit_taken || wb[e].state == WB_FREE || wb[e].b_due >= 0 || wb[e].kind == WB_AROUND)
      return 0;
    set = int'(wb[e].line % SETS);
    if (bank_room(set % DATA_BANKS) < 1) return 0;
    k = new_key();
    c = '0;
    c.valid = 1'b1;
    c.set = SET_IDX_W'(set);
    c.op.line = wb[e].line;
    c.op.src = k[RTAG_W+:SRC_W];
    c.op.rtag = k[RTAG_W-1:0];
    c.wb_fwd = 1'b1;
    c.wb_ref = WB_IDX_W'(e);
    wb[e].fwd++;
    expect_rsp(k, wb[e].data, wb[e].poison ? STATUS_POISON : STATUS_OK);
    send(c, set % DATA_BANKS, 1);
    return 1;
  endfunction

  // RANDOM STIMULUS
  function automatic void random_commit();
    int pick;
    int key;
    int set;
    logic [LINE_W-1:0] line;
    set  = rand_below(USED_SETS);
    key  = set * WAYS + rand_below(WAYS);
    line = make_line(rand_below(TAGS), set);
    pick = rand_below(100);
    if (pick < 25) void'(op_read(key));
    else if (pick < 37) void'(op_write(key, 1'b1, rand_line(), '1));
    else if (pick < 47) void'(op_write(key, 1'b0, rand_line(), rand_be()));
    else if (pick < 62)
      void'(op_miss(
          key,
          line,
          1'b0,
          rand_below(
              5
          ) != 0,
          rand_below(
              20
          ) == 0,
          axi_latency_min + rand_below(
              axi_latency_max - axi_latency_min + 1)
      ));
    else if (pick < 68) void'(op_miss(key, line, 1'b1, 1'b1, 1'b0, 0));
    else if (pick < 76) void'(op_merge(rand_below(TRACKERS)));
    else if (pick < 84) void'(op_store(line, rand_below(2) == 0));
    else if (pick < 92) void'(op_forward(rand_below(WB_ENTRIES)));
  endfunction

  // Victims, write-through and write-around copies and forwards only, to crowd the line store.
  bit store_mix;

  function automatic void store_commit();
    int pick;
    int key;
    int set;
    logic [LINE_W-1:0] line;
    set  = rand_below(USED_SETS);
    key  = set * WAYS + rand_below(WAYS);
    line = make_line(rand_below(TAGS), set);
    pick = rand_below(100);
    if (pick < 25) void'(op_write(key, 1'b1, rand_line(), '1));
    else if (pick < 50) void'(op_miss(key, line, 1'b0, 1'b1, 1'b0, 20 + rand_below(40)));
    else if (pick < 65) void'(op_store(line, rand_below(2) == 0));
    else void'(op_forward(rand_below(WB_ENTRIES)));
  endfunction

  // Random hits over every bank, issued the way ingress does it: a bank needs two free slots
  // counting two for each operation still in the pipeline.
  function automatic void rate_commit();
    int bank;
    int inflight[DATA_BANKS];
    int key;
    commit_t c;
    int k;
    foreach (inflight[b]) inflight[b] = 0;
    foreach (pipe_bank_q[i]) inflight[pipe_bank_q[i]]++;
    bank = rand_below(DATA_BANKS);
    if (bank_room(bank) - 2 * inflight[bank] < 2) return;
    key = (rand_below(USED_SETS / DATA_BANKS) * DATA_BANKS + bank) * WAYS + rand_below(WAYS);
    if (!row_valid[key] || row_lock[key]) return;
    k = new_key();
    c = base_commit(key);
    c.hit = 1'b1;
    c.bank_rd_rsp = 1'b1;
    c.op.line = row_line[key];
    c.op.src = k[RTAG_W+:SRC_W];
    c.op.rtag = k[RTAG_W-1:0];
    expect_rsp(k, row_data[key], row_err[key] == 2 ? STATUS_POISON : STATUS_OK);
    pipe_q.push_back(c);
    pipe_bank_q.push_back(bank);
    pipe_due_q.push_back(cycle + PIPE_DELAY);
  endfunction

  // CYCLE MODEL
  // Everything below samples at the clock edge and drives with nonblocking assignments, so the
  // DUT sees each input for one whole cycle.
  int rsp_key;
  bit rsp_mid;
  int closes_owed;

  int reset_cycles;

  // A reset armed by a test is taken at the first edge with a fill bank write still due, and held
  // for one edge only.
  bit reset_armed;

  always @(posedge clk) begin
    cycle++;
    drive_slot_data();
    if (reset_armed && rst_n && (|(u_dut.u_fill.cmd_valid_r & u_dut.u_fill.wr_pend_r))) begin
      reset_armed  = 1'b0;
      reset_cycles = 2;
    end
    if (reset_cycles > 0) begin
      hold_reset();
    end else begin
      model_cycle();
    end
  end

  // The slice leaves reset with an error response presented in its first cycle.
  task automatic hold_reset();
    int k;
    reset_cycles--;
    rst_n <= 1'b0;
    commit <= '0;
    r_valid <= 1'b0;
    fill_valid <= 1'b0;
    err_rsp_valid <= 1'b0;
    ls_rd_valid <= 1'b0;
    inj_single <= 1'b0;
    inj_double <= 1'b0;
    if (reset_cycles == 0) begin
      clear_model();
      rst_n <= 1'b1;
      k = new_key();
      expect_rsp(k, '0, STATUS_ERR);
      err_rsp_valid <= 1'b1;
      err_rsp_src   <= k[RTAG_W+:SRC_W];
      err_rsp_tag   <= k[RTAG_W-1:0];
    end
  endtask

  task automatic model_cycle();
    commit_taken = 1'b0;
    commit_nxt   = '0;
    foreach (bank_pushes_last[b]) bank_pushes_last[b] = 0;
    if (commit.valid && !commit.ret) begin
      if (commit.bank_rd_wb) bank_pushes_last[commit.set%DATA_BANKS]++;
      if (commit.bank_rd_rsp || commit.bank_wr_full || commit.bank_wr_part || commit.wb_fwd)
        bank_pushes_last[commit.set%DATA_BANKS]++;
    end

    if (rst_n) begin
      track_pops();
      check_responses();
      check_slots();
      check_fills();
      check_store();
      check_ecc();
      drive_axi();
      drive_w();
    end

    if (rst_n && pipe_q.size() != 0 && pipe_due_q[0] <= cycle) begin
      commit_nxt = pipe_q.pop_front();
      void'(pipe_bank_q.pop_front());
      void'(pipe_due_q.pop_front());
      commit_taken = 1'b1;
    end

    if (rst_n && use_pipe) begin
      rate_commit();
    end else if (rst_n && random_on) begin
      if (store_mix) store_commit();
      else random_commit();
    end else if (rst_n) begin
      run_directed();
    end

    commit <= commit_nxt;
    rsp_ready <= stall_long ? (cycle % 10 >= 8) : (rand_below(100) >= backpressure);
    if (!err_rsp_valid || err_rsp_ready) begin
      if (rst_n && err_rsp_on && rand_below(40) == 0) begin
        int k;
        k = new_key();
        expect_rsp(k, '0, STATUS_ERR);
        err_rsp_valid <= 1'b1;
        err_rsp_src   <= k[RTAG_W+:SRC_W];
        err_rsp_tag   <= k[RTAG_W-1:0];
      end else begin
        err_rsp_valid <= 1'b0;
      end
    end
    if (inj_done) begin
      inj_single <= 1'b0;
      inj_double <= 1'b0;
    end
  endtask

  // RESPONSE CHECK
  function automatic void check_responses();
    int key;
    if (!(rsp_valid && rsp_ready)) return;
    key = int'({rsp_src, rsp_tag});
    if (!rsp_mid) begin
      if (rsp_last) fail("response starts with its second beat");
      if (!exp_valid[key]) begin
        fail($sformatf("response to key %0d that is not owed", key));
        return;
      end
      if (rsp_status != exp_status[key])
        fail($sformatf("key %0d status %0d, expected %0d", key, rsp_status, exp_status[key]));
      if (rsp_data != exp_data[key][0+:BEAT_W]) fail($sformatf("key %0d beat 0 data", key));
      rsp_key = key;
      rsp_mid = 1'b1;
    end else begin
      if (!rsp_last) fail("second beat without last");
      if (key != rsp_key) fail($sformatf("beat 1 of key %0d inside key %0d", key, rsp_key));
      if (rsp_data != exp_data[rsp_key][BEAT_W+:BEAT_W])
        fail($sformatf("key %0d beat 1 data", rsp_key));
      exp_valid[rsp_key] = 1'b0;
      seen_status[exp_status[rsp_key]]++;
      owed--;
      rsp_mid = 1'b0;
      lines_out++;
      checks++;
    end
  endfunction

  // SLOT READ PORT
  function automatic void drive_slot_data();
    int c;
    int s;
    slot_read_last = 1'b0;
    if (rst_n && slot_rd_valid) begin
      c = (slot_rd_cls == CLS_ST) ? 1 : 0;
      s = int'(slot_rd_slot);
      if (slot_rd_cls != CLS_WB && slot_rd_cls != CLS_ST || s >= SLOTS || !slot_busy[c][s]) begin
        fail($sformatf("read of slot %0d/%0d that holds no write", slot_rd_cls, s));
      end else begin
        slot_rd_data <= slot_data[c][s];
        slot_rd_be   <= slot_be[c][s];
        slot_read_last = 1'b1;
        slot_read_cls  = c;
        slot_read_slot = s;
        seen_slot_reads++;
        return;
      end
    end
    slot_rd_data <= rand_line();
    slot_rd_be   <= rand_be();
  endfunction

  // SLOT RELEASE CHECK
  // A released slot gets fresh data at once, so data taken after its release shows up as a data
  // mismatch. The release comes in the cycle the line is taken, one cycle after the read.
  bit slot_read_prev;
  int slot_read_prev_cls;
  int slot_read_prev_slot;

  function automatic void check_slots();
    int c;
    int s;
    bit read_prev;
    int read_cls;
    int read_slot;
    read_prev = slot_read_prev;
    read_cls = slot_read_prev_cls;
    read_slot = slot_read_prev_slot;
    slot_read_prev = slot_read_last;
    slot_read_prev_cls = slot_read_cls;
    slot_read_prev_slot = slot_read_slot;
    if (!slot_release) begin
      if (read_prev) fail("slot read without a release in the next cycle");
      return;
    end
    c = (slot_release_cls == CLS_ST) ? 1 : 0;
    s = int'(slot_release_slot);
    if (!read_prev || c != read_cls || s != read_slot)
      fail($sformatf("release of slot %0d/%0d not read in the cycle before", slot_release_cls, s));
    if (slot_release_cls != CLS_WB && slot_release_cls != CLS_ST || s >= SLOTS || !slot_busy[c][s])
    begin
      fail($sformatf("release of slot %0d/%0d that holds no write", slot_release_cls, s));
      return;
    end
    slot_busy[c][s] = 1'b0;
    slot_data[c][s] = rand_line();
    slot_be[c][s]   = rand_be();
    slots_owed--;
    seen_releases++;
    checks++;
  endfunction

  // FILL CLOSE CHECK
  function automatic void check_fills();
    int t;
    int key;
    if (!fill_closed_valid) return;
    t = int'(fill_closed_trk);
    if (!trk[t].open || !trk[t].sent) begin
      fail($sformatf("close of tracker %0d without a fill", t));
      return;
    end
    check_close_time(t);
    if (trk[t].has_way) begin
      key = trk[t].set * WAYS + trk[t].way;
      row_lock[key] = 1'b0;
      if (!trk[t].err) begin
        row_valid[key] = 1'b1;
        row_dirty[key] = 1'b0;
        row_err[key] = 0;
        row_data[key] = trk[t].data;
        row_line[key] = trk[t].line;
        line_row[trk[t].line] = key;
      end
    end
    line_trk.delete(trk[t].line);
    trk[t].open = 1'b0;
    closes_owed--;
    seen_fills++;
    checks++;
  endfunction

  // FILL CLOSE TIME
  // A fill write is ready in the cycle after its command is accepted and every command that was
  // queued in its bank at the accept has left. It is granted no earlier, and its close follows
  // the grant by one cycle. A close without a bank write follows the accept by one cycle.
  function automatic void note_pop(int bank, int pop_cycle);
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk[i].open && trk[i].sent && trk[i].has_way && !trk[i].err &&
          trk[i].set % DATA_BANKS == bank && trk[i].popped < trk[i].ahead &&
          pop_cycle >= trk[i].accepted) begin
        trk[i].popped++;
        if (trk[i].popped == trk[i].ahead) trk[i].clear = pop_cycle;
      end
    end
  endfunction

  function automatic void track_pops();
    int pops;
    for (int b = 0; b < DATA_BANKS; b++) begin
      if (pops_known) begin
        pops = int'(bank_q_free[b]) - free_prev[b] + pushes_prev[b];
        if (pops < 0 || pops > 1)
          fail($sformatf("bank %0d free count implies %0d pops in one cycle", b, pops));
        else if (pops == 1) note_pop(b, cycle - 1);
      end
      free_prev[b]   = int'(bank_q_free[b]);
      pushes_prev[b] = bank_pushes_last[b];
    end
    pops_known = 1'b1;
  endfunction

  function automatic void check_close_time(int t);
    int earliest;
    if (!trk[t].has_way || trk[t].err) begin
      if (cycle != trk[t].accepted + 1)
        fail($sformatf(
             "close of tracker %0d without a bank write %0d cycles after its accept",
             t,
             cycle - trk[t].accepted
             ));
      return;
    end
    if (trk[t].clear < 0) begin
      fail($sformatf(
           "close of tracker %0d with %0d of %0d bank commands ahead still queued",
           t,
           trk[t].ahead - trk[t].popped,
           trk[t].ahead
           ));
      return;
    end
    earliest = trk[t].clear + 2;
    if (cycle < earliest)
      fail($sformatf(
           "close of tracker %0d in cycle %0d, before its earliest cycle %0d", t, cycle, earliest));
    else if (close_exact) begin
      if (cycle != earliest)
        fail($sformatf(
             "close of tracker %0d in cycle %0d, expected in cycle %0d", t, cycle, earliest));
      seen_close_exact++;
    end
  endfunction

  // LINE STORE CHECK
  function automatic void check_store();
    int e;
    if (wb_ready_valid) begin
      e = int'(wb_ready_idx);
      if (e >= WB_ENTRIES || wb[e].state != WB_WAIT) fail($sformatf("wb_ready for entry %0d", e));
      else begin
        wb[e].state = WB_READY;
        seen_store_lines++;
      end
    end
    if (fwd_done_valid) begin
      e = int'(fwd_done_idx);
      if (e >= WB_ENTRIES || wb[e].fwd == 0) fail($sformatf("fwd_done for entry %0d", e));
      else begin
        wb[e].fwd--;
        seen_forwards++;
      end
    end

    // W data arrives one cycle after its read, seen here one edge later still.
    if (w_pipe_entry[1] >= 0) begin
      e = w_pipe_entry[1];
      if (ls_rdata != wb[e].data[w_pipe_beat[1]*BEAT_W+:BEAT_W])
        fail($sformatf("line store entry %0d beat %0d data", e, w_pipe_beat[1]));
      if (ls_rstrb != wb[e].be[w_pipe_beat[1]*BEAT_BYTES+:BEAT_BYTES])
        fail($sformatf("line store entry %0d beat %0d strobes", e, w_pipe_beat[1]));
      seen_w_beats++;
      checks++;
      if (w_pipe_beat[1] == 1 && !w_pipe_again[1]) begin
        memory[wb[e].line] = merge_bytes(memory_read(wb[e].line), wb[e].data, wb[e].be);
        wb[e].state = WB_WRITTEN;
        wb[e].b_due = cycle + rand_below(12);
      end
    end
    w_pipe_entry[1] = w_pipe_entry[0];
    w_pipe_beat[1]  = w_pipe_beat[0];
    w_pipe_again[1] = w_pipe_again[0];
    w_pipe_entry[0] = -1;
    w_pipe_again[0] = 1'b0;

    // B and free.
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (wb[i].state == WB_WRITTEN && wb[i].b_due <= cycle && wb[i].fwd == 0) begin
        line_wb.delete(wb[i].line);
        wb[i].state = WB_FREE;
        wb[i].b_due = -1;
      end
    end
  endfunction

  task automatic drive_w();
    if (w_entry < 0 && !w_hold && (w_stream || rand_below(3) == 0)) begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (wb[i].state == WB_READY) begin
          w_entry = i;
          w_beat  = 0;
          break;
        end
      end
    end
    ls_rd_valid <= 1'b0;
    if (w_entry >= 0 && (w_stream || rand_below(4) != 0)) begin
      ls_rd_valid <= 1'b1;
      ls_rd_idx   <= WB_IDX_W'(w_entry);
      ls_rd_beat  <= w_beat[0];
      w_pipe_entry[0] = w_entry;
      w_pipe_beat[0]  = w_beat;
      w_stream_beat   = !w_beat[0];
      if (w_beat == 1) begin
        wb[w_entry].state = WB_WRITTEN;
        wb[w_entry].b_due = 1 << 30;
        w_entry = -1;
      end else begin
        w_beat = 1;
      end
    end else if (w_stream) begin
      repeat_w_read();
    end
  endtask

  // Ready entries stay present until W has read them, so they can be read again at any time.
  int w_again_next;

  task automatic repeat_w_read();
    int e;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      e = (w_again_next + i) % WB_ENTRIES;
      if (wb[e].state == WB_READY) begin
        ls_rd_valid <= 1'b1;
        ls_rd_idx   <= WB_IDX_W'(e);
        ls_rd_beat  <= w_stream_beat;
        w_pipe_entry[0] = e;
        w_pipe_beat[0]  = int'(w_stream_beat);
        w_pipe_again[0] = 1'b1;
        if (w_stream_beat) w_again_next = e + 1;
        w_stream_beat = !w_stream_beat;
        return;
      end
    end
  endtask

  // ECC EVENT CHECK
  function automatic void check_ecc();
    ecc_event_t head;
    for (int b = 0; b < DATA_BANKS; b++) begin
      if (ecc_corr[b] || ecc_uncorr[b]) begin
        if (ecc_q[b].size() == 0) begin
          fail($sformatf("unexpected ECC event in bank %0d", b));
          continue;
        end
        head = ecc_q[b].pop_front();
        if (head.line != ecc_line[b] || head.uncorr != ecc_uncorr[b] || head.uncorr == ecc_corr[b])
          fail($sformatf(
               "bank %0d ECC event line %h uncorr %0b, expected line %h uncorr %0b",
               b,
               ecc_line[b],
               ecc_uncorr[b],
               head.line,
               head.uncorr
               ));
        seen_ecc++;
        checks++;
      end
    end
  endfunction

  // AXI READ DATA AND FILL COMMANDS
  task automatic drive_axi();
    int candidates[$];
    bit first_taken[FILL_BUFS];
    int t;
    int id;
    fill_cmd_t cmd;

    if (fill_valid && fill_ready) begin
      if (r_valid && r_beat && r_id == fill.buf_id) seen_fill_beat1++;
      t = fill_q.pop_front();
      trk[t].sent = 1'b1;
      trk[t].accepted = cycle;
      trk[t].ahead = BANK_Q_DEPTH - int'(bank_q_free[trk[t].set%DATA_BANKS]);
      trk[t].popped = 0;
      trk[t].clear = (trk[t].ahead == 0) ? cycle : -1;
      id_draining[t%FILL_BUFS] = 1'b1;
      closes_owed++;
    end
    for (int i = 0; i < FILL_BUFS; i++) begin
      if (id_draining[i] && !fill_buf_busy[i]) id_draining[i] = 1'b0;
    end

    // Second beats of open bursts, and first beats of due trackers whose ID is quiet. With
    // first_beats_first every waiting first beat goes ahead of every second beat.
    for (int i = 0; i < TRACKERS; i++) begin
      id = i % FILL_BUFS;
      if (trk[i].open && trk[i].beats == 0 && trk[i].due <= cycle && id_open[id] < 0 &&
          !id_draining[id] && !fill_buf_busy[id] && !id_pending(
              id
          ) && !first_taken[id]) begin
        candidates.push_back(i);
        first_taken[id] = 1'b1;
      end
    end
    if (!(first_beats_first && candidates.size() != 0)) begin
      for (int i = 0; i < FILL_BUFS; i++) begin
        if (id_open[i] >= 0) candidates.push_back(id_open[i]);
      end
    end

    r_valid <= 1'b0;
    if (candidates.size() != 0 && rand_below(5) != 0) begin
      t  = candidates[rand_below(candidates.size())];
      id = t % FILL_BUFS;
      r_valid <= 1'b1;
      r_id <= AXI_ID_W'(id);
      r_beat <= (trk[t].beats == 1);
      r_data <= trk[t].data[trk[t].beats*BEAT_W+:BEAT_W];
      trk[t].beats++;
      if (trk[t].beats == 1) begin
        id_open[id] = t;
      end else begin
        id_open[id] = -1;
        fill_q.push_back(t);
      end
    end

    if (fill_q.size() != 0) begin
      t = fill_q[0];
      cmd = '0;
      cmd.trk = TRK_IDX_W'(t);
      cmd.buf_id = AXI_ID_W'(t % FILL_BUFS);
      cmd.line = trk[t].line;
      cmd.set = SET_IDX_W'(trk[t].set);
      cmd.way = WAY_IDX_W'(trk[t].way);
      cmd.has_way = trk[t].has_way;
      cmd.readers = RDR_CNT_W'(trk[t].readers);
      for (int r = 0; r < trk[t].readers; r++) begin
        cmd.reader[r].src  = trk[t].reader_key[r][RTAG_W+:SRC_W];
        cmd.reader[r].rtag = trk[t].reader_key[r][RTAG_W-1:0];
      end
      cmd.err = trk[t].err;
      fill_valid <= 1'b1;
      fill <= cmd;
    end else begin
      fill_valid <= 1'b0;
    end
  endtask

  // An ID with a burst whose fill command has not gone yet.
  function automatic bit id_pending(int id);
    foreach (fill_q[i]) if (fill_q[i] % FILL_BUFS == id) return 1;
    return 0;
  endfunction

  // DIRECTED SEQUENCES
  typedef enum {
    D_IDLE,
    D_READ,
    D_WRITE_FULL,
    D_WRITE_PART,
    D_MISS,
    D_WRITE_MISS,
    D_FORWARD,
    D_MERGE,
    D_INJECT
  } step_e;
  typedef struct {
    step_e kind;
    int key;
    logic [LINE_W-1:0] line;
    line_data_t data;
    line_be_t be;
    int value;
  } step_t;
  step_t steps[$];

  task automatic run_directed();
    step_t step;
    bit done;
    if (steps.size() == 0) return;
    step = steps[0];
    case (step.kind)
      D_READ: done = op_read(step.key);
      D_WRITE_FULL: done = op_write(step.key, 1'b1, step.data, '1);
      D_WRITE_PART: done = op_write(step.key, 1'b0, step.data, step.be);
      D_MISS: done = op_miss(step.key, step.line, 1'b0, 1'b1, 1'b0, step.value);
      D_WRITE_MISS: begin
        done = 1'b0;
        for (int tag = 0; tag < 2 * TAGS && !done; tag++) begin
          if (!line_busy(make_line(tag, set_of(step.key)))) begin
            done = op_miss(step.key, make_line(tag, set_of(step.key)), 1'b1, 1'b1, 1'b0, 0);
            break;
          end
        end
      end
      D_FORWARD: done = line_wb.exists(step.line) ? op_forward(line_wb[step.line]) : 1'b1;
      D_MERGE: done = line_trk.exists(step.line) ? op_merge(line_trk[step.line]) : 1'b1;
      D_INJECT: begin
        inj_kind = step.value;
        inj_single <= (step.value == 1);
        inj_double <= (step.value == 2);
        done = 1'b1;
      end
      default: done = 1'b1;
    endcase
    if (done) void'(steps.pop_front());
  endtask

  task automatic add_step(step_e kind, int key, logic [LINE_W-1:0] line, line_data_t data,
                          line_be_t be, int value);
    step_t step;
    step.kind = kind;
    step.key = key;
    step.line = line;
    step.data = data;
    step.be = be;
    step.value = value;
    steps.push_back(step);
  endtask

  task automatic wait_quiet(int limit);
    int start;
    start = cycle;
    while (steps.size() != 0 || owed != 0 || slots_owed != 0 || closes_owed != 0 ||
           fill_q.size() != 0 || line_trk.size() != 0 || line_wb.size() != 0 ||
           pipe_q.size() != 0 || any_ecc_owed()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "no quiet point after %0d cycles: %0d steps, %0d responses, %0d slots, %0d trackers, %0d entries",
             limit,
             steps.size(),
             owed,
             slots_owed,
             line_trk.size(),
             line_wb.size()
             ));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic bit any_ecc_owed();
    foreach (ecc_q[b]) if (ecc_q[b].size() != 0) return 1;
    return 0;
  endfunction

  // Fill every way of the used sets with a known line through write misses.
  task automatic fill_rows();
    for (int set = 0; set < USED_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (!row_valid[set*WAYS+way]) add_step(D_WRITE_MISS, set * WAYS + way, '0, '0, '0, 0);
      end
    end
    wait_quiet(20000);
  endtask

  // TESTS
  task automatic test_basic();
    int key;
    line_data_t data;
    $display("test: writes and reads on every bank");
    for (int i = 0; i < 64; i++) begin
      key  = rand_below(USED_SETS * WAYS);
      data = rand_line();
      if (rand_below(2) == 0) add_step(D_WRITE_FULL, key, '0, data, '1, 0);
      else add_step(D_WRITE_PART, key, '0, data, rand_be(), 0);
      add_step(D_READ, key, '0, '0, '0, 0);
    end
    wait_quiet(20000);
  endtask

  task automatic test_ecc();
    int key;
    logic [LINE_W-1:0] victim_line;
    line_be_t be;
    $display("test: ECC single, double and poison after merge");
    key = 3 * WAYS + 1;

    // Single error, corrected on read and removed by a merge.
    add_step(D_INJECT, 0, '0, '0, '0, 1);
    add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    wait_quiet(2000);
    inj_kind = 0;
    add_step(D_READ, key, '0, '0, '0, 0);
    be = '0;
    be[20] = 1'b1;
    add_step(D_WRITE_PART, key, '0, rand_line(), be, 0);
    add_step(D_READ, key, '0, '0, '0, 0);
    wait_quiet(2000);

    // Double error, then a partial write to another word: still POISON, and the eviction copies
    // the line as read.
    add_step(D_INJECT, 0, '0, '0, '0, 2);
    add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    wait_quiet(2000);
    inj_kind = 0;
    add_step(D_READ, key, '0, '0, '0, 0);
    be = '0;
    be[40] = 1'b1;
    be[63] = 1'b1;
    add_step(D_WRITE_PART, key, '0, rand_line(), be, 0);
    add_step(D_READ, key, '0, '0, '0, 0);
    be = '0;
    be[1] = 1'b1;
    add_step(D_WRITE_PART, key, '0, rand_line(), be, 0);
    add_step(D_READ, key, '0, '0, '0, 0);
    wait_quiet(2000);
    if (row_err[key] != 2) fail("double error lost by a merge in the model");
    victim_line = row_line[key];
    add_step(D_MISS, key, make_line(TAGS + 1, 3), '0, '0, 30);
    add_step(D_FORWARD, 0, victim_line, '0, '0, 0);
    wait_quiet(4000);

    // A merge that covers the whole bad word clears the error.
    add_step(D_INJECT, 0, '0, '0, '0, 2);
    add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    wait_quiet(2000);
    inj_kind = 0;
    be = '0;
    be[7:0] = '1;
    add_step(D_WRITE_PART, key, '0, rand_line(), be, 0);
    add_step(D_READ, key, '0, '0, '0, 0);
    wait_quiet(2000);
  endtask

  task automatic test_victim_order();
    int key;
    int other_set;
    $display("test: victim read queued ahead of the fill write of its way");
    key = WAYS + 2;
    other_set = (USED_SETS > DATA_BANKS) ? 1 + DATA_BANKS : 1;
    add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    wait_quiet(2000);
    for (int i = 0; i < 5; i++) begin
      add_step(D_READ, ((i % 2) ? other_set : 1) * WAYS + (3 + i) % WAYS, '0, '0, '0, 0);
    end
    add_step(D_MISS, key, make_line(TAGS + 2, 1), '0, '0, 0);
    for (int i = 0; i < 4; i++) begin
      add_step(D_READ, ((i % 2) ? 1 : other_set) * WAYS + (9 + i) % WAYS, '0, '0, '0, 0);
    end
    wait_quiet(4000);
    add_step(D_READ, key, '0, '0, '0, 0);
    wait_quiet(2000);
  endtask

  // A fill reader whose line waits four cycles or more for the response port.
  int fill_wait_cycles;

  always @(posedge clk) begin
    if (!rst_n || !u_dut.fill_rd_valid || u_dut.fill_rd_take) begin
      fill_wait_cycles <= 0;
    end else begin
      fill_wait_cycles <= fill_wait_cycles + 1;
      if (fill_wait_cycles == 3) seen_fill_held++;
    end
  end

  task automatic test_fill_hold();
    int start_held;
    int key;
    logic [LINE_W-1:0] line;
    $display("test: fill readers held by a stalled response port");
    start_held = seen_fill_held;
    stall_long = 1'b1;
    for (int i = 0; i < 12; i++) begin
      key  = (i % USED_SETS) * WAYS + (i / USED_SETS + 5) % WAYS;
      line = make_line(TAGS + 4 + i, i % USED_SETS);
      add_step(D_MISS, key, line, '0, '0, 4 + 3 * i);
      if (i % 3 == 0) add_step(D_MERGE, 0, line, '0, '0, 0);
      add_step(D_READ, (i + 1) % USED_SETS * WAYS + 1, '0, '0, '0, 0);
    end
    wait_quiet(8000);
    stall_long = 1'b0;
    for (int i = 0; i < 12; i++) begin
      add_step(D_READ, (i % USED_SETS) * WAYS + (i / USED_SETS + 5) % WAYS, '0, '0, '0, 0);
    end
    wait_quiet(2000);
    if (seen_fill_held == start_held) fail("no fill reader was held by the response port");
  endtask

  task automatic test_fill_beat1();
    int start_beat1;
    int key;
    $display("test: fill command accepted in the cycle of its beat 1");
    start_beat1 = seen_fill_beat1;
    for (int i = 0; i < 4; i++) begin
      key = (2 * i % USED_SETS) * WAYS + (i + 7) % WAYS;
      add_step(D_MISS, key, make_line(TAGS + 20 + i, 2 * i % USED_SETS), '0, '0, 0);
      wait_quiet(2000);
      add_step(D_READ, key, '0, '0, '0, 0);
      wait_quiet(2000);
    end
    if (seen_fill_beat1 == start_beat1) fail("no fill command came with its beat 1");
  endtask

  task automatic test_random(int cycles, int stall, bit interleave);
    $display("test: random traffic, %0d cycles, %0d%% response stalls, first beats first %0b",
             cycles, stall, interleave);
    backpressure = stall;
    first_beats_first = interleave;
    err_rsp_on = 1'b1;
    random_on = 1'b1;
    repeat (cycles) @(posedge clk);
    random_on  = 1'b0;
    err_rsp_on = 1'b0;
    wait_quiet(50000);
    backpressure = 0;
    first_beats_first = 1'b0;
  endtask

  task automatic test_rate();
    int  start_lines;
    real rate;
    $display("test: response rate for random hits over four banks");
    backpressure = 0;
    use_pipe = 1'b1;
    repeat (RATE_WARMUP) @(posedge clk);
    start_lines = lines_out;
    repeat (RATE_CYCLES) @(posedge clk);
    rate = real'(lines_out - start_lines) / real'(RATE_CYCLES);
    use_pipe = 1'b0;
    wait_quiet(20000);
    $display("RATE %0.3f lines per cycle over %0d cycles (target 0.45)", rate, RATE_CYCLES);
    if (rate < 0.45) fail($sformatf("response rate %0.3f below 0.45", rate));
  endtask

  task automatic test_reset();
    $display("test: reset in mid-traffic, then an access in the first cycle after it");
    backpressure = 30;
    err_rsp_on = 1'b1;
    random_on = 1'b1;
    repeat (500) @(posedge clk);
    random_on  = 1'b0;
    err_rsp_on = 1'b0;
    do_reset();
    fill_rows();
    test_basic();
  endtask

  // FILL WRITE TESTS
  // The cases below are counted from the fill buffer state, so that a test that never reaches
  // its case fails. The data itself is checked by the model: fill readers, reads of the filled
  // ways, and the victim lines on W.
  int probe_cycle;
  int ready_rise_cycle[DATA_BANKS];
  int clear_cycle[FILL_BUFS];  // cycle in which nothing was left ahead of the fill write
  bit clear_by_pop[FILL_BUFS];
  logic [FILL_BUFS-1:0] ready_prev;
  bit rst_prev;

  always @(posedge clk) begin
    logic [FILL_BUFS-1:0] rise;
    int bank;
    probe_cycle++;
    if (!rst_n) begin
      if (rst_prev) begin
        if (|(u_dut.u_fill.cmd_valid_r & u_dut.u_fill.wr_pend_r)) seen_reset_pending++;
        if (|u_dut.u_fill.ready_nxt) seen_reset_ready++;
      end
      ready_prev <= '0;
      foreach (ready_rise_cycle[b]) ready_rise_cycle[b] = -10;
      foreach (clear_cycle[b]) clear_cycle[b] = -10;
    end else begin
      // Earliest bank writes, which the registered ready flags must allow
      for (int b = 0; b < FILL_BUFS; b++) begin
        if (u_dut.u_fill.o_wr_valid && u_dut.u_fill.wr_gnt[b] &&
            clear_cycle[b] == probe_cycle - 1) begin
          if (clear_by_pop[b]) seen_write_after_pop++;
          else seen_write_after_accept++;
        end
      end
      if (u_dut.u_fill.accept && !u_dut.u_fill.accept_close) begin
        bank = int'(u_dut.u_fill.accept_bank);
        if (u_dut.u_fill.i_bank_count[bank] == BANK_Q_CNT_W'(u_dut.u_fill.i_bank_pop[bank])) begin
          clear_cycle[u_dut.u_fill.i_fill.buf_id]  = probe_cycle;
          clear_by_pop[u_dut.u_fill.i_fill.buf_id] = u_dut.u_fill.i_bank_pop[bank];
        end
      end
      for (int b = 0; b < FILL_BUFS; b++) begin
        if (u_dut.u_fill.cmd_valid_r[b] && u_dut.u_fill.wr_pend_r[b] &&
            u_dut.u_fill.older_r[b] == 1 && u_dut.u_fill.i_bank_pop[u_dut.u_fill.bank_r[b]]) begin
          clear_cycle[b]  = probe_cycle;
          clear_by_pop[b] = 1'b1;
        end
      end

      if (u_dut.u_fill.accept && !u_dut.u_fill.accept_close &&
          u_dut.u_fill.i_bank_pop[u_dut.u_fill.accept_bank]) begin
        if (u_dut.u_fill.i_bank_count[u_dut.u_fill.accept_bank] == 1) seen_accept_pop_last++;
        else seen_accept_pop_behind++;
      end
      for (int b = 0; b < FILL_BUFS; b++) begin
        if (u_dut.u_fill.cmd_valid_r[b] && u_dut.u_fill.wr_pend_r[b] &&
            u_dut.u_fill.older_r[b] == 1 && u_dut.u_fill.i_bank_pop[u_dut.u_fill.bank_r[b]])
          seen_older_one_pop++;
      end
      rise = u_dut.u_fill.ready_r & ~ready_prev;
      for (int b = 0; b < FILL_BUFS; b++) begin
        if (rise[b]) begin
          bank = int'(u_dut.u_fill.bank_r[b]);
          if (ready_rise_cycle[bank] == probe_cycle - 1) seen_ready_consecutive++;
        end
      end
      for (int b = 0; b < FILL_BUFS; b++) begin
        if (rise[b]) ready_rise_cycle[u_dut.u_fill.bank_r[b]] = probe_cycle;
      end
      ready_prev <= u_dut.u_fill.ready_r;
    end
    rst_prev <= rst_n;
  end

  // A read miss in way 0 of a set, queued behind reads of its bank and, when the way is dirty,
  // behind its victim read. The fill comes after the given latency, and the way is read back.
  task automatic fill_behind_reads(int set, int reads, bit dirty, int latency, int tag);
    int key;
    key = set * WAYS;
    if (dirty) add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    for (int i = 0; i < reads; i++) add_step(D_READ, key + 1 + i % (WAYS - 1), '0, '0, '0, 0);
    add_step(D_MISS, key, make_line(tag, set), '0, '0, latency);
  endtask

  task automatic test_fill_pops();
    int start_last;
    int start_behind;
    int start_older;
    int start_after_accept;
    int start_after_pop;
    int start_exact;
    int tag;
    $display("test: fill commands and fill writes against pops of their bank");
    start_last = seen_accept_pop_last;
    start_behind = seen_accept_pop_behind;
    start_older = seen_older_one_pop;
    start_after_accept = seen_write_after_accept;
    start_after_pop = seen_write_after_pop;
    start_exact = seen_close_exact;
    tag = TAGS + 40;
    for (int reads = 0; reads < 7; reads++) begin
      for (int latency = 0; latency < 8; latency++) begin
        for (int dirty = 0; dirty < 2; dirty++) begin
          // The bank has nothing else to do, so every close must come in its earliest cycle.
          close_exact = 1'b1;
          fill_behind_reads((reads + latency) % DATA_BANKS, reads, dirty[0], latency, tag++);
          wait_quiet(4000);
          close_exact = 1'b0;
          add_step(D_READ, ((reads + latency) % DATA_BANKS) * WAYS, '0, '0, '0, 0);
          wait_quiet(2000);
        end
      end
    end
    $display(
        "  accepted with the last pop %0d, with a pop and more queued %0d, one ahead popped %0d",
        seen_accept_pop_last - start_last, seen_accept_pop_behind - start_behind,
        seen_older_one_pop - start_older);
    if (seen_accept_pop_last == start_last)
      fail("no fill accepted in the cycle its bank popped its last command");
    if (seen_accept_pop_behind == start_behind)
      fail("no fill accepted in the cycle its bank popped, with more commands queued");
    if (seen_older_one_pop == start_older)
      fail("no fill write with one command ahead when that command left");
    $display("  written in the cycle after the accept %0d, after the last command ahead left %0d",
             seen_write_after_accept - start_after_accept, seen_write_after_pop - start_after_pop);
    if (seen_write_after_accept == start_after_accept)
      fail("no fill write granted in the cycle after its accept");
    if (seen_write_after_pop == start_after_pop)
      fail("no fill write granted in the cycle after the last command ahead of it left");
    $display("  closes in their earliest cycle %0d", seen_close_exact - start_exact);
    if (seen_close_exact - start_exact != 7 * 8 * 2)
      fail($sformatf(
           "%0d fill closes checked against their earliest cycle, expected %0d",
           seen_close_exact - start_exact,
           7 * 8 * 2
           ));
  endtask

  // Two read misses to one bank, in two ways of one set at the small size and in two sets of the
  // bank at full size, with fills close together. Every second pair is followed by full and
  // partial writes to the bank, so that the bank head is often a write when a fill is ready.
  task automatic test_fill_pairs();
    int start_consecutive;
    int set;
    int other_set;
    int tag;
    $display("test: two fill writes of one bank ready in consecutive cycles");
    start_consecutive = seen_ready_consecutive;
    tag = TAGS + 120;
    for (int round = 0; round < 64; round++) begin
      set = (round / 2) % DATA_BANKS;
      other_set = (USED_SETS > DATA_BANKS) ? set + DATA_BANKS : set;
      for (int i = 0; i < round % 3; i++) add_step(D_READ, set * WAYS + 2, '0, '0, '0, 0);
      add_step(D_MISS, set * WAYS, make_line(tag++, set), '0, '0, round % 5);
      add_step(D_MISS, other_set * WAYS + 1, make_line(tag++, other_set), '0, '0, round % 4);
      for (int i = 0; i < 4 * (round % 2); i++) begin
        if ((round / 2 + i) % 2 == 0)
          add_step(D_WRITE_FULL, set * WAYS + 3, '0, rand_line(), '1, 0);
        else add_step(D_WRITE_PART, set * WAYS + 3, '0, rand_line(), rand_be(), 0);
      end
      wait_quiet(4000);
      add_step(D_READ, set * WAYS, '0, '0, '0, 0);
      add_step(D_READ, other_set * WAYS + 1, '0, '0, '0, 0);
      add_step(D_READ, set * WAYS + 3, '0, '0, '0, 0);
      wait_quiet(2000);
    end
    $display("  ready in consecutive cycles %0d", seen_ready_consecutive - start_consecutive);
    if (seen_ready_consecutive == start_consecutive)
      fail("no two fill writes of one bank ready in consecutive cycles");
  endtask

  // Random traffic, cut by a one-edge reset while a fill bank write is due, then every way is
  // written again and read. A fill write left over from before the reset reports a close that
  // no tracker owes, or overwrites a row.
  task automatic test_reset_fills();
    int start_pending;
    int start_ready;
    $display("test: reset with fill writes pending, then writes and reads");
    start_pending = seen_reset_pending;
    start_ready   = seen_reset_ready;
    for (int round = 0; round < 40; round++) begin
      if (seen_reset_pending - start_pending >= 3 && seen_reset_ready - start_ready >= 3) break;
      backpressure = 30;
      random_on = 1'b1;
      repeat (50 + rand_below(100)) @(posedge clk);
      reset_armed = 1'b1;
      for (int i = 0; i < 2000 && (reset_armed || reset_cycles != 0); i++) @(posedge clk);
      random_on = 1'b0;
      backpressure = 0;
      if (reset_armed) begin
        reset_armed = 1'b0;
        fail("no fill bank write due in 2,000 cycles of traffic");
        wait_quiet(20000);
      end
      fill_rows();
      for (int key = 0; key < USED_SETS * WAYS; key++) add_step(D_READ, key, '0, '0, '0, 0);
      wait_quiet(20000);
    end
    $display("  resets with a fill write due %0d, in the cycle a fill write became ready %0d",
             seen_reset_pending - start_pending, seen_reset_ready - start_ready);
    if (seen_reset_pending == start_pending) fail("no reset with a fill write due");
    if (seen_reset_ready == start_ready) fail("no reset in the cycle a fill write became ready");
  endtask

  // LINE STORE TESTS
  // Meetings on the two beat arrays, counted from the ports and a few internal signals so that a
  // test that never reaches its case fails.
  int seen_store_meet;  // W read, bank landing and forward fetch in one cycle
  int seen_copy_before_landing;  // copy queued in the cycle before a landing
  int seen_fetch_w_busy;  // forward fetch started while W reads
  bit copy_waiting_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_waiting_prev <= 1'b0;
    end else begin
      if (ls_rd_valid && (|u_dut.bank_store_valid) && (|u_dut.u_store.fetch_rd)) seen_store_meet++;
      if (copy_waiting_prev && (|u_dut.bank_store_valid)) seen_copy_before_landing++;
      if (u_dut.u_store.start && ls_rd_valid) seen_fetch_w_busy++;
      copy_waiting_prev <= !u_dut.copy_empty;
    end
  end

  task automatic test_store_meetings();
    int start_meet;
    int start_copy;
    int start_busy;
    $display("test: W, bank landings, slot copies and forward fetches on the line store");
    start_meet = seen_store_meet;
    start_copy = seen_copy_before_landing;
    start_busy = seen_fetch_w_busy;
    w_stream   = 1'b1;
    store_mix  = 1'b1;
    random_on  = 1'b1;
    repeat (RANDOM_CYCLES / 5) @(posedge clk);
    random_on = 1'b0;
    store_mix = 1'b0;
    wait_quiet(20000);
    w_stream = 1'b0;
    $display(
        "  W read with landing and fetch %0d, copy waiting before landing %0d, fetch under W %0d",
        seen_store_meet - start_meet, seen_copy_before_landing - start_copy,
        seen_fetch_w_busy - start_busy);
    if (seen_store_meet == start_meet) fail("no cycle with a W read, a landing and a fetch");
    if (seen_copy_before_landing == start_copy)
      fail("no copy queued in the cycle before a landing");
    if (seen_fetch_w_busy == start_busy) fail("no forward fetch started under a W read");
  endtask

  // Ready entries are held back from W, which reads them again in every cycle, while a burst of
  // forwards to them keeps the response port busy. Two fetch cycles per line still fill the port.
  task automatic test_forward_w_busy();
    int keys[$];
    logic [LINE_W-1:0] lines[$];
    int key;
    int ready;
    int first;
    int last;
    int idle;
    int w_idle;
    int forwards;
    bit rsp_busy[int];
    bit w_busy[int];
    $display("test: forwards with W reading in every cycle");
    w_hold   = 1'b1;
    w_stream = 1'b1;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      key = (i % USED_SETS) * WAYS + (i / USED_SETS + 1) % WAYS;
      keys.push_back(key);
      lines.push_back(row_line[key]);
      add_step(D_WRITE_FULL, key, '0, rand_line(), '1, 0);
    end
    foreach (keys[i])
      add_step(D_MISS, keys[i], make_line(TAGS + 30 + i, set_of(keys[i])), '0, '0, 10);
    ready = 0;
    for (
        int wait_cycles = 0;
        wait_cycles < 4000 && (steps.size() != 0 || ready < WB_ENTRIES);
        wait_cycles++
    ) begin
      @(posedge clk);
      ready = 0;
      foreach (wb[e]) if (wb[e].state == WB_READY) ready++;
    end
    if (ready < WB_ENTRIES) fail($sformatf("only %0d line store entries ready", ready));
    for (
        int wait_cycles = 0;
        wait_cycles < 4000 && (owed != 0 || line_trk.size() != 0);
        wait_cycles++
    )
      @(posedge clk);

    // Response and W activity by cycle, counted between the first and last forward lines.
    forwards = 8 * WB_ENTRIES;
    for (int i = 0; i < forwards; i++) add_step(D_FORWARD, 0, lines[i%WB_ENTRIES], '0, '0, 0);
    first = -1;
    last  = -1;
    for (
        int wait_cycles = 0;
        wait_cycles < 8 * forwards && (steps.size() != 0 || owed != 0);
        wait_cycles++
    ) begin
      @(posedge clk);
      rsp_busy[cycle] = rsp_valid;
      w_busy[cycle]   = ls_rd_valid;
      if (rsp_valid && rsp_ready && !rsp_last && first < 0) first = cycle;
      if (rsp_valid && rsp_ready && rsp_last) last = cycle;
    end
    idle   = 0;
    w_idle = 0;
    for (int c = first; c <= last; c++) begin
      if (!rsp_busy[c]) idle++;
      if (!w_busy[c]) w_idle++;
    end
    $display("  %0d forwards in %0d cycles, %0d idle response cycles, %0d cycles without W",
             forwards, last - first + 1, idle, w_idle);
    if (owed != 0) fail($sformatf("%0d forwards not answered", owed));
    if (first < 0 || last - first + 1 != 2 * forwards)
      fail($sformatf("%0d forwards took %0d cycles", forwards, last - first + 1));
    if (idle != 0) fail($sformatf("response port idle for %0d cycles during forwards", idle));
    if (w_idle != 0) fail($sformatf("W idle for %0d cycles during forwards", w_idle));
    w_hold = 1'b0;
    wait_quiet(20000);
    w_stream = 1'b0;
  endtask

  task automatic clear_model();
    foreach (row_valid[i]) begin
      row_valid[i] = 1'b0;
      row_dirty[i] = 1'b0;
      row_lock[i]  = 1'b0;
      row_err[i]   = 0;
    end
    line_row.delete();
    line_trk.delete();
    line_wb.delete();
    foreach (exp_valid[i]) exp_valid[i] = 1'b0;
    owed = 0;
    foreach (slot_busy[c, s]) slot_busy[c][s] = 1'b0;
    slots_owed = 0;
    slot_read_prev = 1'b0;
    foreach (trk[i]) begin
      trk[i].open = 1'b0;
      trk[i].sent = 1'b0;
    end
    foreach (id_open[i]) id_open[i] = -1;
    foreach (id_draining[i]) id_draining[i] = 1'b0;
    fill_q.delete();
    foreach (wb[i]) begin
      wb[i].state = WB_FREE;
      wb[i].fwd   = 0;
      wb[i].b_due = -1;
    end
    w_entry = -1;
    w_pipe_entry[0] = -1;
    w_pipe_entry[1] = -1;
    w_pipe_again[0] = 1'b0;
    w_pipe_again[1] = 1'b0;
    w_stream = 1'b0;
    w_hold = 1'b0;
    w_stream_beat = 1'b0;
    w_again_next = 0;
    foreach (ecc_q[b]) ecc_q[b].delete();
    pipe_q.delete();
    pipe_bank_q.delete();
    pipe_due_q.delete();
    steps.delete();
    closes_owed = 0;
    pops_known = 1'b0;
    rsp_mid = 1'b0;
    inj_kind = 0;
  endtask

  task automatic do_reset();
    reset_cycles = 3;
    while (reset_cycles != 0) @(posedge clk);
  endtask

  int passed;
  int failed;
  int errors_seen;
  string only;

  task automatic score(int total);
    if (total == errors_seen) passed++;
    else failed++;
    errors_seen = total;
  endtask

  initial begin
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    errors_seen = 0;
    reset_cycles = 0;
    reset_armed = 1'b0;
    probe_cycle = 0;
    rng_state = 32'h9e3779b9 ^ SEED;
    errors = 0;
    checks = 0;
    cycle = 0;
    next_key = 0;
    lines_out = 0;
    random_on = 1'b0;
    store_mix = 1'b0;
    use_pipe = 1'b0;
    backpressure = 0;
    stall_long = 1'b0;
    err_rsp_on = 1'b0;
    close_exact = 1'b0;
    first_beats_first = 1'b0;
    axi_latency_min = 2;
    axi_latency_max = 60;
    rsp_ready = 1'b1;
    clear_model();
    do_reset();

    // A single test can be chosen with +test=NAME, after the rows are filled.
    if ($value$plusargs("test=%s", only)) begin
      fill_rows();
      score(errors);
      case (only)
        "victim_order": test_victim_order();
        "fill_beat1": test_fill_beat1();
        "fill_pops": test_fill_pops();
        "fill_pairs": test_fill_pairs();
        "reset_fills": test_reset_fills();
        default: fail($sformatf("unknown test %s", only));
      endcase
      score(errors);
    end else begin
      fill_rows();
      score(errors);
      test_basic();
      score(errors);
      test_ecc();
      score(errors);
      test_victim_order();
      score(errors);
      test_fill_hold();
      score(errors);
      test_fill_beat1();
      score(errors);
      test_fill_pops();
      score(errors);
      test_fill_pairs();
      score(errors);
      test_random(RANDOM_CYCLES, 0, 1'b0);
      score(errors);
      fill_rows();
      test_random(RANDOM_CYCLES, 40, 1'b1);
      score(errors);
      fill_rows();
      test_rate();
      score(errors);
      test_store_meetings();
      score(errors);
      test_forward_w_busy();
      score(errors);
      test_reset();
      score(errors);
      test_reset_fills();
      score(errors);
    end

    $display("responses OK %0d, ERR %0d, POISON %0d; fills %0d, store lines %0d, forwards %0d",
             seen_status[STATUS_OK], seen_status[STATUS_ERR], seen_status[STATUS_POISON],
             seen_fills, seen_store_lines, seen_forwards);
    $display("fill commands with beat 1 %0d, held fill readers %0d", seen_fill_beat1,
             seen_fill_held);
    $display("fills accepted with the last pop %0d, with a pop and more queued %0d",
             seen_accept_pop_last, seen_accept_pop_behind);
    $display("fill writes after the one command ahead left %0d, ready in consecutive cycles %0d",
             seen_older_one_pop, seen_ready_consecutive);
    $display("fill writes in the cycle after the accept %0d, after the last command ahead %0d",
             seen_write_after_accept, seen_write_after_pop);
    $display("resets with a fill write due %0d, as a fill write became ready %0d",
             seen_reset_pending, seen_reset_ready);
    $display("W beats %0d, slot reads %0d, slot releases %0d, ECC events %0d", seen_w_beats,
             seen_slot_reads, seen_releases, seen_ecc);
    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
