// Formal harness: the write-back entries and the memory port, with a line store stand-in.
module awl_formal_wb
  import awl_pkg::*;
  import awl_mshr_pkg::*;
#(
    parameter int TRACKERS   = 4,
    parameter int WB_ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE CHOICES OF THE TAG PIPELINE
    input commit_t i_commit,

    // FREE CHOICES OF THE DATA BANKS
    input logic                i_ready_valid,
    input logic [WB_IDX_W-1:0] i_ready_idx,
    input logic                i_fwd_done_valid,
    input logic [WB_IDX_W-1:0] i_fwd_done_idx,

    // FREE CHOICES OF THE MEMORY
    input logic                i_axi_awready,
    input logic                i_axi_wready,
    input logic                i_axi_bvalid,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [         1:0] i_axi_bresp
);

  localparam int ENTRY_W = $clog2(WB_ENTRIES);
  localparam int QUEUE_W = $clog2(WB_ENTRIES + 1);
  localparam int BEATS_IN_FLIGHT = 4;  // W output, two skid slots and the line store read

  // WRITE-BACK ENTRIES
  logic [WB_ENTRIES-1:0]             wb_free;
  logic [    MAX_WB-1:0]             wb_busy;
  logic [    MAX_WB-1:0][LINE_W-1:0] wb_line;
  logic                              aw_valid;
  logic                              aw_ready;
  logic [  WB_IDX_W-1:0]             aw_wb;
  logic [    LINE_W-1:0]             aw_line;
  logic                              b_valid;
  logic [  WB_IDX_W-1:0]             b_wb;
  logic                              b_err;

  /* verilator lint_off PINCONNECTEMPTY */
  awl_mshr_wb #(
      .WB_ENTRIES(WB_ENTRIES)
  ) u_wb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (i_commit),
      .i_lk_valid      (1'b0),
      .i_lk_line       ('0),
      .o_lk_hit        (),
      .o_lk_idx        (),
      .o_lk_fwd_ok     (),
      .o_free          (wb_free),
      .o_evt_free      (),
      .o_busy          (wb_busy),
      .o_line          (wb_line),
      .o_release       (),
      .o_aw_valid      (aw_valid),
      .i_aw_ready      (aw_ready),
      .o_aw_wb         (aw_wb),
      .o_aw_line       (aw_line),
      .i_b_valid       (b_valid),
      .i_b_wb          (b_wb),
      .i_b_err         (b_err),
      .i_ready_valid   (i_ready_valid),
      .i_ready_idx     (i_ready_idx),
      .i_fwd_done_valid(i_fwd_done_valid),
      .i_fwd_done_idx  (i_fwd_done_idx),
      .o_wr_err        (),
      .o_wr_err_line   ()
  );

  // MEMORY PORT
  logic [AXI_ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic                awvalid;
  logic [  BEAT_W-1:0] wdata;
  logic                wlast;
  logic                wvalid;
  logic                bready;
  logic                ls_rd_valid;
  logic [WB_IDX_W-1:0] ls_rd_idx;
  logic                ls_rd_beat;
  logic [  BEAT_W-1:0] ls_rdata;

  awl_axi #(
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_axi_awid       (awid),
      .o_axi_awaddr     (awaddr),
      .o_axi_awlen      (),
      .o_axi_awsize     (),
      .o_axi_awburst    (),
      .o_axi_awlock     (),
      .o_axi_awcache    (),
      .o_axi_awprot     (),
      .o_axi_awqos      (),
      .o_axi_awvalid    (awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_wdata      (wdata),
      .o_axi_wstrb      (),
      .o_axi_wlast      (wlast),
      .o_axi_wvalid     (wvalid),
      .i_axi_wready     (i_axi_wready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (bready),
      .o_axi_arid       (),
      .o_axi_araddr     (),
      .o_axi_arlen      (),
      .o_axi_arsize     (),
      .o_axi_arburst    (),
      .o_axi_arlock     (),
      .o_axi_arcache    (),
      .o_axi_arprot     (),
      .o_axi_arqos      (),
      .o_axi_arvalid    (),
      .i_axi_arready    (1'b0),
      .i_axi_rid        ('0),
      .i_axi_rdata      ('0),
      .i_axi_rresp      ('0),
      .i_axi_rlast      (1'b0),
      .i_axi_rvalid     (1'b0),
      .o_axi_rready     (),
      .i_ar_valid       (1'b0),
      .o_ar_ready       (),
      .i_ar_trk         ('0),
      .i_ar_line        ('0),
      .i_aw_valid       (aw_valid),
      .o_aw_ready       (aw_ready),
      .i_aw_wb          (aw_wb),
      .i_aw_line        (aw_line),
      .o_r_valid        (),
      .o_r_id           (),
      .o_r_beat         (),
      .o_r_data         (),
      .i_fill_buf_busy  ('0),
      .o_fill_done_valid(),
      .o_fill_done_trk  (),
      .o_fill_done_buf  (),
      .o_fill_done_err  (),
      .o_ls_rd_valid    (ls_rd_valid),
      .o_ls_rd_idx      (ls_rd_idx),
      .o_ls_rd_beat     (ls_rd_beat),
      .i_ls_rdata       (ls_rdata),
      .i_ls_rstrb       ('1),
      .o_b_valid        (b_valid),
      .o_b_wb           (b_wb),
      .o_b_err          (b_err)
  );

  // ENVIRONMENT
  // The entries are driven by free commits, so the issue port is idle.
  awl_formal_env #(
      .SETS      (4),
      .WAYS      (4),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_env (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_valid   (1'b0),
      .i_issue_op      ('0),
      .i_init_done     (1'b1),
      .i_tag_bank_stall('0),
      .o_history_valid (),
      .o_history_mt    (),
      .o_history_line  (),
      .o_history_set   (),
      .i_commit        (i_commit),
      .i_trk_free      ('1),
      .i_wb_free       (wb_free),
      .i_awvalid       (awvalid),
      .i_awready       (i_axi_awready),
      .i_awid          (awid),
      .i_awaddr        (awaddr),
      .i_wvalid        (wvalid),
      .i_wready        (i_axi_wready),
      .i_wlast         (wlast),
      .i_bvalid        (i_axi_bvalid),
      .i_bready        (bready),
      .i_bid           (i_axi_bid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LINE STORE
  // Each beat reads back as its entry and beat number, so W shows which entry it carries.
  logic [WB_IDX_W-1:0] store_idx_r;
  logic                store_beat_r;

  always_ff @(posedge i_clk) begin
    if (ls_rd_valid) begin
      store_idx_r  <= ls_rd_idx;
      store_beat_r <= ls_rd_beat;
    end
  end

  assign ls_rdata = BEAT_W'({store_idx_r, store_beat_r});

  // COMMITS
  // The tag pipeline's rules, asserted by awl_mshr_wb (p_alloc_free, p_one_entry_per_line,
  // p_forward_legal, p_forward_count_range).
  logic                  live;
  logic [WB_ENTRIES-1:0] same_line;
  logic [   ENTRY_W-1:0] alloc_idx;
  logic [   ENTRY_W-1:0] ref_idx;

  assign live = i_commit.valid && !i_commit.ret;
  assign alloc_idx = i_commit.wb[ENTRY_W-1:0];
  assign ref_idx = i_commit.wb_ref[ENTRY_W-1:0];

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      same_line[e] = wb_busy[e] && (wb_line[e] == i_commit.wb_line);
    end
  end

  always_comb begin
    if (live && i_commit.wb_alloc) begin
      assume (32'(i_commit.wb) < WB_ENTRIES);
      assume (wb_free[alloc_idx]);
      assume (same_line == '0);
    end
    if (live && i_commit.wb_fwd) begin
      assume (32'(i_commit.wb_ref) < WB_ENTRIES);
      assume (wb_busy[i_commit.wb_ref] && (wb_line[i_commit.wb_ref] == i_commit.op.line));
      assume (u_wb.kind_r[ref_idx] != WB_AROUND);
      assume (u_wb.fwd_r[ref_idx] != '1);
    end
  end

  // DATA BANKS
  // The line store reports each entry's data once, and a forward read only while one is owed
  // (asserted by awl_mshr_wb as p_ready_expected and p_forward_count_positive).
  always_comb begin
    if (i_ready_valid) begin
      assume (32'(i_ready_idx) < WB_ENTRIES);
      assume (u_wb.state_r[i_ready_idx[ENTRY_W-1:0]] == ENTRY_DATA_WAIT);
    end
    if (i_fwd_done_valid) begin
      assume (32'(i_fwd_done_idx) < WB_ENTRIES);
      assume (u_wb.fwd_r[i_fwd_done_idx[ENTRY_W-1:0]] != '0);
    end
  end

  // MEMORY
  // B comes once per burst, after its last W beat, in any order and after any delay.
  logic [WB_ENTRIES-1:0] b_owed_r;
  logic                  w_done;
  logic                  b_take;

  assign w_done = wvalid && i_axi_wready && wlast;
  assign b_take = i_axi_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_owed_r <= '0;
    end else begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (w_done && (u_env.u_check.w_entry == ENTRY_W'(e))) begin
          b_owed_r[e] <= 1'b1;
        end else if (b_take && (i_axi_bid == AXI_ID_W'(e))) begin
          b_owed_r[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (i_axi_bvalid) begin
      assume (32'(i_axi_bid) < WB_ENTRIES);
      assume (b_owed_r[i_axi_bid[ENTRY_W-1:0]]);
    end
  end

  // W DATA
  // A W beat carries the line store beat of the entry whose burst is due.
  logic w_fire;
  logic w_data_owed;

  assign w_fire = wvalid && i_axi_wready;
  assign w_data_owed = (wdata == BEAT_W'({u_env.u_check.w_entry, u_env.u_check.w_beat_r}));

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_wb_w_data : assert (!w_fire || w_data_owed);
    end
  end

  // INDUCTION INVARIANTS
  // Each entry's state, the AW queue and skid buffer, the W order and the beats in flight agree
  // with the checker's obligations.
  entry_state_e [WB_ENTRIES-1:0] state;
  logic         [WB_ENTRIES-1:0] busy;
  logic         [WB_ENTRIES-1:0] in_aw_queue;
  logic         [WB_ENTRIES-1:0] in_skid;
  logic         [WB_ENTRIES-1:0] in_w_queue;
  logic         [WB_ENTRIES-1:0] entry_ok;
  logic         [   QUEUE_W-1:0] ready_count;
  logic                          aw_queue_ok;
  logic                          skid_ok;
  logic                          w_order_ok;
  logic                          beats_ok;
  logic         [           2:0] beats_in_flight;
  logic         [           3:0] next_read_pos;
  logic         [   QUEUE_W-1:0] popped;
  logic         [   QUEUE_W-1:0] owed_w_count;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      state[e] = u_wb.state_r[e];
      busy[e]  = (state[e] != ENTRY_FREE);
    end
  end

  // AW queue of the entries: the ready entries, each once, in a consistent FIFO.
  always_comb begin
    ready_count = '0;
    in_aw_queue = '0;
    aw_queue_ok = (u_wb.u_aw_queue.count_r <= QUEUE_W'(WB_ENTRIES)) &&
        (u_wb.u_aw_queue.write_ptr_r ==
         ENTRY_W'(u_wb.u_aw_queue.read_ptr_r + u_wb.u_aw_queue.count_r));
    for (int e = 0; e < WB_ENTRIES; e++) begin
      ready_count = ready_count + QUEUE_W'(state[e] == ENTRY_DATA_READY);
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (QUEUE_W'(i) < u_wb.u_aw_queue.count_r) begin
        in_aw_queue[u_wb.u_aw_queue.storage_r[ENTRY_W'(u_wb.u_aw_queue.read_ptr_r+ENTRY_W'(i))]
            [ENTRY_W-1:0]] = 1'b1;
        if (32'(u_wb.u_aw_queue.storage_r[ENTRY_W'(u_wb.u_aw_queue.read_ptr_r + ENTRY_W'(i))]) >=
            WB_ENTRIES) begin
          aw_queue_ok = 1'b0;
        end
      end
    end
    if (ready_count != u_wb.u_aw_queue.count_r) begin
      aw_queue_ok = 1'b0;
    end
  end

  // AW skid buffer of the memory port: issued entries without their AW, with their lines.
  logic [WB_IDX_W-1:0] skid_out_id;
  logic [WB_IDX_W-1:0] skid_hold_id;

  assign skid_out_id  = u_axi.u_aw_skid.out_data_r[WB_IDX_W+LINE_W-1-:WB_IDX_W];
  assign skid_hold_id = u_axi.u_aw_skid.skid_data_r[WB_IDX_W+LINE_W-1-:WB_IDX_W];

  always_comb begin
    in_skid = '0;
    skid_ok = !u_axi.u_aw_skid.skid_valid_r || u_axi.u_aw_skid.out_valid_r;
    if (u_axi.u_aw_skid.out_valid_r) begin
      in_skid[skid_out_id[ENTRY_W-1:0]] = 1'b1;
      if ((32'(skid_out_id) >= WB_ENTRIES) ||
          (u_axi.u_aw_skid.out_data_r[LINE_W-1:0] != u_wb.line_r[skid_out_id[ENTRY_W-1:0]])) begin
        skid_ok = 1'b0;
      end
    end
    if (u_axi.u_aw_skid.skid_valid_r) begin
      in_skid[skid_hold_id[ENTRY_W-1:0]] = 1'b1;
      if ((32'(skid_hold_id) >= WB_ENTRIES) || (skid_hold_id == skid_out_id) ||
          (u_axi.u_aw_skid.skid_data_r[LINE_W-1:0] != u_wb.line_r[skid_hold_id[ENTRY_W-1:0]])) begin
        skid_ok = 1'b0;
      end
    end
  end

  // W order: the checker's queue is the bursts whose reads are done, then the memory port's own
  // W order FIFO, in the same order.
  always_comb begin
    beats_in_flight = 3'(u_axi.w_valid_r) + 3'(u_axi.u_w_skid.count_r) + 3'(u_axi.ls_pend_r);
    next_read_pos = 4'(u_env.u_check.w_beat_r) + 4'(beats_in_flight);
    popped = QUEUE_W'((next_read_pos - 4'(u_axi.ls_beat_r)) >> 1);
    in_w_queue = '0;
    w_order_ok      = (u_env.u_check.w_count_r <= QUEUE_W'(WB_ENTRIES)) &&
        (u_axi.u_w_order.count_r <= QUEUE_W'(WB_ENTRIES)) &&
        (u_axi.u_w_order.write_ptr_r ==
         ENTRY_W'(u_axi.u_w_order.read_ptr_r + u_axi.u_w_order.count_r)) &&
        (next_read_pos[0] == u_axi.ls_beat_r) &&
        (32'(popped) + 32'(u_axi.u_w_order.count_r) == 32'(u_env.u_check.w_count_r)) &&
        ((u_axi.u_w_order.count_r != '0) || !u_axi.ls_beat_r) &&
        (32'(u_axi.w_slots_r) == 32'(beats_in_flight)) &&
        (u_axi.u_w_skid.count_r <= 2'd2) &&
        (u_axi.u_w_skid.write_ptr_r == 1'(u_axi.u_w_skid.read_ptr_r + u_axi.u_w_skid.count_r)) &&
        ((u_axi.u_w_skid.count_r == '0) || u_axi.w_valid_r);
    owed_w_count = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      owed_w_count = owed_w_count + QUEUE_W'(busy[e] && u_env.u_check.ob_aw_r[e] && !u_env.u_check.ob_w_r[e]);
    end
    if (owed_w_count != u_env.u_check.w_count_r) begin
      w_order_ok = 1'b0;
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (QUEUE_W'(i) < u_env.u_check.w_count_r) begin
        in_w_queue[u_env.u_check.w_queue_r[ENTRY_W'(u_env.u_check.w_head_r+ENTRY_W'(i))]] = 1'b1;
      end
      if (QUEUE_W'(i) < u_axi.u_w_order.count_r) begin
        if (u_axi.u_w_order.storage_r[ENTRY_W'(u_axi.u_w_order.read_ptr_r + ENTRY_W'(i))] !=
            WB_IDX_W'(u_env.u_check.w_queue_r[ENTRY_W'(u_env.u_check.w_head_r + ENTRY_W'(popped) + ENTRY_W'(i))])) begin
          w_order_ok = 1'b0;
        end
      end
    end
  end

  // Beats in flight, oldest first, are consecutive beats of the checker's queue.
  logic [BEATS_IN_FLIGHT-1:0]                      beat_valid;
  logic [BEATS_IN_FLIGHT-1:0][BEAT_W+BEAT_BYTES:0] beat_pay;

  always_comb begin
    beat_valid = '0;
    beat_pay = '0;
    beat_valid[0] = u_axi.w_valid_r;
    beat_pay[0] = u_axi.w_pay_r;
    beat_valid[1] = (u_axi.u_w_skid.count_r >= 2'd1);
    beat_pay[1] = u_axi.u_w_skid.storage_r[u_axi.u_w_skid.read_ptr_r];
    beat_valid[2] = (u_axi.u_w_skid.count_r >= 2'd2);
    beat_pay[2] = u_axi.u_w_skid.storage_r[!u_axi.u_w_skid.read_ptr_r];
    beats_ok = 1'b1;
    for (int j = 0; j < BEATS_IN_FLIGHT - 1; j++) begin
      if (beat_valid[j] && ((beat_pay[j][0] != 1'(32'(u_env.u_check.w_beat_r) + j)) ||
                            (beat_pay[j][BEAT_W+BEAT_BYTES:BEAT_BYTES+1] != BEAT_W'(
              {u_env.u_check.w_queue_r[ENTRY_W'(u_env.u_check.w_head_r + ENTRY_W'((32'(u_env.u_check.w_beat_r) + j) >> 1))],
               1'(32'(u_env.u_check.w_beat_r) + j)})))) begin
        beats_ok = 1'b0;
      end
    end
    // The line store read of the last cycle, whose data is on the stand-in's output now.
    if (u_axi.ls_pend_r) begin
      if ((u_axi.ls_pend_last_r != store_beat_r) ||
          (store_beat_r != 1'(32'(u_env.u_check.w_beat_r) + 32'(beats_in_flight) - 1)) ||
          (WB_IDX_W'(u_env.u_check.w_queue_r[ENTRY_W'(u_env.u_check.w_head_r + ENTRY_W'(
              (32'(u_env.u_check.w_beat_r) + 32'(beats_in_flight) - 1) >> 1))]) != store_idx_r)) begin
        beats_ok = 1'b0;
      end
    end
  end

  // Per entry: state, obligations, lines, queues and the B owed.
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      entry_ok[e] = (!busy[e] || u_env.u_check.ob_active_r[e]) &&
          (busy[e] || !u_env.u_check.ob_active_r[e] || u_env.u_check.ob_b_r[e]) &&
          (!busy[e] || (u_env.u_check.ob_line_r[e] == u_wb.line_r[e])) &&
          (!u_env.u_check.ob_w_r[e] || u_env.u_check.ob_aw_r[e]) &&
          (!u_env.u_check.ob_b_r[e] || u_env.u_check.ob_w_r[e]) &&
          (in_aw_queue[e] == (state[e] == ENTRY_DATA_READY)) &&
          (!in_skid[e] || ((state[e] == ENTRY_ISSUED) && !u_env.u_check.ob_aw_r[e])) &&
          (in_w_queue[e] == (busy[e] && u_env.u_check.ob_aw_r[e] && !u_env.u_check.ob_w_r[e])) &&
          (b_owed_r[e] == (busy[e] && u_env.u_check.ob_w_r[e] && !u_env.u_check.ob_b_r[e]));
      unique case (state[e])
        ENTRY_FREE: ;
        ENTRY_DATA_WAIT, ENTRY_DATA_READY: begin
          if (u_env.u_check.ob_aw_r[e]) entry_ok[e] = 1'b0;
        end
        ENTRY_ISSUED: begin
          if (in_skid[e] == u_env.u_check.ob_aw_r[e]) entry_ok[e] = 1'b0;
          if (u_env.u_check.ob_b_r[e] && !(u_axi.b_valid_r && (u_axi.b_wb_r == WB_IDX_W'(e)))) begin
            entry_ok[e] = 1'b0;
          end
        end
        ENTRY_DRAINING: begin
          if (!u_env.u_check.ob_b_r[e]) entry_ok[e] = 1'b0;
        end
        default: entry_ok[e] = 1'b0;
      endcase
    end
  end

  logic b_ok;

  assign b_ok = !u_axi.b_valid_r || ((32'(u_axi.b_wb_r) < WB_ENTRIES) &&
                                     (state[u_axi.b_wb_r[ENTRY_W-1:0]] == ENTRY_ISSUED) &&
                                     u_env.u_check.ob_b_r[u_axi.b_wb_r[ENTRY_W-1:0]]);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_wb_entry_ok : assert (entry_ok == '1);
      a_wb_aw_queue_ok : assert (aw_queue_ok);
      a_wb_skid_ok : assert (skid_ok);
      a_wb_w_order_ok : assert (w_order_ok);
      a_wb_beats_ok : assert (beats_ok);
      a_wb_b_ok : assert (b_ok);
    end
  end

  // COVER
  // A write-back entry receives its B, and an entry is freed and taken again.
  logic freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= 1'b0;
    end else if (u_env.u_check.ob_active_r[0] && wb_free[0]) begin
      freed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_b_received : cover (b_valid);
      c_entry_reused : cover (freed_r && u_env.u_check.ob_active_r[0]);
    end
  end

endmodule
