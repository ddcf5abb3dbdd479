// Stash-port requester with credits, write data and completion capture, and a hint receiver.
module awl_stash_bfm
  import awl_pkg::*;
#(
    parameter int ST_CREDITS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // REQUEST AND WRITE DATA
    output logic                  o_sreq_valid,
    input  logic                  i_sreq_ready,
    output logic [    ADDR_W-1:0] o_sreq_addr,
    output logic [           1:0] o_sreq_opcode,
    output logic [     PID_W-1:0] o_sreq_pid,
    output logic [     SRC_W-1:0] o_sreq_src,
    output logic [    RTAG_W-1:0] o_sreq_tag,
    output logic                  o_sreq_hint,
    output logic [    CORE_W-1:0] o_sreq_core,
    output logic                  o_swd_valid,
    input  logic                  i_swd_ready,
    output logic [    BEAT_W-1:0] o_swd_data,
    output logic [BEAT_BYTES-1:0] o_swd_be,
    output logic                  o_swd_last,

    // COMPLETION
    input  logic              i_scmp_valid,
    output logic              o_scmp_ready,
    input  logic [ SRC_W-1:0] i_scmp_src,
    input  logic [RTAG_W-1:0] i_scmp_tag,
    input  logic [       1:0] i_scmp_status,

    // HINT
    input  logic              i_hint_valid,
    output logic              o_hint_ready,
    input  logic              i_hint_take,   // ready forced high by the testbench in this cycle
    input  logic [CORE_W-1:0] i_hint_core,
    input  logic [LINE_W-1:0] i_hint_line,

    input logic i_crd_st
);

  localparam int KEY_W = SRC_W + RTAG_W;
  localparam int KEYS = 1 << KEY_W;
  localparam int TAGS = 1 << RTAG_W;

  typedef struct {
    int unsigned           id;
    logic [1:0]            opcode;
    logic [ADDR_W-1:0]     addr;
    logic [PID_W-1:0]      pid;
    logic [SRC_W-1:0]      src;
    logic [RTAG_W-1:0]     tag;
    int                    tag_req;     // negative for any free tag
    logic                  hint;
    logic [CORE_W-1:0]     core;
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] be;
    int unsigned           gap;
    longint unsigned       sent_cycle;
  } req_t;

  typedef struct {
    logic [CORE_W-1:0] core;
    logic [LINE_W-1:0] line;
    longint unsigned   cycle;
  } hint_t;

  // KNOBS
  int unsigned cmp_stall_pct = 0;
  int unsigned hint_stall_pct = 0;
  bit hint_hold = 1'b0;  // hint ready held low
  int unsigned req_gap_pct = 0;
  int unsigned wd_gap_pct = 0;
  bit wd_same_cycle = 1'b1;
  int unsigned wd_lead = 0;  // cycles beat 0 of a write is presented ahead of its request
  int unsigned wd_lag = 0;  // cycles from a write's acceptance to its first beat
  bit full_be_as_given = 1'b0;  // full-line writes carry the caller's byte enables
  bit keep_results = 1'b1;

  // STATE
  int unsigned st_credits;
  req_t req_q[$];
  req_t wd_q[$];
  req_t pend[int unsigned];
  bit tag_busy[KEYS];
  int unsigned next_tag[1<<SRC_W];
  int unsigned next_id = 1;
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned last_id;  // id of the latest request queued, for tests
  /* verilator lint_on UNUSEDSIGNAL */
  req_t cur;
  int unsigned idle_cycles;
  int unsigned lead_left;  // cycles the picked request is still held back
  int unsigned wd_beat;
  bit in_reset;

  // RESULTS AND STATISTICS
  logic [1:0] res_status[int unsigned];
  bit res_done[int unsigned];
  hint_t hints[$];
  longint unsigned cycle;
  longint unsigned req_count;
  longint unsigned cmp_count;
  longint unsigned err_cmp_count;
  longint unsigned dropped;
  int unsigned error_count;
  string first_error = "";

  function automatic void note_error(input string msg);
    error_count++;
    if (error_count == 1) first_error = $sformatf("stash: %s", msg);
    $display("ERROR stash cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit has_data(input logic [1:0] opcode);
    return opcode == OPC_WRITE_FULL || opcode == OPC_WRITE_PART;
  endfunction

  function automatic int free_tag(input logic [SRC_W-1:0] src);
    for (int i = 0; i < TAGS; i++) begin
      int t;
      t = int'((next_tag[src] + i) % TAGS);
      if (!tag_busy[{src, RTAG_W'(t)}]) begin
        next_tag[src] = (next_tag[src] + 1) % TAGS;
        return t;
      end
    end
    return -1;
  endfunction

  // REQUEST TASKS

  // A negative tag takes any free tag of the source when the request is sent. Opcodes 0 and 3
  // are sent without data. The call only queues the request.
  task automatic send(input logic [1:0] opcode, input logic [ADDR_W-1:0] addr,
                      input logic [LINE_BITS-1:0] data, input logic [LINE_BYTES-1:0] be,
                      input logic [PID_W-1:0] pid, input logic [SRC_W-1:0] src, input int tag,
                      input logic hint, input logic [CORE_W-1:0] core, input int unsigned gap,
                      output int unsigned id);
    req_t r;
    while (!i_rst_n) @(posedge i_clk);
    r.id = next_id;
    r.opcode = opcode;
    r.addr = addr;
    r.pid = pid;
    r.src = src;
    r.tag = '0;
    r.tag_req = tag;
    r.hint = hint;
    r.core = core;
    r.data = data;
    r.be = (opcode == OPC_WRITE_PART || full_be_as_given) ? be : '1;
    r.gap = gap;
    r.sent_cycle = 0;
    id = next_id;
    next_id++;
    if (keep_results) res_done[id] = 1'b0;
    req_q.push_back(r);
  endtask

  task automatic stash_full(input logic [ADDR_W-1:0] addr, input logic [LINE_BITS-1:0] data,
                            input logic [PID_W-1:0] pid = '0, input logic hint = 1'b0,
                            input logic [CORE_W-1:0] core = '0, input logic [SRC_W-1:0] src = '0,
                            input int tag = -1);
    send(OPC_WRITE_FULL, addr, data, '1, pid, src, tag, hint, core, 0, last_id);
  endtask

  task automatic stash_part(input logic [ADDR_W-1:0] addr, input logic [LINE_BITS-1:0] data,
                            input logic [LINE_BYTES-1:0] be, input logic [PID_W-1:0] pid = '0,
                            input logic hint = 1'b0, input logic [CORE_W-1:0] core = '0,
                            input logic [SRC_W-1:0] src = '0, input int tag = -1);
    send(OPC_WRITE_PART, addr, data, be, pid, src, tag, hint, core, 0, last_id);
  endtask

  task automatic wait_done(input int unsigned id);
    while (!res_done[id]) @(posedge i_clk);
  endtask

  task automatic wait_idle();
    while (!idle()) @(posedge i_clk);
  endtask

  function automatic bit done(input int unsigned id);
    return res_done.exists(id) && res_done[id];
  endfunction

  function automatic logic [1:0] result_status(input int unsigned id);
    return res_status.exists(id) ? res_status[id] : 'x;
  endfunction

  function automatic bit idle();
    return req_q.size() == 0 && wd_q.size() == 0 && pend.size() == 0 && !o_sreq_valid &&
        lead_left == 0;
  endfunction

  function automatic int unsigned outstanding();
    return req_q.size() + pend.size() + ((o_sreq_valid || lead_left > 0) ? 1 : 0);
  endfunction

  function automatic int unsigned hint_count(input logic [CORE_W-1:0] core,
                                             input logic [LINE_W-1:0] line);
    int unsigned n;
    n = 0;
    foreach (hints[i]) if (hints[i].core == core && hints[i].line == line) n++;
    return n;
  endfunction

  function automatic void clear_stats();
    hints.delete();
    req_count = 0;
    cmp_count = 0;
    err_cmp_count = 0;
  endfunction

  // CLOCKED MODEL
  function automatic int tag_for(input req_t r);
    if (r.tag_req < 0) return free_tag(r.src);
    return tag_busy[{r.src, RTAG_W'(r.tag_req)}] ? -1 : r.tag_req;
  endfunction

  task automatic drop_all();
    dropped += longint'(pend.size()) + longint'(req_q.size());
    req_q.delete();
    wd_q.delete();
    pend.delete();
    for (int k = 0; k < KEYS; k++) tag_busy[k] = 1'b0;
  endtask

  task automatic take_completion();
    req_t r;
    int unsigned key;
    key = int'({i_scmp_src, i_scmp_tag});
    if (!pend.exists(key)) begin
      note_error($sformatf(
                 "completion for src %0d tag %0d with nothing outstanding", i_scmp_src, i_scmp_tag
                 ));
      return;
    end
    r = pend[key];
    pend.delete(key);
    tag_busy[key] = 1'b0;
    cmp_count++;
    if (i_scmp_status == STATUS_ERR) err_cmp_count++;
    if (keep_results) begin
      res_status[r.id] = i_scmp_status;
      res_done[r.id]   = 1'b1;
    end
  endtask

  task automatic step();
    int    tag;
    bit    presenting;
    bit    wd_presenting;
    bit data_due;
    bit with_request;
    hint_t h;
    cycle++;

    if (!i_rst_n) begin
      if (!in_reset) drop_all();
      in_reset = 1'b1;
      st_credits = 0;
      wd_beat = 0;
      idle_cycles = 0;
      lead_left = 0;
      o_sreq_valid <= 1'b0;
      o_swd_valid  <= 1'b0;
      o_scmp_ready <= 1'b0;
      o_hint_ready <= 1'b0;
      return;
    end
    in_reset = 1'b0;

    // credit returns
    if (i_crd_st) st_credits++;
    if (st_credits + (o_sreq_valid ? 1 : 0) > ST_CREDITS)
      note_error($sformatf("more than %0d ST credits", ST_CREDITS));

    // request handshake
    presenting = o_sreq_valid || lead_left > 0;
    if (o_sreq_valid && i_sreq_ready) begin
      cur.sent_cycle = cycle;
      pend[int'({cur.src, cur.tag})] = cur;
      req_count++;
      if (has_data(cur.opcode)) wd_q.push_back(cur);
      presenting = 1'b0;
    end

    // write data handshake
    wd_presenting = o_swd_valid;
    if (o_swd_valid && i_swd_ready) begin
      wd_presenting = 1'b0;
      if (wd_q.size() == 0) begin
        note_error("stash data accepted before its request");
      end else if (wd_beat == 1) begin
        void'(wd_q.pop_front());
        wd_beat = 0;
      end else begin
        wd_beat = 1;
      end
    end

    // completions and hints
    if (i_scmp_valid && o_scmp_ready) take_completion();
    if (i_hint_valid && (o_hint_ready || i_hint_take)) begin
      h.core  = i_hint_core;
      h.line  = i_hint_line;
      h.cycle = cycle;
      hints.push_back(h);
    end

    // next request
    if (!presenting) begin
      tag = -1;
      if (req_q.size() > 0 && st_credits > 0 && idle_cycles >= req_q[0].gap && $urandom_range(
              99
          ) >= req_gap_pct)
        tag = tag_for(req_q[0]);
      if (tag >= 0) begin
        cur = req_q.pop_front();
        cur.tag = RTAG_W'(tag);
        tag_busy[{cur.src, cur.tag}] = 1'b1;
        st_credits--;
        presenting  = 1'b1;
        idle_cycles = 0;
        o_sreq_addr <= cur.addr;
        o_sreq_opcode <= cur.opcode;
        o_sreq_pid <= cur.pid;
        o_sreq_src <= cur.src;
        o_sreq_tag <= cur.tag;
        o_sreq_hint <= cur.hint;
        o_sreq_core <= cur.core;
        if (has_data(cur.opcode) && wd_q.size() == 0 && !wd_presenting) lead_left = wd_lead;
      end else begin
        idle_cycles++;
      end
    end else if (lead_left > 0) begin
      lead_left--;
    end
    o_sreq_valid <= presenting && lead_left == 0;

    // next write data beat
    data_due = wd_q.size() > 0 && (wd_beat == 1 || cycle >= wd_q[0].sent_cycle + longint'(wd_lag));
    with_request = wd_same_cycle && wd_lag == 0 && wd_q.size() == 0 && presenting &&
        has_data(cur.opcode);
    if (!wd_presenting && $urandom_range(99) >= wd_gap_pct) begin
      if (data_due) begin
        wd_presenting = 1'b1;
        o_swd_data <= wd_q[0].data[wd_beat*BEAT_W+:BEAT_W];
        o_swd_be   <= wd_q[0].be[wd_beat*BEAT_BYTES+:BEAT_BYTES];
        o_swd_last <= wd_beat == 1;
      end else if (with_request) begin
        wd_presenting = 1'b1;
        o_swd_data <= cur.data[0+:BEAT_W];
        o_swd_be   <= cur.be[0+:BEAT_BYTES];
        o_swd_last <= 1'b0;
      end
    end
    o_swd_valid  <= wd_presenting;

    o_scmp_ready <= $urandom_range(99) >= cmp_stall_pct;
    o_hint_ready <= !hint_hold && $urandom_range(99) >= hint_stall_pct;
  endtask

  initial begin
    o_sreq_valid = 1'b0;
    o_swd_valid  = 1'b0;
    o_scmp_ready = 1'b0;
    o_hint_ready = 1'b0;
    forever begin
      @(posedge i_clk);
      step();
    end
  end

  // ASSERTIONS
  a_cmp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scmp_valid && !o_scmp_ready |=> i_scmp_valid &&
      $stable(
      {i_scmp_src, i_scmp_tag, i_scmp_status}
  ))
  else note_error("completion changed while stalled");

  a_hint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hint_valid && !o_hint_ready && !i_hint_take |=> i_hint_valid && $stable(
      {i_hint_core, i_hint_line}
  ))
  else note_error("hint changed while stalled");

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sreq_valid && !i_sreq_ready |=> o_sreq_valid && $stable(
      o_sreq_addr
  ))
  else note_error("request changed while stalled");

endmodule
