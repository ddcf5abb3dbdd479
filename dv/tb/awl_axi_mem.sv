// AXI4 slave memory holding a sparse line image, with latency, reordering, interleaving and stalls.
module awl_axi_mem
  import awl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WRITE ADDRESS
    input  logic [ AXI_ID_W-1:0] i_axi_awid,
    input  logic [   ADDR_W-1:0] i_axi_awaddr,
    input  logic [AXI_LEN_W-1:0] i_axi_awlen,
    input  logic [          2:0] i_axi_awsize,
    input  logic [          1:0] i_axi_awburst,
    input  logic                 i_axi_awlock,
    input  logic [          3:0] i_axi_awcache,
    input  logic [          2:0] i_axi_awprot,
    input  logic [          3:0] i_axi_awqos,
    input  logic                 i_axi_awvalid,
    output logic                 o_axi_awready,

    // WRITE DATA AND RESPONSE
    input  logic [    BEAT_W-1:0] i_axi_wdata,
    input  logic [BEAT_BYTES-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    output logic [  AXI_ID_W-1:0] o_axi_bid,
    output logic [           1:0] o_axi_bresp,
    output logic                  o_axi_bvalid,
    input  logic                  i_axi_bready,

    // READ ADDRESS
    input  logic [ AXI_ID_W-1:0] i_axi_arid,
    input  logic [   ADDR_W-1:0] i_axi_araddr,
    input  logic [AXI_LEN_W-1:0] i_axi_arlen,
    input  logic [          2:0] i_axi_arsize,
    input  logic [          1:0] i_axi_arburst,
    input  logic                 i_axi_arlock,
    input  logic [          3:0] i_axi_arcache,
    input  logic [          2:0] i_axi_arprot,
    input  logic [          3:0] i_axi_arqos,
    input  logic                 i_axi_arvalid,
    output logic                 o_axi_arready,

    // READ DATA
    output logic [AXI_ID_W-1:0] o_axi_rid,
    output logic [  BEAT_W-1:0] o_axi_rdata,
    output logic [         1:0] o_axi_rresp,
    output logic                o_axi_rlast,
    output logic                o_axi_rvalid,
    input  logic                i_axi_rready
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    int unsigned          uid;
    logic [AXI_ID_W-1:0]  id;
    logic [LINE_W-1:0]    line;
    longint unsigned      ready_at;
    int unsigned          beat;      // next beat to send
    logic [LINE_BITS-1:0] data;
    bit                   err;
  } rburst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   line;
  } aw_t;

  typedef struct {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    int unsigned         uid;
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   line;
    longint unsigned     ready_at;
    bit                  err;
  } bresp_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    longint unsigned   cycle;
  } log_t;

  // KNOBS
  int unsigned rd_latency = 20;  // AR to first R beat, cycles
  int unsigned wr_latency = 4;  // last W to B, cycles
  int unsigned lat_jitter = 0;  // extra random latency, 0 to this many cycles
  bit reorder = 1'b0;  // pick among ready IDs at random, else oldest first
  bit interleave = 1'b0;  // beats of different IDs may interleave
  bit first_beats_first = 1'b0;  // with interleave, first beats of other IDs before second beats
  int unsigned ar_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned r_stall_pct = 0;
  int unsigned b_stall_pct = 0;
  bit hold_ar = 1'b0;
  bit hold_aw = 1'b0;
  bit hold_w = 1'b0;
  bit hold_r = 1'b0;
  bit hold_r_lines[logic [LINE_W-1:0]];  // R held for these lines alone
  bit hold_b = 1'b0;
  bit r_scripted = 1'b0;  // R beats only in the order of r_script
  logic [LINE_W-1:0] r_script[$];  // one entry per beat, the line of its burst

  // IMAGE AND ERROR LINES
  logic [LINE_BITS-1:0] image[logic [LINE_W-1:0]];
  bit rd_err_lines[logic [LINE_W-1:0]];
  bit rd_err_first_lines[logic [LINE_W-1:0]];  // RRESP error on the first beat alone
  bit wr_err_lines[logic [LINE_W-1:0]];

  // IN FLIGHT
  rburst_t rq[$];
  aw_t aw_q[$];
  wbeat_t w_q[$];
  bresp_t bq[$];
  int unsigned wr_inflight[logic [LINE_W-1:0]];
  int unsigned next_uid = 1;
  int unsigned r_uid;
  int unsigned b_uid;
  bit in_reset;

  // STATISTICS
  longint unsigned cycle;
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned r_beats;
  longint unsigned r_bursts;
  longint unsigned w_bursts;
  longint unsigned b_count;
  int unsigned line_writes[logic [LINE_W-1:0]];
  int unsigned line_reads[logic [LINE_W-1:0]];
  log_t ar_log[$];
  log_t aw_log[$];
  log_t b_log[$];
  bit keep_logs = 1'b1;
  int unsigned error_count;
  string first_error = "";

  function automatic void note_error(input string msg);
    error_count++;
    if (error_count == 1) first_error = $sformatf("memory: %s", msg);
    $display("ERROR memory cycle %0d: %s", cycle, msg);
  endfunction

  // IMAGE ACCESS
  function automatic logic [LINE_BITS-1:0] init_pattern(input logic [LINE_W-1:0] line);
    /* verilator no_inline_task */
    logic [LINE_BITS-1:0] data;
    for (int w = 0; w < WORDS; w++) data[w*64+:64] = {16'hA5C3 ^ 16'(w), line, 6'(w)};
    return data;
  endfunction

  function automatic logic [LINE_BITS-1:0] peek_line(input logic [LINE_W-1:0] line);
    if (image.exists(line)) return image[line];
    return init_pattern(line);
  endfunction

  function automatic void poke_line(input logic [LINE_W-1:0] line,
                                    input logic [LINE_BITS-1:0] data);
    image[line] = data;
  endfunction

  function automatic int unsigned writes_of(input logic [LINE_W-1:0] line);
    return line_writes.exists(line) ? line_writes[line] : 0;
  endfunction

  function automatic int unsigned reads_of(input logic [LINE_W-1:0] line);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  function automatic bit write_pending(input logic [LINE_W-1:0] line);
    return wr_inflight.exists(line);
  endfunction

  function automatic void inject_rd_error(input logic [LINE_W-1:0] line, input bit on);
    if (on) rd_err_lines[line] = 1'b1;
    else if (rd_err_lines.exists(line)) rd_err_lines.delete(line);
  endfunction

  function automatic void inject_wr_error(input logic [LINE_W-1:0] line, input bit on);
    if (on) wr_err_lines[line] = 1'b1;
    else if (wr_err_lines.exists(line)) wr_err_lines.delete(line);
  endfunction

  function automatic bit idle();
    return rq.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && bq.size() == 0 &&
        !o_axi_rvalid && !o_axi_bvalid;
  endfunction

  function automatic int unsigned reads_in_flight();
    return rq.size();
  endfunction

  function automatic void clear_stats();
    ar_count = 0;
    aw_count = 0;
    r_beats  = 0;
    r_bursts = 0;
    w_bursts = 0;
    b_count  = 0;
    ar_log.delete();
    aw_log.delete();
    b_log.delete();
  endfunction

  // CHECKS
  function automatic void check_burst(
      input string channel, input logic [ADDR_W-1:0] addr, input logic [AXI_LEN_W-1:0] len,
      input logic [2:0] size, input logic [1:0] burst, input logic lock, input logic [3:0] cache,
      input logic [2:0] prot, input logic [3:0] qos);
    if (len != AXI_LEN_LINE) note_error($sformatf("%s length %0d", channel, len));
    if (size != AXI_SIZE_BEAT) note_error($sformatf("%s size %0d", channel, size));
    if (burst != AXI_BURST_INCR) note_error($sformatf("%s burst type %0d", channel, burst));
    if (addr[OFFSET_W-1:0] != '0) note_error($sformatf("%s address %h not aligned", channel, addr));
    if (lock || prot != '0 || qos != '0)
      note_error($sformatf("%s lock, prot or qos not zero", channel));
    if (cache != AXI_CACHE_ATTR) note_error($sformatf("%s cache %b", channel, cache));
  endfunction

  function automatic longint unsigned due(input int unsigned latency);
    longint unsigned extra;
    extra = (lat_jitter > 0) ? longint'($urandom_range(lat_jitter)) : 0;
    return cycle + longint'(latency) + extra;
  endfunction

  // R and B SELECTION

  // Only the oldest burst of an ID is eligible, so bursts of one ID keep their order.
  function automatic int pick_r();
    int cand[$];
    int first[$];
    bit seen[1<<AXI_ID_W];
    if (r_scripted) return pick_scripted();
    if (!interleave) begin
      foreach (rq[i]) if (rq[i].beat == 1) return i;
    end
    foreach (rq[i]) begin
      if (!seen[rq[i].id]) begin
        seen[rq[i].id] = 1'b1;
        if (rq[i].ready_at <= cycle && !hold_r_lines.exists(rq[i].line)) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    if (first_beats_first) begin
      foreach (cand[k]) if (rq[cand[k]].beat == 0) first.push_back(cand[k]);
      if (first.size() > 0) cand = first;
    end
    if (reorder) return cand[$urandom_range(cand.size()-1)];
    return cand[0];
  endfunction

  // The head of the script is sent once its burst is the oldest of its ID and its latency is over.
  function automatic int pick_scripted();
    bit seen[1<<AXI_ID_W];
    if (r_script.size() == 0) return -1;
    foreach (rq[i]) begin
      if (!seen[rq[i].id] && rq[i].line == r_script[0]) begin
        if (rq[i].ready_at > cycle) return -1;
        void'(r_script.pop_front());
        return i;
      end
      seen[rq[i].id] = 1'b1;
    end
    return -1;
  endfunction

  function automatic int pick_b();
    int cand[$];
    bit seen[1<<AXI_ID_W];
    foreach (bq[i]) begin
      if (!seen[bq[i].id]) begin
        seen[bq[i].id] = 1'b1;
        if (bq[i].ready_at <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    if (reorder) return cand[$urandom_range(cand.size()-1)];
    return cand[0];
  endfunction

  function automatic int find_r(input int unsigned uid);
    foreach (rq[i]) if (rq[i].uid == uid) return i;
    return -1;
  endfunction

  function automatic int find_b(input int unsigned uid);
    foreach (bq[i]) if (bq[i].uid == uid) return i;
    return -1;
  endfunction

  // CLOCKED MODEL
  task automatic accept_ar();
    rburst_t r;
    log_t entry;
    check_burst("AR", i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst, i_axi_arlock,
                i_axi_arcache, i_axi_arprot, i_axi_arqos);
    r.uid = next_uid++;
    r.id = i_axi_arid;
    r.line = i_axi_araddr[ADDR_W-1:OFFSET_W];
    r.ready_at = due(rd_latency);
    r.beat = 0;
    r.data = '0;
    r.err = rd_err_lines.exists(r.line);
    if (wr_inflight.exists(r.line))
      note_error($sformatf("AR for line %h while its write is unanswered", r.line));
    rq.push_back(r);
    ar_count++;
    line_reads[r.line] = reads_of(r.line) + 1;
    if (keep_logs) begin
      entry.line  = r.line;
      entry.cycle = cycle;
      ar_log.push_back(entry);
    end
  endtask

  task automatic accept_aw();
    aw_t  a;
    log_t entry;
    check_burst("AW", i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst, i_axi_awlock,
                i_axi_awcache, i_axi_awprot, i_axi_awqos);
    a.id   = i_axi_awid;
    a.line = i_axi_awaddr[ADDR_W-1:OFFSET_W];
    if (wr_inflight.exists(a.line))
      note_error($sformatf("second write to line %h before the first is answered", a.line));
    wr_inflight[a.line] = 1;
    aw_q.push_back(a);
    aw_count++;
    if (keep_logs) begin
      entry.line  = a.line;
      entry.cycle = cycle;
      aw_log.push_back(entry);
    end
  endtask

  // A write is applied to the image once its AW and both W beats have arrived. A write with an
  // injected BRESP error leaves the image as it was.
  task automatic assemble_writes();
    aw_t a;
    wbeat_t beat0;
    wbeat_t beat1;
    bresp_t b;
    logic [LINE_BITS-1:0] data;
    while (aw_q.size() > 0 && w_q.size() >= 2) begin
      a = aw_q.pop_front();
      beat0 = w_q.pop_front();
      beat1 = w_q.pop_front();
      if (beat0.last) note_error($sformatf("WLAST on beat 1 of the write to line %h", a.line));
      if (!beat1.last) note_error($sformatf("no WLAST on beat 2 of the write to line %h", a.line));
      b.uid = next_uid++;
      b.id = a.id;
      b.line = a.line;
      b.ready_at = due(wr_latency);
      b.err = wr_err_lines.exists(a.line);
      if (!b.err) begin
        data = peek_line(a.line);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (beat0.strb[i]) data[i*8+:8] = beat0.data[i*8+:8];
          if (beat1.strb[i]) data[BEAT_W+i*8+:8] = beat1.data[i*8+:8];
        end
        image[a.line] = data;
        line_writes[a.line] = writes_of(a.line) + 1;
      end
      w_bursts++;
      bq.push_back(b);
    end
  endtask

  task automatic step();
    wbeat_t w;
    log_t   entry;
    int     i;
    bit     beat_err;
    cycle++;

    if (!i_rst_n) begin
      if (!in_reset) begin
        rq.delete();
        aw_q.delete();
        w_q.delete();
        bq.delete();
        wr_inflight.delete();
      end
      in_reset = 1'b1;
      r_uid = 0;
      b_uid = 0;
      o_axi_arready <= 1'b0;
      o_axi_awready <= 1'b0;
      o_axi_wready  <= 1'b0;
      o_axi_rvalid  <= 1'b0;
      o_axi_bvalid  <= 1'b0;
      return;
    end
    in_reset = 1'b0;

    // read data handshake, before AR so that a read and a write of the same line are ordered
    if (o_axi_rvalid && i_axi_rready) begin
      i = find_r(r_uid);
      r_beats++;
      if (rq[i].beat == 0) begin
        rq[i].beat = 1;
      end else begin
        rq.delete(i);
        r_bursts++;
      end
      r_uid = 0;
    end

    if (i_axi_arvalid && o_axi_arready) accept_ar();
    if (i_axi_awvalid && o_axi_awready) accept_aw();
    if (i_axi_wvalid && o_axi_wready) begin
      w.data = i_axi_wdata;
      w.strb = i_axi_wstrb;
      w.last = i_axi_wlast;
      w_q.push_back(w);
    end
    assemble_writes();

    // write response handshake
    if (o_axi_bvalid && i_axi_bready) begin
      i = find_b(b_uid);
      wr_inflight.delete(bq[i].line);
      if (keep_logs) begin
        entry.line  = bq[i].line;
        entry.cycle = cycle;
        b_log.push_back(entry);
      end
      bq.delete(i);
      b_count++;
      b_uid = 0;
    end

    // next read beat
    if (r_uid == 0 && !hold_r && $urandom_range(99) >= r_stall_pct) begin
      i = pick_r();
      if (i >= 0) begin
        if (rq[i].beat == 0) rq[i].data = peek_line(rq[i].line);
        r_uid = rq[i].uid;
        o_axi_rid   <= rq[i].id;
        o_axi_rdata <= rq[i].data[rq[i].beat*BEAT_W+:BEAT_W];
        beat_err = rq[i].err || (rq[i].beat == 0 && rd_err_first_lines.exists(rq[i].line));
        o_axi_rresp <= beat_err ? RESP_SLVERR : AXI_RESP_OKAY;
        o_axi_rlast <= rq[i].beat == 1;
      end
    end
    o_axi_rvalid <= r_uid != 0;

    // next write response
    if (b_uid == 0 && !hold_b && $urandom_range(99) >= b_stall_pct) begin
      i = pick_b();
      if (i >= 0) begin
        b_uid = bq[i].uid;
        o_axi_bid   <= bq[i].id;
        o_axi_bresp <= bq[i].err ? RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
    o_axi_bvalid  <= b_uid != 0;

    o_axi_arready <= !hold_ar && $urandom_range(99) >= ar_stall_pct;
    o_axi_awready <= !hold_aw && $urandom_range(99) >= aw_stall_pct;
    o_axi_wready  <= !hold_w && $urandom_range(99) >= w_stall_pct;
  endtask

  initial begin
    o_axi_arready = 1'b0;
    o_axi_awready = 1'b0;
    o_axi_wready  = 1'b0;
    o_axi_rvalid  = 1'b0;
    o_axi_bvalid  = 1'b0;
    forever begin
      @(posedge i_clk);
      step();
    end
  end

  // ASSERTIONS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid &&
      $stable(
      {i_axi_arid, i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst}
  ))
  else note_error("AR changed while stalled");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid &&
      $stable(
      {i_axi_awid, i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst}
  ))
  else note_error("AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid &&
      $stable(
      {i_axi_wdata, i_axi_wstrb, i_axi_wlast}
  ))
  else note_error("W changed while stalled");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid && $stable(
      {o_axi_rid, o_axi_rdata}
  ))
  else note_error("R changed while stalled");

endmodule
