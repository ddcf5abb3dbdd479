// Core-port requester: credits, queued requests, write data and response capture.
module awl_core_bfm
  import awl_pkg::*;
#(
    parameter int RD_CREDITS = 16,
    parameter int WB_CREDITS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // REQUEST AND WRITE DATA
    output logic                  o_creq_valid,
    input  logic                  i_creq_ready,
    output logic [    ADDR_W-1:0] o_creq_addr,
    output logic [           1:0] o_creq_opcode,
    output logic [     PID_W-1:0] o_creq_pid,
    output logic [     SRC_W-1:0] o_creq_src,
    output logic [    RTAG_W-1:0] o_creq_tag,
    output logic                  o_cwd_valid,
    input  logic                  i_cwd_ready,
    output logic [    BEAT_W-1:0] o_cwd_data,
    output logic [BEAT_BYTES-1:0] o_cwd_be,
    output logic                  o_cwd_last,

    // RESPONSE AND COMPLETION
    input  logic              i_crsp_valid,
    output logic              o_crsp_ready,
    input  logic [BEAT_W-1:0] i_crsp_data,
    input  logic [ SRC_W-1:0] i_crsp_src,
    input  logic [RTAG_W-1:0] i_crsp_tag,
    input  logic [       1:0] i_crsp_status,
    input  logic              i_crsp_last,
    input  logic              i_ccmp_valid,
    output logic              o_ccmp_ready,
    input  logic [ SRC_W-1:0] i_ccmp_src,
    input  logic [RTAG_W-1:0] i_ccmp_tag,
    input  logic [       1:0] i_ccmp_status,

    // CREDIT RETURNS
    input logic i_crd_rd,
    input logic i_crd_wb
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
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] be;
    int unsigned           gap;         // idle cycles before it is presented
    longint unsigned       sent_cycle;
  } req_t;

  // KNOBS
  int unsigned rsp_stall_pct = 0;  // response ready low, percent of cycles
  int unsigned cmp_stall_pct = 0;
  int unsigned req_gap_pct = 0;  // idle cycle before a request
  int unsigned wd_gap_pct = 0;  // idle cycle before a data beat
  bit strict_order = 1'b0;  // send in call order across classes
  bit wd_same_cycle = 1'b1;  // beat 0 may go with its request
  int unsigned wd_lead = 0;  // cycles beat 0 of a write is presented ahead of its request
  int unsigned wd_lag = 0;  // cycles from a write's acceptance to its first beat
  bit full_be_as_given = 1'b0;  // full-line writes carry the caller's byte enables
  bit keep_results = 1'b1;
  int unsigned fast_limit = 100;  // latency, in cycles, below which a response counts as fast

  // STATE
  int unsigned rd_credits;
  int unsigned wb_credits;
  req_t rd_q[$];
  req_t wb_q[$];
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
  int unsigned rsp_beat;
  logic [KEY_W-1:0] rsp_key;
  logic [BEAT_W-1:0] rsp_low;
  logic [1:0] rsp_status;
  bit in_reset;

  // RESULTS AND STATISTICS
  logic [LINE_BITS-1:0] res_data[int unsigned];
  logic [1:0] res_status[int unsigned];
  bit res_done[int unsigned];
  longint unsigned cycle;
  longint unsigned req_count;
  longint unsigned rsp_lines;
  longint unsigned cmp_count;
  longint unsigned lat_sum;
  longint unsigned lat_max;
  longint unsigned dropped;
  int unsigned rsp_by_pid[PARTS];
  int unsigned fast_by_pid[PARTS];
  int unsigned err_rsp_count;
  int unsigned poison_rsp_count;
  int unsigned err_cmp_count;
  int unsigned error_count;
  string first_error = "";

  function automatic void note_error(input string msg);
    error_count++;
    if (error_count == 1) first_error = $sformatf("core: %s", msg);
    $display("ERROR core cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit is_write(input logic [1:0] opcode);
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

  // A negative tag takes any free tag of the source when the request is sent. The call only
  // queues the request.
  task automatic send(input logic [1:0] opcode, input logic [ADDR_W-1:0] addr,
                      input logic [LINE_BITS-1:0] data, input logic [LINE_BYTES-1:0] be,
                      input logic [PID_W-1:0] pid, input logic [SRC_W-1:0] src, input int tag,
                      input int unsigned gap, output int unsigned id);
    req_t r;
    while (!i_rst_n) @(posedge i_clk);
    r.id = next_id;
    r.opcode = opcode;
    r.addr = addr;
    r.pid = pid;
    r.src = src;
    r.tag = '0;
    r.tag_req = tag;
    r.data = data;
    r.be = (opcode == OPC_WRITE_PART || full_be_as_given) ? be : '1;
    r.gap = gap;
    r.sent_cycle = 0;
    id = next_id;
    next_id++;
    if (keep_results) res_done[id] = 1'b0;
    if (is_write(opcode)) wb_q.push_back(r);
    else rd_q.push_back(r);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, input logic [PID_W-1:0] pid = '0,
                      input logic [SRC_W-1:0] src = '0, input int tag = -1);
    send(OPC_READ, addr, '0, '0, pid, src, tag, 0, last_id);
  endtask

  task automatic write_full(input logic [ADDR_W-1:0] addr, input logic [LINE_BITS-1:0] data,
                            input logic [PID_W-1:0] pid = '0, input logic [SRC_W-1:0] src = '0,
                            input int tag = -1);
    send(OPC_WRITE_FULL, addr, data, '1, pid, src, tag, 0, last_id);
  endtask

  task automatic write_part(input logic [ADDR_W-1:0] addr, input logic [LINE_BITS-1:0] data,
                            input logic [LINE_BYTES-1:0] be, input logic [PID_W-1:0] pid = '0,
                            input logic [SRC_W-1:0] src = '0, input int tag = -1);
    send(OPC_WRITE_PART, addr, data, be, pid, src, tag, 0, last_id);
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

  function automatic logic [LINE_BITS-1:0] result_data(input int unsigned id);
    return res_data.exists(id) ? res_data[id] : 'x;
  endfunction

  function automatic logic [1:0] result_status(input int unsigned id);
    return res_status.exists(id) ? res_status[id] : 'x;
  endfunction

  function automatic bit idle();
    return rd_q.size() == 0 && wb_q.size() == 0 && wd_q.size() == 0 && pend.size() == 0 &&
        !o_creq_valid && lead_left == 0;
  endfunction

  function automatic int unsigned outstanding();
    return rd_q.size() + wb_q.size() + pend.size() + ((o_creq_valid || lead_left > 0) ? 1 : 0);
  endfunction

  function automatic int unsigned queued_reads();
    return rd_q.size();
  endfunction

  function automatic void clear_stats();
    rsp_lines = 0;
    cmp_count = 0;
    lat_sum = 0;
    lat_max = 0;
    req_count = 0;
    err_rsp_count = 0;
    poison_rsp_count = 0;
    err_cmp_count = 0;
    for (int p = 0; p < PARTS; p++) begin
      rsp_by_pid[p]  = 0;
      fast_by_pid[p] = 0;
    end
  endfunction

  function automatic void forget_results();
    res_data.delete();
    res_status.delete();
    res_done.delete();
  endfunction

  // ANSWER BOOKKEEPING
  function automatic void complete(input logic [KEY_W-1:0] key, input logic [LINE_BITS-1:0] data,
                                   input logic [1:0] status, input bit is_rsp);
    req_t r;
    longint unsigned latency;
    if (!pend.exists(int'(key))) begin
      note_error($sformatf(
                 "%s for src %0d tag %0d with nothing outstanding",
                 is_rsp ? "response" : "completion",
                 key[KEY_W-1:RTAG_W],
                 key[RTAG_W-1:0]
                 ));
      return;
    end
    r = pend[int'(key)];
    if (is_rsp == is_write(r.opcode)) begin
      note_error($sformatf(
                 "%s for src %0d tag %0d, which is a %s",
                 is_rsp ? "response" : "completion",
                 r.src,
                 r.tag,
                 is_rsp ? "write" : "read"
                 ));
    end
    pend.delete(int'(key));
    tag_busy[key] = 1'b0;
    latency = cycle - r.sent_cycle;
    if (keep_results) begin
      res_data[r.id]   = data;
      res_status[r.id] = status;
      res_done[r.id]   = 1'b1;
    end
    if (is_rsp) begin
      rsp_lines++;
      lat_sum += latency;
      if (latency > lat_max) lat_max = latency;
      rsp_by_pid[r.pid]++;
      if (latency < longint'(fast_limit)) fast_by_pid[r.pid]++;
      if (status == STATUS_ERR) err_rsp_count++;
      if (status == STATUS_POISON) poison_rsp_count++;
    end else begin
      cmp_count++;
      if (status == STATUS_ERR) err_cmp_count++;
    end
  endfunction

  // CLOCKED MODEL
  task automatic drop_all();
    dropped += longint'(pend.size()) + longint'(rd_q.size()) + longint'(wb_q.size());
    rd_q.delete();
    wb_q.delete();
    wd_q.delete();
    pend.delete();
    for (int k = 0; k < KEYS; k++) tag_busy[k] = 1'b0;
  endtask

  function automatic int tag_for(input req_t r);
    if (r.tag_req < 0) return free_tag(r.src);
    return tag_busy[{r.src, RTAG_W'(r.tag_req)}] ? -1 : r.tag_req;
  endfunction

  task automatic pick_request(output bit found);
    bit rd_ok;
    bit wb_ok;
    bit take_rd;
    int rd_tag;
    int wb_tag;
    rd_tag = -1;
    wb_tag = -1;
    if (rd_q.size() > 0 && rd_credits > 0 && idle_cycles >= rd_q[0].gap) rd_tag = tag_for(rd_q[0]);
    if (wb_q.size() > 0 && wb_credits > 0 && idle_cycles >= wb_q[0].gap) wb_tag = tag_for(wb_q[0]);
    rd_ok = rd_tag >= 0;
    wb_ok = wb_tag >= 0;
    if (strict_order && rd_q.size() > 0 && wb_q.size() > 0) begin
      if (rd_q[0].id < wb_q[0].id) wb_ok = 1'b0;
      else rd_ok = 1'b0;
    end
    found = rd_ok || wb_ok;
    if (!found) return;
    take_rd = rd_ok && (!wb_ok || rd_q[0].id < wb_q[0].id);
    if (take_rd) begin
      cur = rd_q.pop_front();
      cur.tag = RTAG_W'(rd_tag);
      rd_credits--;
    end else begin
      cur = wb_q.pop_front();
      cur.tag = RTAG_W'(wb_tag);
      wb_credits--;
    end
    tag_busy[{cur.src, cur.tag}] = 1'b1;
  endtask

  task automatic step();
    bit presenting;
    bit wd_presenting;
    bit found;
    bit data_due;
    bit with_request;
    logic [KEY_W-1:0] key;
    cycle++;

    if (!i_rst_n) begin
      if (!in_reset) drop_all();
      in_reset = 1'b1;
      rd_credits = 0;
      wb_credits = 0;
      wd_beat = 0;
      rsp_beat = 0;
      idle_cycles = 0;
      lead_left = 0;
      o_creq_valid <= 1'b0;
      o_cwd_valid  <= 1'b0;
      o_crsp_ready <= 1'b0;
      o_ccmp_ready <= 1'b0;
      return;
    end
    in_reset = 1'b0;

    // credit returns
    if (i_crd_rd) rd_credits++;
    if (i_crd_wb) wb_credits++;
    if (rd_credits + ((o_creq_valid && !is_write(cur.opcode)) ? 1 : 0) > RD_CREDITS)
      note_error($sformatf("more than %0d RD credits", RD_CREDITS));
    if (wb_credits + ((o_creq_valid && is_write(cur.opcode)) ? 1 : 0) > WB_CREDITS)
      note_error($sformatf("more than %0d WB credits", WB_CREDITS));

    // request handshake
    presenting = o_creq_valid || lead_left > 0;
    if (o_creq_valid && i_creq_ready) begin
      cur.sent_cycle = cycle;
      pend[int'({cur.src, cur.tag})] = cur;
      req_count++;
      if (is_write(cur.opcode)) wd_q.push_back(cur);
      presenting = 1'b0;
    end

    // write data handshake
    wd_presenting = o_cwd_valid;
    if (o_cwd_valid && i_cwd_ready) begin
      wd_presenting = 1'b0;
      if (wd_q.size() == 0) begin
        note_error("write data accepted before its request");
      end else if (wd_beat == 1) begin
        void'(wd_q.pop_front());
        wd_beat = 0;
      end else begin
        wd_beat = 1;
      end
    end

    // response beats
    if (i_crsp_valid && o_crsp_ready) begin
      key = {i_crsp_src, i_crsp_tag};
      if (rsp_beat == 0) begin
        if (i_crsp_last) note_error("response beat 0 has last set");
        rsp_key = key;
        rsp_low = i_crsp_data;
        rsp_status = i_crsp_status;
        rsp_beat = 1;
      end else begin
        if (key != rsp_key) note_error("beats of two responses interleaved");
        if (!i_crsp_last) note_error("response beat 1 has last clear");
        if (i_crsp_status != rsp_status) note_error("response status differs between beats");
        complete(rsp_key, {i_crsp_data, rsp_low}, rsp_status, 1'b1);
        rsp_beat = 0;
      end
    end

    // completions
    if (i_ccmp_valid && o_ccmp_ready) begin
      complete({i_ccmp_src, i_ccmp_tag}, '0, i_ccmp_status, 1'b0);
    end

    // next request
    if (!presenting) begin
      found = 1'b0;
      if ($urandom_range(99) >= req_gap_pct) pick_request(found);
      if (found) begin
        presenting  = 1'b1;
        idle_cycles = 0;
        o_creq_addr <= cur.addr;
        o_creq_opcode <= cur.opcode;
        o_creq_pid <= cur.pid;
        o_creq_src <= cur.src;
        o_creq_tag <= cur.tag;
        if (is_write(cur.opcode) && wd_q.size() == 0 && !wd_presenting) lead_left = wd_lead;
      end else begin
        idle_cycles++;
      end
    end else if (lead_left > 0) begin
      lead_left--;
    end
    o_creq_valid <= presenting && lead_left == 0;

    // next write data beat
    data_due = wd_q.size() > 0 && (wd_beat == 1 || cycle >= wd_q[0].sent_cycle + longint'(wd_lag));
    with_request = wd_same_cycle && wd_lag == 0 && wd_q.size() == 0 && presenting &&
        is_write(cur.opcode);
    if (!wd_presenting && $urandom_range(99) >= wd_gap_pct) begin
      if (data_due) begin
        wd_presenting = 1'b1;
        o_cwd_data <= wd_q[0].data[wd_beat*BEAT_W+:BEAT_W];
        o_cwd_be   <= wd_q[0].be[wd_beat*BEAT_BYTES+:BEAT_BYTES];
        o_cwd_last <= wd_beat == 1;
      end else if (with_request) begin
        wd_presenting = 1'b1;
        o_cwd_data <= cur.data[0+:BEAT_W];
        o_cwd_be   <= cur.be[0+:BEAT_BYTES];
        o_cwd_last <= 1'b0;
      end
    end
    o_cwd_valid  <= wd_presenting;

    // ready for the next cycle
    o_crsp_ready <= $urandom_range(99) >= rsp_stall_pct;
    o_ccmp_ready <= $urandom_range(99) >= cmp_stall_pct;
  endtask

  initial begin
    o_creq_valid = 1'b0;
    o_cwd_valid  = 1'b0;
    o_crsp_ready = 1'b0;
    o_ccmp_ready = 1'b0;
    forever begin
      @(posedge i_clk);
      step();
    end
  end

  // ASSERTIONS
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crsp_valid && !o_crsp_ready |=> i_crsp_valid &&
      $stable(
      {i_crsp_data, i_crsp_src, i_crsp_tag, i_crsp_status, i_crsp_last}
  ))
  else note_error("response changed while stalled");

  a_cmp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ccmp_valid && !o_ccmp_ready |=> i_ccmp_valid &&
      $stable(
      {i_ccmp_src, i_ccmp_tag, i_ccmp_status}
  ))
  else note_error("completion changed while stalled");

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_creq_valid && !i_creq_ready |=> o_creq_valid && $stable(
      o_creq_addr
  ))
  else note_error("request changed while stalled");

endmodule
