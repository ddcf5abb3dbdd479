// Unit testbench of the trackers and the write-back buffer against a behavioural model.
module awl_mshr_tb;
  import awl_pkg::*;

  parameter int SETS = 2048;
  parameter int WAYS = 16;
  parameter int TRACKERS = 64;
  parameter int WB_ENTRIES = 16;
  parameter int SEED = 1;

  localparam int SET_W = $clog2(SETS);
  localparam int SET_POOL = (SETS < 4) ? SETS : 4;
  localparam int LINE_POOL = 2 * TRACKERS + 8;
  localparam int DRAIN_LIMIT = 20000;
  localparam int REPORT_LIMIT = 20;
  localparam int FIELD_BITS = LINE_W + SET_W + WAY_IDX_W + 1 + PID_W + WB_IDX_W;

  // MODEL TYPES
  typedef enum int {
    T_FREE,
    T_WAIT,  // AR waits for a write-back entry
    T_ARP,   // AR to send
    T_ARS,   // AR sent
    T_SEAL,  // fill arrived, command not sent
    T_FILL,  // fill command taken, close awaited
    T_ERRP,  // failed fill with a way, invalidate to send
    T_ERRW   // invalidate sent, its commit awaited
  } trk_state_e;

  typedef enum int {
    W_FREE,
    W_PEND,
    W_READY,
    W_SENT,
    W_BDONE
  } wb_state_e;

  typedef enum int {
    EV_FILL_DONE,
    EV_FILL_CLOSED,
    EV_ACCEPT_CLOSED,   // close reported at the accept of a fill without a bank write
    EV_B,
    EV_FILL_ERR_COMMIT
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int          due;
    int          idx;
    bit          err;
  } event_t;

  // DUT SIGNALS
  logic                        clk;
  logic                        rst_n;
  commit_t                     commit;
  logic                        lk_valid;
  logic       [    LINE_W-1:0] lk_line;
  logic       [ SET_IDX_W-1:0] lk_set;
  logic                        lk_trk_hit;
  logic       [ TRK_IDX_W-1:0] lk_trk_idx;
  logic                        lk_trk_mergeable;
  logic                        lk_wb_hit;
  logic       [  WB_IDX_W-1:0] lk_wb_idx;
  logic                        lk_wb_fwd_ok;
  logic       [  MAX_WAYS-1:0] lk_held_ways;
  logic       [  TRACKERS-1:0] trk_free;
  logic       [  TRACKERS-1:0] trk_sealed;
  logic       [WB_ENTRIES-1:0] wb_free;
  logic                        evt_trk_close;
  logic                        evt_wb_free;
  logic                        ar_valid;
  logic                        ar_ready;
  logic       [ TRK_IDX_W-1:0] ar_trk;
  logic       [    LINE_W-1:0] ar_line;
  logic                        aw_valid;
  logic                        aw_ready;
  logic       [  WB_IDX_W-1:0] aw_wb;
  logic       [    LINE_W-1:0] aw_line;
  logic                        fill_done_valid;
  logic       [ TRK_IDX_W-1:0] fill_done_trk;
  logic       [  AXI_ID_W-1:0] fill_done_buf;
  logic                        fill_done_err;
  logic                        b_valid;
  logic       [  WB_IDX_W-1:0] b_wb;
  logic                        b_err;
  logic                        fill_valid;
  logic                        fill_ready;
  fill_cmd_t                   fill;
  logic                        fill_closed_valid;
  logic       [ TRK_IDX_W-1:0] fill_closed_trk;
  logic                        wb_ready_valid;
  logic       [  WB_IDX_W-1:0] wb_ready_idx;
  logic                        fwd_done_valid;
  logic       [  WB_IDX_W-1:0] fwd_done_idx;
  logic                        in_valid;
  logic                        in_ready;
  pipe_op_t                    in_op;
  logic                        rd_err;
  logic       [    LINE_W-1:0] rd_err_line;
  logic                        wr_err;
  logic       [    LINE_W-1:0] wr_err_line;

  // TRACKER MODEL
  trk_state_e                  t_state           [  TRACKERS];
  logic       [    LINE_W-1:0] t_line            [  TRACKERS];
  int                          t_set             [  TRACKERS];
  int                          t_way             [  TRACKERS];
  bit                          t_has_way         [  TRACKERS];
  logic       [     PID_W-1:0] t_pid             [  TRACKERS];
  reader_t                     t_reader          [  TRACKERS] [MAX_READERS];
  int                          t_count           [  TRACKERS];
  int                          t_wait            [  TRACKERS];
  bit                          t_err             [  TRACKERS];
  logic       [  AXI_ID_W-1:0] t_buf             [  TRACKERS];

  // WRITE-BACK MODEL
  wb_state_e                   w_state           [WB_ENTRIES];
  wb_kind_e                    w_kind            [WB_ENTRIES];
  logic       [    LINE_W-1:0] w_line            [WB_ENTRIES];
  int                          w_fwd             [WB_ENTRIES];
  int                          w_born            [WB_ENTRIES];

  // STIMULUS STATE
  logic       [    LINE_W-1:0] pool              [ LINE_POOL];
  event_t                      events            [         $];
  commit_t                     force_commit      [         $];
  logic       [    LINE_W-1:0] force_lk          [         $];
  int                          cycle;
  int                          errors;
  int                          passed;
  int                          failed;
  int                          max_trk_busy;
  int                          max_wb_busy;
  int                          ar_count;
  int                          aw_count;
  int                          fill_count;
  int                          merge_count;
  int                          fwd_count;
  int                          err_op_count;
  longint                      load_cycles;
  longint                      load_enabled;
  longint                      load_toggled;

  // KNOBS, PERCENT
  bit                          gen_on;
  int                          p_commit;
  int                          p_ar_ready;
  int                          p_aw_ready;
  int                          p_fill_ready;
  int                          p_in_ready;
  int                          p_wb_ready;
  int                          p_fwd_done;
  int                          p_rd_err;
  int                          p_wr_err;
  int                          p_lk;
  int                          p_ret;
  int                          p_read;
  int                          fill_lat_max;
  int                          b_lat_max;
  bit                          b_hold;

  // EXPECTED REGISTERED OUTPUTS
  bit                          exp_lk_valid;
  bit                          exp_trk_hit;
  int                          exp_trk_idx;
  bit                          exp_mergeable;
  bit                          exp_wb_hit;
  int                          exp_wb_idx;
  bit                          exp_fwd_ok;
  logic       [  MAX_WAYS-1:0] exp_held;
  bit                          exp_evt_trk;
  bit                          exp_evt_wb;
  bit                          exp_rd_err;
  logic       [    LINE_W-1:0] exp_rd_err_line;
  bit                          exp_wr_err;
  logic       [    LINE_W-1:0] exp_wr_err_line;

  // DUT
  awl_mshr #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_commit           (commit),
      .i_lk_valid         (lk_valid),
      .i_lk_line          (lk_line),
      .i_lk_set           (lk_set),
      .o_lk_trk_hit       (lk_trk_hit),
      .o_lk_trk_idx       (lk_trk_idx),
      .o_lk_trk_mergeable (lk_trk_mergeable),
      .o_lk_wb_hit        (lk_wb_hit),
      .o_lk_wb_idx        (lk_wb_idx),
      .o_lk_wb_fwd_ok     (lk_wb_fwd_ok),
      .o_lk_held_ways     (lk_held_ways),
      .o_trk_free         (trk_free),
      .o_trk_sealed       (trk_sealed),
      .o_wb_free          (wb_free),
      .o_evt_trk_close    (evt_trk_close),
      .o_evt_wb_free      (evt_wb_free),
      .o_ar_valid         (ar_valid),
      .i_ar_ready         (ar_ready),
      .o_ar_trk           (ar_trk),
      .o_ar_line          (ar_line),
      .o_aw_valid         (aw_valid),
      .i_aw_ready         (aw_ready),
      .o_aw_wb            (aw_wb),
      .o_aw_line          (aw_line),
      .i_fill_done_valid  (fill_done_valid),
      .i_fill_done_trk    (fill_done_trk),
      .i_fill_done_buf    (fill_done_buf),
      .i_fill_done_err    (fill_done_err),
      .i_b_valid          (b_valid),
      .i_b_wb             (b_wb),
      .i_b_err            (b_err),
      .o_fill_valid       (fill_valid),
      .i_fill_ready       (fill_ready),
      .o_fill             (fill),
      .i_fill_closed_valid(fill_closed_valid),
      .i_fill_closed_trk  (fill_closed_trk),
      .i_wb_ready_valid   (wb_ready_valid),
      .i_wb_ready_idx     (wb_ready_idx),
      .i_fwd_done_valid   (fwd_done_valid),
      .i_fwd_done_idx     (fwd_done_idx),
      .o_in_valid         (in_valid),
      .i_in_ready         (in_ready),
      .o_in_op            (in_op),
      .o_rd_err           (rd_err),
      .o_rd_err_line      (rd_err_line),
      .o_wr_err           (wr_err),
      .o_wr_err_line      (wr_err_line)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // HELPERS
  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int set_of(logic [LINE_W-1:0] line);
    return int'(line[SET_W-1:0]);
  endfunction

  function automatic logic [SET_IDX_W-1:0] set_field(logic [LINE_W-1:0] line);
    return SET_IDX_W'(line[SET_W-1:0]);
  endfunction

  function automatic bit trk_open(int t);
    return t_state[t] != T_FREE;
  endfunction

  function automatic bit trk_sealed_state(int t);
    return t_state[t] inside {T_SEAL, T_FILL, T_ERRP, T_ERRW};
  endfunction

  function automatic bit trk_mergeable(int t);
    return (t_state[t] inside {T_WAIT, T_ARP, T_ARS}) && t_count[t] < MAX_READERS;
  endfunction

  function automatic int trk_of(logic [LINE_W-1:0] line);
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open(t) && t_line[t] == line) return t;
    end
    return -1;
  endfunction

  function automatic int wb_of(logic [LINE_W-1:0] line);
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (w_state[e] != W_FREE && w_line[e] == line) return e;
    end
    return -1;
  endfunction

  function automatic bit wb_fwd_ok_state(int e);
    return (w_state[e] inside {W_PEND, W_READY, W_SENT}) && w_kind[e] != WB_AROUND;
  endfunction

  function automatic bit way_held(int set, int way);
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_open(t) && t_has_way[t] && t_set[t] == set && t_way[t] == way) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick_free_trk();
    int start;
    start = int'($urandom_range(TRACKERS - 1));
    for (int k = 0; k < TRACKERS; k++) begin
      if (t_state[(start+k)%TRACKERS] == T_FREE) return (start + k) % TRACKERS;
    end
    return -1;
  endfunction

  function automatic int pick_free_wb();
    int start;
    start = int'($urandom_range(WB_ENTRIES - 1));
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (w_state[(start+k)%WB_ENTRIES] == W_FREE) return (start + k) % WB_ENTRIES;
    end
    return -1;
  endfunction

  function automatic int pick_free_way(int set);
    int start;
    start = int'($urandom_range(WAYS - 1));
    for (int k = 0; k < WAYS; k++) begin
      if (!way_held(set, (start + k) % WAYS)) return (start + k) % WAYS;
    end
    return -1;
  endfunction

  function automatic logic [LINE_W-1:0] pick_line();
    return pool[$urandom_range(LINE_POOL-1)];
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    return {$urandom(), $urandom()};
  endfunction

  // A victim is another line of the same set with nothing in flight.
  function automatic int pick_victim(logic [LINE_W-1:0] line);
    int k;
    for (int tries = 0; tries < 8; tries++) begin
      k = int'($urandom_range(LINE_POOL - 1));
      if (pool[k] != line && set_of(
              pool[k]
          ) == set_of(
              line
          ) && trk_of(
              pool[k]
          ) < 0 && wb_of(
              pool[k]
          ) < 0) begin
        return k;
      end
    end
    return -1;
  endfunction

  // COMMIT BUILDERS
  // Fields that the unit must ignore are left random.
  function automatic commit_t garbage_commit();
    logic    [319:0] bits;
    commit_t         c;
    for (int k = 0; k < 10; k++) bits[k*32+:32] = $urandom();
    c = commit_t'(bits[$bits(commit_t)-1:0]);
    return c;
  endfunction

  function automatic commit_t base_commit(logic [LINE_W-1:0] line, op_e op);
    commit_t c;
    c             = garbage_commit();
    c.valid       = 1'b1;
    c.ret         = 1'b0;
    c.op.op       = op;
    c.op.line     = line;
    c.set         = set_field(line);
    c.trk_alloc   = 1'b0;
    c.trk_merge   = 1'b0;
    c.wb_alloc    = 1'b0;
    c.wb_fwd      = 1'b0;
    c.trk_wait_wb = 1'b0;
    return c;
  endfunction

  function automatic commit_t read_alloc(logic [LINE_W-1:0] line, int trk, bit has_way, int way,
                                         int wait_wb);
    commit_t c;
    c             = base_commit(line, OP_READ);
    c.trk_alloc   = 1'b1;
    c.trk         = TRK_IDX_W'(trk);
    c.trk_has_way = has_way;
    c.way         = WAY_IDX_W'(way);
    c.trk_wait_wb = (wait_wb >= 0);
    if (wait_wb >= 0) c.wb_ref = WB_IDX_W'(wait_wb);
    return c;
  endfunction

  function automatic commit_t read_merge(logic [LINE_W-1:0] line, int trk);
    commit_t c;
    c           = base_commit(line, OP_READ);
    c.trk_merge = 1'b1;
    c.trk       = TRK_IDX_W'(trk);
    return c;
  endfunction

  function automatic commit_t read_forward(logic [LINE_W-1:0] line, int wb);
    commit_t c;
    c        = base_commit(line, OP_READ);
    c.wb_fwd = 1'b1;
    c.wb_ref = WB_IDX_W'(wb);
    return c;
  endfunction

  function automatic commit_t add_wb(commit_t c_in, logic [LINE_W-1:0] line, int wb,
                                     wb_kind_e kind);
    commit_t c;
    c          = c_in;
    c.wb_alloc = 1'b1;
    c.wb       = WB_IDX_W'(wb);
    c.wb_kind  = kind;
    c.wb_line  = line;
    return c;
  endfunction

  function automatic commit_t write_alloc(logic [LINE_W-1:0] line, int wb, wb_kind_e kind);
    commit_t c;
    op_e     op;
    op = (kind == WB_AROUND) ? OP_WRITE_PART : (kind == WB_CLEAN) ? OP_CLEAN : OP_WRITE_FULL;
    c  = base_commit(line, op);
    return add_wb(c, line, wb, kind);
  endfunction

  function automatic commit_t fill_err_commit(int trk);
    commit_t c;
    c        = base_commit(t_line[trk], OP_FILL_ERR);
    c.op.cls = CLS_IN;
    c.op.trk = TRK_IDX_W'(trk);
    c.op.way = WAY_IDX_W'(t_way[trk]);
    c.op.pid = t_pid[trk];
    c.way    = WAY_IDX_W'(t_way[trk]);
    return c;
  endfunction

  function automatic commit_t returned_commit();
    commit_t c;
    c       = garbage_commit();
    c.valid = 1'b1;
    c.ret   = 1'b1;
    return c;
  endfunction

  function automatic commit_t idle_commit();
    commit_t c;
    c       = garbage_commit();
    c.valid = 1'b0;
    return c;
  endfunction

  // RANDOM OPERATION, DECIDED AS THE TAG PIPELINE WOULD
  function automatic commit_t random_op();
    logic    [LINE_W-1:0] line;
    int                   t;
    int                   e;
    int                   nt;
    int                   ne;
    int                   way;
    int                   victim;
    bit                   has_way;
    commit_t              c;

    if (chance(p_ret)) return returned_commit();
    line = pick_line();
    t    = trk_of(line);
    e    = wb_of(line);

    if (chance(p_read)) begin
      if (t >= 0) begin
        if (trk_mergeable(t)) return read_merge(line, t);
        return returned_commit();
      end
      if (e >= 0 && w_kind[e] != WB_AROUND) begin
        if (wb_fwd_ok_state(e)) return read_forward(line, e);
        return returned_commit();
      end
      nt = pick_free_trk();
      if (nt < 0) return returned_commit();
      has_way = chance(75);
      way = has_way ? pick_free_way(set_of(line)) : 0;
      if (way < 0) begin
        has_way = 1'b0;
        way     = 0;
      end
      c = read_alloc(line, nt, has_way, way, (e >= 0) ? e : -1);
      if (has_way && chance(35)) begin
        victim = pick_victim(line);
        ne     = pick_free_wb();
        if (victim >= 0 && ne >= 0) c = add_wb(c, pool[victim], ne, WB_VICTIM);
      end
      return c;
    end

    // writes and cleans
    if (t >= 0 || e >= 0) return returned_commit();
    if (chance(30)) return base_commit(line, OP_WRITE_FULL);  // a hit, nothing for the unit
    ne = pick_free_wb();
    if (ne < 0) return returned_commit();
    case ($urandom_range(
        2
    ))
      0: return write_alloc(line, ne, WB_THROUGH);
      1: return write_alloc(line, ne, WB_AROUND);
      default: return write_alloc(line, ne, WB_CLEAN);
    endcase
  endfunction

  // EVENTS
  function automatic int due_event(event_kind_e kind);
    for (int k = 0; k < events.size(); k++) begin
      if (events[k].kind == kind && events[k].due <= cycle) return k;
    end
    return -1;
  endfunction

  function automatic bit event_pending(event_kind_e kind, int idx);
    foreach (events[k]) begin
      if (events[k].kind == kind && events[k].idx == idx) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic schedule(event_kind_e kind, int delay, int idx, bit err);
    event_t ev;
    ev.kind = kind;
    ev.due  = cycle + delay;
    ev.idx  = idx;
    ev.err  = err;
    events.push_back(ev);
  endtask

  // RESET
  task automatic model_reset();
    for (int t = 0; t < TRACKERS; t++) begin
      t_state[t] = T_FREE;
      t_count[t] = 0;
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      w_state[e] = W_FREE;
      w_fwd[e]   = 0;
    end
    events.delete();
    force_commit.delete();
    force_lk.delete();
    exp_lk_valid = 1'b0;
    exp_evt_trk  = 1'b0;
    exp_evt_wb   = 1'b0;
    exp_rd_err   = 1'b0;
    exp_wr_err   = 1'b0;
  endtask

  task automatic drive_idle();
    commit            = idle_commit();
    lk_valid          = 1'b0;
    lk_line           = random_line();
    lk_set            = '0;
    ar_ready          = 1'b0;
    aw_ready          = 1'b0;
    fill_ready        = 1'b0;
    in_ready          = 1'b0;
    fill_done_valid   = 1'b0;
    fill_done_trk     = '0;
    fill_done_buf     = '0;
    fill_done_err     = 1'b0;
    fill_closed_valid = 1'b0;
    fill_closed_trk   = '0;
    b_valid           = 1'b0;
    b_wb              = '0;
    b_err             = 1'b0;
    wb_ready_valid    = 1'b0;
    wb_ready_idx      = '0;
    fwd_done_valid    = 1'b0;
    fwd_done_idx      = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_free[t] != (t_state[t] == T_FREE)) begin
        fail($sformatf("tracker %0d free %0b, model state %s", t, trk_free[t], t_state[t].name()));
      end
      if (trk_sealed[t] != trk_sealed_state(t)) begin
        fail($sformatf("tracker %0d sealed %0b, model state %s", t, trk_sealed[t], t_state[t].name()
             ));
      end
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_free[e] != (w_state[e] == W_FREE)) begin
        fail($sformatf(
             "entry %0d free %0b, model state %s, forwards %0d",
             e,
             wb_free[e],
             w_state[e].name(),
             w_fwd[e]
             ));
      end
    end

    if (evt_trk_close != exp_evt_trk) fail("tracker close event wrong");
    if (evt_wb_free != exp_evt_wb) fail("write-back free event wrong");
    if (rd_err != exp_rd_err || (exp_rd_err && rd_err_line != exp_rd_err_line)) begin
      fail("read error report wrong");
    end
    if (wr_err != exp_wr_err || (exp_wr_err && wr_err_line != exp_wr_err_line)) begin
      fail("write error report wrong");
    end

    if (exp_lk_valid) begin
      if (lk_trk_hit != exp_trk_hit || (exp_trk_hit && int'(lk_trk_idx) != exp_trk_idx)) begin
        fail($sformatf(
             "tracker search hit %0b idx %0d, expected %0b %0d",
             lk_trk_hit,
             lk_trk_idx,
             exp_trk_hit,
             exp_trk_idx
             ));
      end
      if (lk_trk_mergeable != exp_mergeable) fail("tracker search mergeable wrong");
      if (lk_wb_hit != exp_wb_hit || (exp_wb_hit && int'(lk_wb_idx) != exp_wb_idx)) begin
        fail($sformatf(
             "entry search hit %0b idx %0d, expected %0b %0d",
             lk_wb_hit,
             lk_wb_idx,
             exp_wb_hit,
             exp_wb_idx
             ));
      end
      if (lk_wb_fwd_ok != exp_fwd_ok) fail("entry search forward flag wrong");
      if (lk_held_ways != exp_held) begin
        fail($sformatf("held ways %h, expected %h", lk_held_ways, exp_held));
      end
    end

    // Presented requests must match the model while they wait.
    if (ar_valid && int'(ar_trk) >= TRACKERS) begin
      fail("AR tracker out of range");
    end else if (ar_valid) begin
      if (t_state[ar_trk] != T_ARP) begin
        fail($sformatf("AR for tracker %0d in state %s", ar_trk, t_state[ar_trk].name()));
      end else if (ar_line != t_line[ar_trk]) begin
        fail("AR line wrong");
      end
      if (wb_of(ar_line) >= 0) fail("AR for a line with a write-back entry");
    end
    if (aw_valid && int'(aw_wb) >= WB_ENTRIES) begin
      fail("AW entry out of range");
    end else if (aw_valid) begin
      if (w_state[aw_wb] != W_READY) begin
        fail($sformatf("AW for entry %0d in state %s", aw_wb, w_state[aw_wb].name()));
      end else if (aw_line != w_line[aw_wb]) begin
        fail("AW line wrong");
      end
    end
    if (fill_valid) check_fill();
    if (in_valid) check_in_op();
  endtask

  task automatic check_fill();
    int t;
    t = int'(fill.trk);
    if (t >= TRACKERS) begin
      fail("fill tracker out of range");
      return;
    end
    if (t_state[t] != T_SEAL) begin
      fail($sformatf("fill command for tracker %0d in state %s", t, t_state[t].name()));
      return;
    end
    if (fill.buf_id != t_buf[t] || fill.line != t_line[t] || int'(fill.set) != t_set[t] ||
        fill.has_way != t_has_way[t] || (t_has_way[t] && int'(fill.way) != t_way[t]) ||
        fill.err != t_err[t]) begin
      fail($sformatf("fill command fields wrong for tracker %0d", t));
    end
    if (int'(fill.readers) != t_count[t]) begin
      fail($sformatf(
           "fill for tracker %0d has %0d readers, expected %0d", t, fill.readers, t_count[t]));
    end
    for (int k = 0; k < t_count[t]; k++) begin
      if (fill.reader[k] != t_reader[t][k]) fail($sformatf("fill reader %0d out of order", k));
    end
  endtask

  task automatic check_in_op();
    int t;
    t = int'(in_op.trk);
    if (t >= TRACKERS) begin
      fail("invalidate tracker out of range");
      return;
    end
    if (t_state[t] != T_ERRP) begin
      fail($sformatf("invalidate for tracker %0d in state %s", t, t_state[t].name()));
      return;
    end
    if (in_op.cls != CLS_IN || in_op.op != OP_FILL_ERR || in_op.line != t_line[t] ||
        int'(in_op.way) != t_way[t] || in_op.pid != t_pid[t]) begin
      fail($sformatf("invalidate fields wrong for tracker %0d", t));
    end
  endtask

  // INPUTS FOR THIS CYCLE
  task automatic drive_inputs();
    int k;
    int e;
    int start;

    // commit: a due invalidate first, then forced, then random
    k = due_event(EV_FILL_ERR_COMMIT);
    if (k >= 0) begin
      commit = fill_err_commit(events[k].idx);
      events.delete(k);
    end else if (force_commit.size() != 0) begin
      commit = force_commit.pop_front();
    end else if (gen_on && chance(p_commit)) begin
      commit = random_op();
    end else begin
      commit = idle_commit();
    end

    // search
    if (force_lk.size() != 0) begin
      lk_valid = 1'b1;
      lk_line  = force_lk.pop_front();
      lk_set   = set_field(lk_line);
    end else begin
      lk_valid = chance(p_lk);
      lk_line  = chance(80) ? pick_line() : random_line();
      lk_set   = chance(80) ? set_field(lk_line) : SET_IDX_W'($urandom_range(SET_POOL - 1));
    end

    // readiness
    ar_ready = chance(p_ar_ready);
    aw_ready = chance(p_aw_ready);
    fill_ready = chance(p_fill_ready);
    in_ready = chance(p_in_ready);

    // fills and closes
    k = due_event(EV_FILL_DONE);
    fill_done_valid = (k >= 0);
    if (k >= 0) begin
      fill_done_trk = TRK_IDX_W'(events[k].idx);
      fill_done_buf = AXI_ID_W'($urandom());
      fill_done_err = events[k].err;
      events.delete(k);
    end else begin
      fill_done_trk = TRK_IDX_W'($urandom());
      fill_done_buf = AXI_ID_W'($urandom());
      fill_done_err = 1'($urandom());
    end

    k = due_event(EV_ACCEPT_CLOSED);
    if (k < 0) k = due_event(EV_FILL_CLOSED);
    fill_closed_valid = (k >= 0);
    if (k >= 0) begin
      fill_closed_trk = TRK_IDX_W'(events[k].idx);
      events.delete(k);
    end else begin
      fill_closed_trk = TRK_IDX_W'($urandom());
    end

    // write responses
    k = b_hold ? -1 : due_event(EV_B);
    b_valid = (k >= 0);
    if (k >= 0) begin
      b_wb  = WB_IDX_W'(events[k].idx);
      b_err = events[k].err;
      events.delete(k);
    end else begin
      b_wb  = WB_IDX_W'($urandom());
      b_err = 1'($urandom());
    end

    // line store: data ready and forwards read out
    wb_ready_valid = 1'b0;
    wb_ready_idx   = WB_IDX_W'($urandom());
    if (chance(p_wb_ready)) begin
      start = int'($urandom_range(WB_ENTRIES - 1));
      for (int j = 0; j < WB_ENTRIES; j++) begin
        e = (start + j) % WB_ENTRIES;
        if (w_state[e] == W_PEND && w_born[e] < cycle) begin
          wb_ready_valid = 1'b1;
          wb_ready_idx   = WB_IDX_W'(e);
          break;
        end
      end
    end

    fwd_done_valid = 1'b0;
    fwd_done_idx   = WB_IDX_W'($urandom());
    if (chance(p_fwd_done)) begin
      start = int'($urandom_range(WB_ENTRIES - 1));
      for (int j = 0; j < WB_ENTRIES; j++) begin
        e = (start + j) % WB_ENTRIES;
        if (w_fwd[e] > 0 && w_state[e] != W_PEND) begin
          fwd_done_valid = 1'b1;
          fwd_done_idx   = WB_IDX_W'(e);
          break;
        end
      end
    end
  endtask

  // MODEL UPDATE AT THE CLOCK EDGE
  task automatic update_model();
    bit release_wb  [WB_ENTRIES];
    bit any_close;
    bit any_release;
    bit commit_live;
    int t;
    int e;
    int busy;

    commit_live  = commit.valid && !commit.ret;

    // search results, taken from the state before the edge
    exp_lk_valid = lk_valid;
    if (lk_valid) begin
      exp_trk_idx   = trk_of(lk_line);
      exp_trk_hit   = (exp_trk_idx >= 0);
      exp_mergeable = exp_trk_hit && trk_mergeable(exp_trk_idx);
      exp_wb_idx    = wb_of(lk_line);
      exp_wb_hit    = (exp_wb_idx >= 0);
      exp_fwd_ok    = exp_wb_hit && wb_fwd_ok_state(exp_wb_idx);
      exp_held      = '0;
      for (int w = 0; w < WAYS; w++) exp_held[w] = way_held(int'(lk_set), w);
    end

    // handshakes
    if (ar_valid && ar_ready) begin
      t = int'(ar_trk);
      if (t_state[t] == T_ARP) begin
        t_state[t] = T_ARS;
        ar_count++;
        schedule(EV_FILL_DONE, 2 + int'($urandom_range(fill_lat_max)), t, chance(p_rd_err));
      end
    end
    if (aw_valid && aw_ready) begin
      e = int'(aw_wb);
      if (w_state[e] == W_READY) begin
        w_state[e] = W_SENT;
        aw_count++;
        schedule(EV_B, 3 + int'($urandom_range(b_lat_max)), e, chance(p_wr_err));
      end
    end
    if (fill_valid && fill_ready) begin
      t = int'(fill.trk);
      if (t_state[t] == T_SEAL) begin
        fill_count++;
        t_state[t] = (t_err[t] && t_has_way[t]) ? T_ERRP : T_FILL;
        if (t_err[t] || !t_has_way[t]) begin
          schedule(EV_ACCEPT_CLOSED, 1, t, 1'b0);
        end else begin
          schedule(EV_FILL_CLOSED, 2 + int'($urandom_range(8)), t, 1'b0);
        end
      end
    end
    if (in_valid && in_ready) begin
      t = int'(in_op.trk);
      if (t_state[t] == T_ERRP) begin
        t_state[t] = T_ERRW;
        err_op_count++;
        schedule(EV_FILL_ERR_COMMIT, 4 + int'($urandom_range(10)), t, 1'b0);
      end
    end

    // write-back entries
    exp_wr_err = 1'b0;
    if (wb_ready_valid) begin
      e = int'(wb_ready_idx);
      if (w_state[e] != W_PEND) fail("test bench sent data ready to an entry not pending");
      w_state[e] = W_READY;
    end
    if (b_valid) begin
      e = int'(b_wb);
      if (w_state[e] != W_SENT) fail("test bench sent B to an entry without AW");
      w_state[e]      = W_BDONE;
      exp_wr_err      = b_err;
      exp_wr_err_line = w_line[e];
    end
    if (fwd_done_valid) begin
      w_fwd[int'(fwd_done_idx)]--;
    end
    if (commit_live && commit.wb_fwd) begin
      e = int'(commit.wb_ref);
      if (w_state[e] == W_FREE || w_kind[e] == WB_AROUND || w_line[e] != commit.op.line) begin
        fail("test bench forwarded from an unusable entry");
      end
      w_fwd[e]++;
      fwd_count++;
    end
    any_release = 1'b0;
    for (int j = 0; j < WB_ENTRIES; j++) begin
      release_wb[j] = (w_state[j] == W_BDONE) && (w_fwd[j] == 0) &&
          !(commit_live && commit.wb_fwd && int'(commit.wb_ref) == j);
      if (release_wb[j]) begin
        w_state[j]  = W_FREE;
        any_release = 1'b1;
      end
    end
    exp_evt_wb = any_release;

    // trackers
    any_close  = 1'b0;
    exp_rd_err = 1'b0;
    for (int j = 0; j < TRACKERS; j++) begin
      if (t_state[j] == T_WAIT && release_wb[t_wait[j]]) t_state[j] = T_ARP;
    end
    // A reader merged in the cycle its tracker seals belongs to the fill.
    if (commit_live && commit.trk_merge) begin
      t = int'(commit.trk);
      if (!trk_mergeable(t)) fail("test bench merged into a full or sealed tracker");
      t_reader[t][t_count[t]].src  = commit.op.src;
      t_reader[t][t_count[t]].rtag = commit.op.rtag;
      t_count[t]++;
      merge_count++;
    end

    if (fill_done_valid) begin
      t = int'(fill_done_trk);
      if (t_state[t] != T_ARS) fail("test bench sent a fill to a tracker without AR");
      t_state[t]      = T_SEAL;
      t_err[t]        = fill_done_err;
      t_buf[t]        = fill_done_buf;
      exp_rd_err      = fill_done_err;
      exp_rd_err_line = t_line[t];
    end
    if (fill_closed_valid) begin
      t = int'(fill_closed_trk);
      if (t_state[t] == T_FILL) begin
        t_state[t] = T_FREE;
        t_count[t] = 0;
        any_close  = 1'b1;
      end
    end
    if (commit_live && commit.op.op == OP_FILL_ERR) begin
      t = int'(commit.op.trk);
      if (t_state[t] != T_ERRW) fail("test bench committed an unexpected invalidate");
      t_state[t] = T_FREE;
      t_count[t] = 0;
      any_close  = 1'b1;
    end
    exp_evt_trk = any_close;

    if (commit_live && commit.trk_alloc) begin
      t = int'(commit.trk);
      if (t_state[t] != T_FREE) fail("test bench allocated a busy tracker");
      if (trk_of(commit.op.line) >= 0) fail("test bench allocated a second tracker for a line");
      e = int'(commit.wb_ref);
      // The wait ends with the entry, so an entry that leaves in this cycle is not waited for.
      if (commit.trk_wait_wb && w_state[e] != W_FREE && w_line[e] == commit.op.line) begin
        t_state[t] = T_WAIT;
      end else begin
        t_state[t] = T_ARP;
      end
      t_line[t]           = commit.op.line;
      t_set[t]            = int'(commit.set);
      t_way[t]            = int'(commit.way);
      t_has_way[t]        = commit.trk_has_way;
      t_pid[t]            = commit.op.pid;
      t_wait[t]           = e;
      t_count[t]          = 1;
      t_err[t]            = 1'b0;
      t_reader[t][0].src  = commit.op.src;
      t_reader[t][0].rtag = commit.op.rtag;
    end

    if (commit_live && commit.wb_alloc) begin
      e = int'(commit.wb);
      if (w_state[e] != W_FREE) fail("test bench allocated a busy entry");
      if (wb_of(commit.wb_line) >= 0) fail("test bench allocated a second entry for a line");
      w_state[e] = W_PEND;
      w_kind[e]  = commit.wb_kind;
      w_line[e]  = commit.wb_line;
      w_fwd[e]   = 0;
      w_born[e]  = cycle;
    end

    // occupancy high-water marks
    busy = 0;
    for (int j = 0; j < TRACKERS; j++) busy += trk_open(j) ? 1 : 0;
    if (busy > max_trk_busy) max_trk_busy = busy;
    busy = 0;
    for (int j = 0; j < WB_ENTRIES; j++) busy += (w_state[j] != W_FREE) ? 1 : 0;
    if (busy > max_wb_busy) max_wb_busy = busy;
  endtask

  // TRACKER FIELD LOADS
  // Counts the tracker field flops that are enabled in each cycle and the ones that change at
  // the edge, read from the tracker table, for the power figures of the unit.
  logic [FIELD_BITS-1:0] load_prev[TRACKERS];

  function automatic logic [FIELD_BITS-1:0] load_fields(int t);
    return {
      u_dut.u_trk.line_r[t],
      u_dut.u_trk.set_r[t],
      u_dut.u_trk.way_r[t],
      u_dut.u_trk.has_way_r[t],
      u_dut.u_trk.pid_r[t],
      u_dut.u_trk.wait_r[t]
    };
  endfunction

  task automatic count_loads();
    logic [FIELD_BITS-1:0] fields;
    load_cycles++;
    load_enabled += longint'($countones(u_dut.u_trk.fields_load)) * FIELD_BITS;
    for (int t = 0; t < TRACKERS; t++) begin
      fields = load_fields(t);
      load_toggled += longint'($countones(fields ^ load_prev[t]));
      load_prev[t] = fields;
    end
  endtask

  task automatic clear_loads();
    load_cycles  = 0;
    load_enabled = 0;
    load_toggled = 0;
    for (int t = 0; t < TRACKERS; t++) load_prev[t] = load_fields(t);
  endtask

  // ONE CYCLE
  // Tests ask for cycles through step(), and one process runs the model for each. Verilator
  // inlines every timed task at each call, so calling the model body directly from the tests
  // multiplied the generated code by the number of call sites.
  int   steps_owed = 0;
  event step_done;

  initial begin
    forever begin
      wait (steps_owed > 0);
      check_outputs();
      drive_inputs();
      #1;
      count_loads();
      update_model();
      @(negedge clk);
      cycle++;
      steps_owed--;
      ->step_done;
    end
  end

  task automatic step();
    steps_owed++;
    @(step_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit model_idle();
    for (int t = 0; t < TRACKERS; t++) if (t_state[t] != T_FREE) return 1'b0;
    for (int e = 0; e < WB_ENTRIES; e++) if (w_state[e] != W_FREE) return 1'b0;
    return events.size() == 0 && force_commit.size() == 0;
  endfunction

  task automatic wait_until_state(int trk, trk_state_e state, int limit);
    for (int k = 0; k < limit && t_state[trk] != state; k++) step();
    if (t_state[trk] != state) fail($sformatf("tracker %0d never reached %s", trk, state.name()));
  endtask

  task automatic wait_until_wb(int wb, wb_state_e state, int limit);
    for (int k = 0; k < limit && w_state[wb] != state; k++) step();
    if (w_state[wb] != state) fail($sformatf("entry %0d never reached %s", wb, state.name()));
  endtask

  // TEST FRAME
  task automatic default_knobs();
    gen_on       = 1'b0;
    p_commit     = 60;
    p_ar_ready   = 80;
    p_aw_ready   = 80;
    p_fill_ready = 80;
    p_in_ready   = 80;
    p_wb_ready   = 50;
    p_fwd_done   = 50;
    p_rd_err     = 0;
    p_wr_err     = 0;
    p_lk         = 70;
    p_ret        = 10;
    p_read       = 70;
    fill_lat_max = 30;
    b_lat_max    = 20;
    b_hold       = 1'b0;
  endtask

  task automatic begin_test(string name);
    $display("TEST %s", name);
    default_knobs();
    do_reset();
    errors       = 0;
    max_trk_busy = 0;
    max_wb_busy  = 0;
    ar_count     = 0;
    aw_count     = 0;
    fill_count   = 0;
    merge_count  = 0;
    fwd_count    = 0;
    err_op_count = 0;
    clear_loads();
  endtask

  task automatic drain();
    int k;
    gen_on       = 1'b0;
    b_hold       = 1'b0;
    p_ar_ready   = 100;
    p_aw_ready   = 100;
    p_fill_ready = 100;
    p_in_ready   = 100;
    p_wb_ready   = 100;
    p_fwd_done   = 100;
    for (k = 0; k < DRAIN_LIMIT && !model_idle(); k++) step();
    run(4);
    if (!model_idle()) fail("work left after the drain limit");
    if (trk_free != '1 || wb_free != '1) fail("free vectors not all set after the drain");
  endtask

  task automatic end_test(string name);
    drain();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors);
    end
  endtask

  // DIRECTED TESTS
  task automatic test_merge_four();
    logic [LINE_W-1:0] line;
    begin_test("merge_four");
    p_ar_ready = 0;
    line       = pool[0];
    force_commit.push_back(read_alloc(line, TRACKERS - 1, 1'b1, WAYS - 1, -1));
    for (int k = 0; k < MAX_READERS - 1; k++) begin
      force_commit.push_back(idle_commit());
      force_commit.push_back(read_merge(line, TRACKERS - 1));
    end
    force_commit.push_back(idle_commit());
    run(9);
    force_lk.push_back(line);
    force_lk.push_back(line);
    run(3);
    if (t_count[TRACKERS-1] != MAX_READERS) fail("merges not applied");
    p_ar_ready = 100;
    wait_until_state(TRACKERS - 1, T_SEAL, 200);
    end_test("merge_four");
  endtask

  // A read miss behind a write-around waits for the entry's B before its AR.
  task automatic test_wait_partial();
    logic [LINE_W-1:0] line;
    begin_test("wait_partial");
    p_aw_ready = 0;
    line       = pool[1];
    force_commit.push_back(write_alloc(line, 0, WB_AROUND));
    run(4);
    force_commit.push_back(read_alloc(line, 0, 1'b1, 0, 0));
    run(60);
    if (t_state[0] != T_WAIT) fail("tracker left its wait before the B");
    if (ar_count != 0) fail("AR issued before the B");
    p_aw_ready = 100;
    wait_until_state(0, T_ARS, 200);

    // allocation in the cycle that the entry's B frees it
    force_commit.push_back(write_alloc(pool[7], 1, WB_AROUND));
    b_hold = 1'b1;
    wait_until_wb(1, W_SENT, 200);
    run(5);
    b_hold = 1'b0;
    for (int k = 0; k < 100 && due_event(EV_B) < 0; k++) step();
    force_commit.push_back(read_alloc(pool[7], 1, 1'b1, 1, 1));
    step();
    if (t_state[1] != T_ARP) fail("tracker waits for an entry freed in its allocation cycle");
    end_test("wait_partial");
  endtask

  // A forwarded entry outlives its B until every forward is read (DR-4).
  task automatic test_forward_hold();
    logic [LINE_W-1:0] line;
    begin_test("forward_hold");
    p_fwd_done = 0;
    b_hold     = 1'b1;
    line       = pool[2];
    force_commit.push_back(write_alloc(line, 1, WB_THROUGH));
    force_commit.push_back(read_forward(line, 1));
    force_commit.push_back(idle_commit());
    force_commit.push_back(read_forward(line, 1));
    wait_until_wb(1, W_SENT, 200);
    run(3);
    b_hold = 1'b0;
    wait_until_wb(1, W_BDONE, 200);
    run(30);
    if (w_state[1] != W_BDONE) fail("entry freed with forwards pending");
    p_fwd_done = 100;
    wait_until_wb(1, W_FREE, 50);

    // B in the same cycle as a forward to an entry with none pending
    force_commit.push_back(write_alloc(line, 2, WB_VICTIM));
    b_hold = 1'b1;
    wait_until_wb(2, W_SENT, 200);
    run(5);
    p_fwd_done = 0;
    b_hold     = 1'b0;
    for (int k = 0; k < 100 && due_event(EV_B) < 0; k++) step();
    force_commit.push_back(read_forward(line, 2));
    step();
    if (w_state[2] != W_BDONE || w_fwd[2] != 1) fail("forward and B in one cycle mishandled");
    run(10);
    p_fwd_done = 100;
    end_test("forward_hold");
  endtask

  // A failed fill answers with ERR and, with a way, invalidates it before the close.
  task automatic test_fill_error();
    begin_test("fill_error");
    p_rd_err = 100;
    force_commit.push_back(read_alloc(pool[3], 1, 1'b1, 2, -1));
    force_commit.push_back(read_merge(pool[3], 1));
    force_commit.push_back(read_alloc(pool[4], 2, 1'b0, 0, -1));
    p_in_ready = 0;
    wait_until_state(1, T_ERRP, 300);
    wait_until_state(2, T_FREE, 300);
    run(20);
    if (t_state[1] != T_ERRP) fail("tracker with a failed fill closed before its invalidate");
    p_in_ready = 100;
    wait_until_state(1, T_FREE, 300);
    if (err_op_count != 1) fail("one invalidate expected");
    p_wr_err = 100;
    force_commit.push_back(write_alloc(pool[5], 3, WB_THROUGH));
    end_test("fill_error");
  endtask

  // RANDOM TESTS
  task automatic test_random(string name, int cycles, bit crowd);
    begin_test(name);
    gen_on   = 1'b1;
    p_rd_err = 5;
    p_wr_err = 5;
    if (crowd) begin
      // Hold memory off until every tracker and entry is taken, then let it go.
      p_commit   = 90;
      p_ar_ready = 2;
      p_aw_ready = 2;
      p_fwd_done = 10;
      p_ret      = 5;
      run(cycles / 2);
      p_ar_ready = 60;
      p_aw_ready = 60;
      run(cycles / 2);
      if (max_trk_busy != TRACKERS) begin
        fail($sformatf("only %0d trackers busy at once", max_trk_busy));
      end
      if (max_wb_busy != WB_ENTRIES) begin
        fail($sformatf("only %0d entries busy at once", max_wb_busy));
      end
    end else begin
      run(cycles);
    end
    $display("  %0d AR, %0d AW, %0d fills, %0d merges, %0d forwards, peak %0d trackers %0d entries",
             ar_count, aw_count, fill_count, merge_count, fwd_count, max_trk_busy, max_wb_busy);
    $display(
        "  tracker field flops per cycle: %0.1f enabled, %0.2f toggled, of %0d, over %0d cycles",
        real'(load_enabled) / real'(load_cycles), real'(load_toggled) / real'(load_cycles),
        TRACKERS * FIELD_BITS, load_cycles);
    end_test(name);
  endtask

  // Reset in mid-traffic leaves everything free and the unit usable at once.
  task automatic test_reset_mid();
    begin_test("reset_mid");
    gen_on = 1'b1;
    run(500);
    do_reset();
    if (trk_free != '1 || wb_free != '1 || ar_valid || aw_valid || fill_valid || in_valid) begin
      fail("state left after reset");
    end
    force_commit.push_back(read_alloc(pool[6], 0, 1'b1, 1, -1));
    run(500);
    end_test("reset_mid");
  endtask

  // MAIN
  initial begin
    logic [LINE_W-1:0] salt;
    int                seed_value;
    seed_value = SEED;
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    salt = random_line();
    for (int k = 0; k < LINE_POOL; k++) begin
      pool[k] = salt ^ (LINE_W'(k / SET_POOL) << SET_W);
      pool[k][SET_W-1:0] = SET_W'(k % SET_POOL);
    end
    rst_n  = 1'b0;
    cycle  = 0;
    passed = 0;
    failed = 0;
    drive_idle();
    @(negedge clk);

    test_merge_four();
    test_wait_partial();
    test_forward_hold();
    test_fill_error();
    test_random("random_light", 5000, 1'b0);
    test_random("random_crowd", 8000, 1'b1);
    test_reset_mid();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
