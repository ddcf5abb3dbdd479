// AXI4 master channel logic between the trackers, the write-back buffer and memory.
module awl_axi
  import awl_pkg::*;
#(
    parameter int TRACKERS   = 64,
    parameter int WB_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 MASTER
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic [           3:0] o_axi_awqos,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [    BEAT_W-1:0] o_axi_wdata,
    output logic [BEAT_BYTES-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic [           3:0] o_axi_arqos,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [    BEAT_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // READ ISSUE FROM THE TRACKERS
    input  logic                 i_ar_valid,
    output logic                 o_ar_ready,
    input  logic [TRK_IDX_W-1:0] i_ar_trk,
    input  logic [   LINE_W-1:0] i_ar_line,

    // WRITE ISSUE FROM THE WRITE-BACK BUFFER
    input  logic                i_aw_valid,
    output logic                o_aw_ready,
    input  logic [WB_IDX_W-1:0] i_aw_wb,
    input  logic [  LINE_W-1:0] i_aw_line,

    // READ BEATS TO THE FILL BUFFERS
    output logic                 o_r_valid,
    output logic [ AXI_ID_W-1:0] o_r_id,
    output logic                 o_r_beat,
    output logic [   BEAT_W-1:0] o_r_data,
    input  logic [FILL_BUFS-1:0] i_fill_buf_busy,
    output logic                 o_fill_done_valid,
    output logic [TRK_IDX_W-1:0] o_fill_done_trk,
    output logic [ AXI_ID_W-1:0] o_fill_done_buf,
    output logic                 o_fill_done_err,

    // LINE STORE READ FOR W
    output logic                  o_ls_rd_valid,
    output logic [  WB_IDX_W-1:0] o_ls_rd_idx,
    output logic                  o_ls_rd_beat,
    input  logic [    BEAT_W-1:0] i_ls_rdata,
    input  logic [BEAT_BYTES-1:0] i_ls_rstrb,

    // WRITE RESPONSES
    output logic                o_b_valid,
    output logic [WB_IDX_W-1:0] o_b_wb,
    output logic                o_b_err
);

  localparam int AXI_IDS = 1 << AXI_ID_W;
  localparam int ID_USED = (TRACKERS < AXI_IDS) ? TRACKERS : AXI_IDS;
  localparam int ID_DEPTH = (TRACKERS + ID_USED - 1) / ID_USED;  // reads outstanding per ARID
  localparam logic [AXI_ID_W-1:0] ID_LAST = AXI_ID_W'(ID_USED - 1);
  localparam int AR_PAY_W = AXI_ID_W + LINE_W;
  localparam int AW_PAY_W = WB_IDX_W + LINE_W;
  localparam int W_PAY_W = BEAT_W + BEAT_BYTES + 1;
  localparam int W_SLOTS = 3;  // reads in flight plus beats held, for one beat per cycle
  localparam int W_SLOT_CNT_W = 2;
  localparam int W_SKID_DEPTH = 2;
  localparam int W_SKID_CNT_W = $clog2(W_SKID_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WB_ENTRIES + 1);
  localparam int STAGE_DEPTH = 2;  // R beats held while RREADY is registered

  // Out of reset
  logic                                   run_r;

  // AR
  logic                                   ar_skid_ready;
  logic                                   ar_skid_valid;
  logic [    AR_PAY_W-1:0]                ar_skid_data;
  logic [    AXI_ID_W-1:0]                ar_id_r;  // ID of the next AR
  logic                                   ar_push;
  logic [     AXI_IDS-1:0]                ar_fifo_push;
  logic [     AXI_IDS-1:0]                ar_fifo_pop;
  logic [     AXI_IDS-1:0]                ar_fifo_full;
  logic [     AXI_IDS-1:0]                ar_fifo_empty;
  logic [     AXI_IDS-1:0][TRK_IDX_W-1:0] ar_fifo_trk;

  // R input stage
  logic                                   rready_r;
  logic                                   r_accept;
  logic                                   r_in_bad;
  logic                                   r_in_held;  // an older beat of the incoming ID waits
  logic                                   r_pass;
  logic [ STAGE_DEPTH-1:0]                stage_valid_r;
  logic [ STAGE_DEPTH-1:0]                stage_valid_nxt;
  logic [ STAGE_DEPTH-1:0][ AXI_ID_W-1:0] stage_id_r;
  logic [ STAGE_DEPTH-1:0][   BEAT_W-1:0] stage_data_r;
  logic [ STAGE_DEPTH-1:0]                stage_bad_r;  // RRESP not OKAY
  logic                                   stage_old_r;  // older slot while both are full
  logic [ STAGE_DEPTH-1:0]                stage_can;
  logic [ STAGE_DEPTH-1:0]                stage_go;
  logic                                   stage_push;
  logic                                   stage_slot;

  // R beat leaving the stage
  logic                                   leave_valid;
  logic [    AXI_ID_W-1:0]                leave_id;
  logic [      BEAT_W-1:0]                leave_data;
  logic                                   leave_bad;
  logic                                   leave_last;
  logic [     AXI_IDS-1:0]                r_burst_r;  // first beat left, second pending
  logic [     AXI_IDS-1:0]                r_burst_nxt;
  logic [     AXI_IDS-1:0]                r_err_r;  // RRESP error on the first beat
  logic [     AXI_IDS-1:0]                r_err_nxt;
  logic [     AXI_IDS-1:0]                r_ok_r;  // the next beat of this ID can leave
  logic [     AXI_IDS-1:0]                r_ok_nxt;
  logic [     AXI_IDS-1:0]                r_first_take;
  logic [     AXI_IDS-1:0]                r_first_take_r;
  logic                                   r_valid_r;
  logic [    AXI_ID_W-1:0]                r_id_r;
  logic                                   r_beat_r;
  logic [      BEAT_W-1:0]                r_data_r;
  logic                                   fill_done_valid_r;
  logic [   TRK_IDX_W-1:0]                fill_done_trk_r;
  logic                                   fill_done_err_r;

  // AW
  logic                                   aw_skid_valid;
  logic [    AW_PAY_W-1:0]                aw_skid_data;
  logic                                   aw_fire;

  // W order and line store reads
  logic                                   wq_empty;
  logic                                   wq_full;
  logic                                   wq_pop;
  logic [    WB_IDX_W-1:0]                wq_head;
  logic [    WQ_CNT_W-1:0]                wq_count;
  logic                                   ls_rd;
  logic                                   ls_beat_r;
  logic                                   ls_pend_r;  // line store data arrives this cycle
  logic                                   ls_pend_last_r;
  logic [W_SLOT_CNT_W-1:0]                w_slots_r;  // reads in flight plus beats held
  logic [W_SLOT_CNT_W-1:0]                w_slots_nxt;

  // W output
  logic                                   w_valid_r;
  logic [     W_PAY_W-1:0]                w_pay_r;
  logic [     W_PAY_W-1:0]                w_pay_in;
  logic                                   w_fire;
  logic                                   w_out_free;
  logic                                   w_skid_push;
  logic                                   w_skid_pop;
  logic                                   w_skid_empty;
  logic                                   w_skid_full;
  logic [     W_PAY_W-1:0]                w_skid_head;
  logic [W_SKID_CNT_W-1:0]                w_skid_count;

  // B
  logic                                   b_valid_r;
  logic [    WB_IDX_W-1:0]                b_wb_r;
  logic                                   b_err_r;

  // RUN FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // AR ISSUE
  // The ID is taken from a counter rather than from the tracker, so o_ar_ready does not wait on
  // i_ar_trk.
  assign o_ar_ready = ar_skid_ready && !ar_fifo_full[ar_id_r];
  assign ar_push    = i_ar_valid && o_ar_ready;

  // Next read ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_id_r <= '0;
    end else if (ar_push) begin
      ar_id_r <= (ar_id_r == ID_LAST) ? '0 : ar_id_r + 1'b1;
    end
  end

  awl_axi_skid #(
      .WIDTH(AR_PAY_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ar_valid && !ar_fifo_full[ar_id_r]),
      .o_ready(ar_skid_ready),
      .i_data ({ar_id_r, i_ar_line}),
      .o_valid(ar_skid_valid),
      .i_ready(i_axi_arready),
      .o_data (ar_skid_data)
  );

  assign o_axi_arvalid = ar_skid_valid;
  assign o_axi_arid    = ar_skid_data[AR_PAY_W-1-:AXI_ID_W];
  assign o_axi_araddr  = {ar_skid_data[LINE_W-1:0], {OFFSET_W{1'b0}}};
  assign o_axi_arlen   = AXI_LEN_LINE;
  assign o_axi_arsize  = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = AXI_CACHE_ATTR;
  assign o_axi_arprot  = 3'b000;
  assign o_axi_arqos   = 4'b0000;

  // TRACKERS PER READ ID
  for (genvar id = 0; id < AXI_IDS; id++) begin : g_rid
    assign ar_fifo_push[id] = ar_push && (ar_id_r == AXI_ID_W'(id));
    assign ar_fifo_pop[id]  = leave_last && (leave_id == AXI_ID_W'(id));

    if (id < ID_USED) begin : g_used
      // Count output left open
      /* verilator lint_off PINCONNECTEMPTY */
      awl_fifo #(
          .WIDTH(TRK_IDX_W),
          .DEPTH(ID_DEPTH)
      ) u_trk_fifo (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (ar_fifo_push[id]),
          .i_data (i_ar_trk),
          .o_full (ar_fifo_full[id]),
          .i_pop  (ar_fifo_pop[id]),
          .o_data (ar_fifo_trk[id]),
          .o_empty(ar_fifo_empty[id]),
          .o_count()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_unused
      assign ar_fifo_full[id]  = 1'b1;
      assign ar_fifo_empty[id] = 1'b1;
      assign ar_fifo_trk[id]   = '0;
    end
  end

  // R INPUT STAGE
  // RREADY comes from a flop and is high while the stage has room for one more beat, so no
  // AXI input reaches an AXI output in the same cycle.
  assign o_axi_rready = rready_r;
  assign r_accept     = i_axi_rvalid && rready_r;
  assign r_in_bad     = (i_axi_rresp != AXI_RESP_OKAY);

  // Leave choice
  // A beat can go when r_ok_r allows the next beat of its ID and no older beat of that ID waits.
  // The older slot goes first, and the incoming beat passes through only when neither can go.
  always_comb begin
    for (int slot = 0; slot < STAGE_DEPTH; slot++) begin
      stage_can[slot] = stage_valid_r[slot] && r_ok_r[stage_id_r[slot]] &&
          !(stage_valid_r[1-slot] && (stage_old_r == 1'(1 - slot)) &&
            (stage_id_r[1-slot] == stage_id_r[slot]));
    end
    for (int slot = 0; slot < STAGE_DEPTH; slot++) begin
      stage_go[slot] = stage_can[slot] && !(stage_can[1-slot] && (stage_old_r == 1'(1 - slot)));
    end
  end

  assign r_in_held = (stage_valid_r[0] && (stage_id_r[0] == i_axi_rid)) ||
      (stage_valid_r[1] && (stage_id_r[1] == i_axi_rid));
  assign r_pass = r_accept && r_ok_r[i_axi_rid] && !r_in_held && (stage_can == '0);

  always_comb begin
    leave_valid = 1'b1;
    leave_id    = i_axi_rid;
    leave_data  = i_axi_rdata;
    leave_bad   = r_in_bad;
    if (stage_go[0]) begin
      leave_id   = stage_id_r[0];
      leave_data = stage_data_r[0];
      leave_bad  = stage_bad_r[0];
    end else if (stage_go[1]) begin
      leave_id   = stage_id_r[1];
      leave_data = stage_data_r[1];
      leave_bad  = stage_bad_r[1];
    end else begin
      leave_valid = r_pass;
    end
  end

  // Stage fill
  assign stage_push = r_accept && !r_pass;
  assign stage_slot = stage_valid_r[0];

  always_comb begin
    stage_valid_nxt = stage_valid_r & ~stage_go;
    if (stage_push) begin
      stage_valid_nxt[stage_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_old_r   <= 1'b0;
      rready_r      <= 1'b0;
    end else begin
      stage_valid_r <= stage_valid_nxt;
      rready_r      <= !(&stage_valid_nxt);
      if (stage_push) begin
        stage_old_r <= !stage_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_push) begin
      stage_id_r[stage_slot]   <= i_axi_rid;
      stage_data_r[stage_slot] <= i_axi_rdata;
      stage_bad_r[stage_slot]  <= r_in_bad;
    end
  end

  // R LEAVE
  // A first beat waits for the fill buffer of its ID, and a second beat can always leave. The
  // accept bits use the busy flags of the cycle before and count a buffer as busy for two cycles
  // after its first beat left, until the flag of awl_data has risen, so they are never less
  // strict than the flags.
  assign leave_last = leave_valid && r_burst_r[leave_id];

  always_comb begin
    r_burst_nxt = r_burst_r;
    r_err_nxt   = r_err_r;
    if (leave_valid) begin
      r_burst_nxt[leave_id] = !r_burst_r[leave_id];
      if (!r_burst_r[leave_id]) begin
        r_err_nxt[leave_id] = leave_bad;
      end
    end
  end

  always_comb begin
    for (int id = 0; id < AXI_IDS; id++) begin
      r_first_take[id] = leave_valid && !r_burst_r[id] && (leave_id == AXI_ID_W'(id));
      r_ok_nxt[id] = r_burst_nxt[id] ||
          !(i_fill_buf_busy[id] || r_first_take[id] || r_first_take_r[id]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_burst_r         <= '0;
      r_err_r           <= '0;
      r_ok_r            <= '0;
      r_first_take_r    <= '0;
      r_valid_r         <= 1'b0;
      fill_done_valid_r <= 1'b0;
    end else begin
      r_burst_r         <= r_burst_nxt;
      r_err_r           <= r_err_nxt;
      r_ok_r            <= r_ok_nxt;
      r_first_take_r    <= r_first_take;
      r_valid_r         <= leave_valid;
      fill_done_valid_r <= leave_last;
    end
  end

  // R BEAT AND FILL DONE
  always_ff @(posedge i_clk) begin
    if (leave_valid) begin
      r_id_r          <= leave_id;
      r_beat_r        <= r_burst_r[leave_id];
      r_data_r        <= leave_data;
      fill_done_trk_r <= ar_fifo_trk[leave_id];
      fill_done_err_r <= r_err_r[leave_id] || leave_bad;
    end
  end

  assign o_r_valid         = r_valid_r;
  assign o_r_id            = r_id_r;
  assign o_r_beat          = r_beat_r;
  assign o_r_data          = r_data_r;
  assign o_fill_done_valid = fill_done_valid_r;
  assign o_fill_done_trk   = fill_done_trk_r;
  assign o_fill_done_buf   = r_id_r;
  assign o_fill_done_err   = fill_done_err_r;

  // AW ISSUE
  awl_axi_skid #(
      .WIDTH(AW_PAY_W)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_aw_valid),
      .o_ready(o_aw_ready),
      .i_data ({i_aw_wb, i_aw_line}),
      .o_valid(aw_skid_valid),
      .i_ready(i_axi_awready),
      .o_data (aw_skid_data)
  );

  assign o_axi_awvalid = aw_skid_valid;
  assign o_axi_awid    = aw_skid_data[AW_PAY_W-1-:WB_IDX_W];
  assign o_axi_awaddr  = {aw_skid_data[LINE_W-1:0], {OFFSET_W{1'b0}}};
  assign o_axi_awlen   = AXI_LEN_LINE;
  assign o_axi_awsize  = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = AXI_CACHE_ATTR;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_awqos   = 4'b0000;
  assign aw_fire       = o_axi_awvalid && i_axi_awready;

  // W ORDER
  // An entry joins the W order when its AW is accepted, so W never runs ahead of AW.
  awl_fifo #(
      .WIDTH(WB_IDX_W),
      .DEPTH(WB_ENTRIES)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_data (o_axi_awid),
      .o_full (wq_full),
      .i_pop  (wq_pop),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  // LINE STORE READS
  // Slots are counted from registers only, so three are needed to read one beat per cycle.
  assign ls_rd         = !wq_empty && (w_slots_r < W_SLOT_CNT_W'(W_SLOTS));
  assign wq_pop        = ls_rd && ls_beat_r;
  assign o_ls_rd_valid = ls_rd;
  assign o_ls_rd_idx   = wq_head;
  assign o_ls_rd_beat  = ls_beat_r;

  always_comb begin
    w_slots_nxt = w_slots_r;
    if (ls_rd && !w_fire) begin
      w_slots_nxt = w_slots_r + 1'b1;
    end else if (!ls_rd && w_fire) begin
      w_slots_nxt = w_slots_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls_beat_r      <= 1'b0;
      ls_pend_r      <= 1'b0;
      ls_pend_last_r <= 1'b0;
      w_slots_r      <= '0;
    end else begin
      ls_beat_r      <= ls_beat_r ^ ls_rd;
      ls_pend_r      <= ls_rd;
      ls_pend_last_r <= ls_beat_r;
      w_slots_r      <= w_slots_nxt;
    end
  end

  // W BEAT BUFFER
  assign w_pay_in    = {i_ls_rdata, i_ls_rstrb, ls_pend_last_r};
  assign w_fire      = w_valid_r && i_axi_wready;
  assign w_out_free  = !w_valid_r || i_axi_wready;
  assign w_skid_pop  = w_out_free && !w_skid_empty;
  assign w_skid_push = ls_pend_r && !(w_out_free && w_skid_empty);

  awl_fifo #(
      .WIDTH(W_PAY_W),
      .DEPTH(W_SKID_DEPTH)
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_skid_push),
      .i_data (w_pay_in),
      .o_full (w_skid_full),
      .i_pop  (w_skid_pop),
      .o_data (w_skid_head),
      .o_empty(w_skid_empty),
      .o_count(w_skid_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_out_free) begin
      w_valid_r <= !w_skid_empty || ls_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_out_free) begin
      w_pay_r <= w_skid_empty ? w_pay_in : w_skid_head;
    end
  end

  assign o_axi_wvalid = w_valid_r;
  assign o_axi_wdata  = w_pay_r[W_PAY_W-1-:BEAT_W];
  assign o_axi_wstrb  = w_pay_r[BEAT_BYTES:1];
  assign o_axi_wlast  = w_pay_r[0];

  // B
  assign o_axi_bready = run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && o_axi_bready) begin
      b_wb_r  <= i_axi_bid;
      b_err_r <= (i_axi_bresp != AXI_RESP_OKAY);
    end
  end

  assign o_b_valid = b_valid_r;
  assign o_b_wb    = b_wb_r;
  assign o_b_err   = b_err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [AXI_IDS-1:0] aw_open_r;  // AW accepted, B not yet received
  logic               w_beat_r;  // next W beat is the second of its burst

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_beat_r  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_open_r[o_axi_awid] <= 1'b1;
      end
      if (i_axi_bvalid && o_axi_bready) begin
        aw_open_r[i_axi_bid] <= 1'b0;
      end
      if (w_fire) begin
        w_beat_r <= !w_beat_r;
      end
    end
  end

  property p_quiet_after_reset;
    @(posedge i_clk)
    !i_rst_n |=> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid && !o_axi_rready && !o_axi_bready
        && !o_r_valid && !o_fill_done_valid && !o_b_valid && !o_ls_rd_valid;
  endproperty
  assert property (p_quiet_after_reset)
  else $error("awl_axi: channel active in the cycle after reset");

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_arvalid && !i_axi_arready) |=>
        (o_axi_arvalid && $stable(
        o_axi_arid
    ) && $stable(
        o_axi_araddr
    ));
  endproperty
  assert property (p_ar_stable)
  else $error("awl_axi: AR changed while stalled");

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_awvalid && !i_axi_awready) |=>
        (o_axi_awvalid && $stable(
        o_axi_awid
    ) && $stable(
        o_axi_awaddr
    ));
  endproperty
  assert property (p_aw_stable)
  else $error("awl_axi: AW changed while stalled");

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_wvalid && !i_axi_wready) |=>
        (o_axi_wvalid && $stable(
        o_axi_wdata
    ) && $stable(
        o_axi_wstrb
    ) && $stable(
        o_axi_wlast
    ));
  endproperty
  assert property (p_w_stable)
  else $error("awl_axi: W changed while stalled");

  property p_wlast_second_beat;
    @(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (o_axi_wlast == w_beat_r);
  endproperty
  assert property (p_wlast_second_beat)
  else $error("awl_axi: WLAST not on the second beat");

  property p_w_slots_match;
    @(posedge i_clk) disable iff (!i_rst_n)
    32'(w_slots_r) == 32'(w_valid_r) + 32'(w_skid_count) + 32'(ls_pend_r);
  endproperty
  assert property (p_w_slots_match)
  else $error("awl_axi: W slot count out of step");

  property p_w_skid_room;
    @(posedge i_clk) disable iff (!i_rst_n) w_skid_push |-> !w_skid_full;
  endproperty
  assert property (p_w_skid_room)
  else $error("awl_axi: W beat buffer overflow");

  property p_w_order_room;
    @(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> (!wq_full && 32'(wq_count) < WB_ENTRIES);
  endproperty
  assert property (p_w_order_room)
  else $error("awl_axi: W order FIFO overflow");

  property p_aw_entry_legal;
    @(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> (32'(o_axi_awid) < WB_ENTRIES);
  endproperty
  assert property (p_aw_entry_legal)
  else $error("awl_axi: AWID beyond the write-back entries");

  property p_aw_once;
    @(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> !aw_open_r[o_axi_awid];
  endproperty
  assert property (p_aw_once)
  else $error("awl_axi: second AW for an entry awaiting B");

  property p_b_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_axi_bvalid && o_axi_bready) |-> aw_open_r[i_axi_bid];
  endproperty
  assert property (p_b_expected)
  else $error("awl_axi: B for an ID with no write outstanding");

  // RLAST of the held beats
  logic [STAGE_DEPTH-1:0] stage_last_r;
  logic                   leave_rlast;
  logic [STAGE_DEPTH-1:0] stage_second;  // second beat at the head of its ID

  always_ff @(posedge i_clk) begin
    if (stage_push) begin
      stage_last_r[stage_slot] <= i_axi_rlast;
    end
  end

  always_comb begin
    leave_rlast = i_axi_rlast;
    if (stage_go[0]) begin
      leave_rlast = stage_last_r[0];
    end else if (stage_go[1]) begin
      leave_rlast = stage_last_r[1];
    end
    for (int slot = 0; slot < STAGE_DEPTH; slot++) begin
      stage_second[slot] = stage_valid_r[slot] && r_burst_r[stage_id_r[slot]] &&
          !(stage_valid_r[1-slot] && (stage_old_r == 1'(1 - slot)) &&
            (stage_id_r[1-slot] == stage_id_r[slot]));
    end
  end

  property p_r_expected;
    @(posedge i_clk) disable iff (!i_rst_n) leave_valid |-> !ar_fifo_empty[leave_id];
  endproperty
  assert property (p_r_expected)
  else $error("awl_axi: R for an ID with no read outstanding");

  // Read ID rotation
  localparam int TRK_NUMBERS = 1 << TRK_IDX_W;
  logic [AXI_ID_W-1:0] ar_port_id_r;  // ID expected on the next AR handshake
  logic [TRK_NUMBERS-1:0] trk_read_r;  // AR taken, last beat not yet left the stage

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_port_id_r <= '0;
      trk_read_r   <= '0;
    end else begin
      if (o_axi_arvalid && i_axi_arready) begin
        ar_port_id_r <= (ar_port_id_r == ID_LAST) ? '0 : ar_port_id_r + 1'b1;
      end
      if (leave_last) begin
        trk_read_r[ar_fifo_trk[leave_id]] <= 1'b0;
      end
      if (ar_push) begin
        trk_read_r[i_ar_trk] <= 1'b1;
      end
    end
  end

  property p_ar_id_in_use;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(ar_id_r) < ID_USED;
  endproperty
  assert property (p_ar_id_in_use)
  else $error("awl_axi: next read ID %0d beyond the IDs in use", ar_id_r);

  property p_ar_id_hold;
    @(posedge i_clk) disable iff (!i_rst_n) !ar_push |=> $stable(
        ar_id_r
    );
  endproperty
  assert property (p_ar_id_hold)
  else $error("awl_axi: next read ID changed without an AR");

  property p_ar_push_id;
    @(posedge i_clk) disable iff (!i_rst_n)
    ar_fifo_push == (ar_push ? (AXI_IDS'(1) << ar_id_r) : '0);
  endproperty
  assert property (p_ar_push_id)
  else $error("awl_axi: tracker pushed for an ID other than the next read ID");

  property p_ar_port_rotation;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_arvalid && i_axi_arready) |-> (o_axi_arid == ar_port_id_r);
  endproperty
  assert property (p_ar_port_rotation)
  else $error("awl_axi: ARID %0d out of rotation, %0d expected", o_axi_arid, ar_port_id_r);

  property p_ar_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) (ar_fifo_push & ar_fifo_full) == '0;
  endproperty
  assert property (p_ar_fifo_room)
  else $error("awl_axi: tracker pushed into a full read ID FIFO");

  property p_ar_fifo_pop;
    @(posedge i_clk) disable iff (!i_rst_n) (ar_fifo_pop & ar_fifo_empty) == '0;
  endproperty
  assert property (p_ar_fifo_pop)
  else $error("awl_axi: pop of an empty read ID FIFO");

  property p_ar_trk_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    ar_push |-> (32'(i_ar_trk) < TRACKERS) && !trk_read_r[i_ar_trk];
  endproperty
  assert property (p_ar_trk_once)
  else $error("awl_axi: AR for tracker %0d while its read is outstanding", i_ar_trk);

  property p_fill_trk_read;
    @(posedge i_clk) disable iff (!i_rst_n) leave_last |-> trk_read_r[ar_fifo_trk[leave_id]];
  endproperty
  assert property (p_fill_trk_read)
  else $error("awl_axi: fill reported for a tracker with no read outstanding");

  property p_rlast_second_beat;
    @(posedge i_clk) disable iff (!i_rst_n) leave_valid |-> (leave_rlast == r_burst_r[leave_id]);
  endproperty
  assert property (p_rlast_second_beat)
  else $error("awl_axi: RLAST not on the second beat");

  property p_rready_strict;
    @(posedge i_clk) disable iff (!i_rst_n)
    (leave_valid && !r_burst_r[leave_id]) |-> !i_fill_buf_busy[leave_id];
  endproperty
  assert property (p_rready_strict)
  else $error("awl_axi: first R beat left into a busy fill buffer");

  property p_second_beat_taken;
    @(posedge i_clk) disable iff (!i_rst_n) (stage_second != '0) |-> (stage_go != '0);
  endproperty
  assert property (p_second_beat_taken)
  else $error("awl_axi: second R beat held in the stage");

  property p_second_beat_passes;
    @(posedge i_clk) disable iff (!i_rst_n)
    (r_accept && (stage_valid_r == '0) && r_burst_r[i_axi_rid]) |-> r_pass;
  endproperty
  assert property (p_second_beat_passes)
  else $error("awl_axi: second R beat kept from an empty stage");

  property p_stage_room;
    @(posedge i_clk) disable iff (!i_rst_n) stage_push |-> !stage_valid_r[stage_slot];
  endproperty
  assert property (p_stage_room)
  else $error("awl_axi: R stage overflow");

  property p_rready_stage;
    @(posedge i_clk) disable iff (!i_rst_n) run_r |-> (o_axi_rready == (stage_valid_r != '1));
  endproperty
  assert property (p_rready_stage)
  else $error("awl_axi: RREADY out of step with the R stage");

  for (genvar slot = 0; slot < STAGE_DEPTH; slot++) begin : g_stage_hold
    property p_stage_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[slot] && !stage_go[slot]) |=>
          (stage_valid_r[slot] && $stable(
          stage_id_r[slot]
      ) && $stable(
          stage_data_r[slot]
      ) && $stable(
          stage_bad_r[slot]
      ));
    endproperty
    assert property (p_stage_hold)
    else $error("awl_axi: held R beat changed before it left");
  end

  // ARs on the port per ID
  // The tracker FIFO is pushed when the request enters the skid buffer, so it cannot show that
  // the AR has left on the port before its data comes back.
  localparam int AR_OUT_W = TRK_IDX_W + 1;
  logic [AXI_IDS-1:0][AR_OUT_W-1:0] ar_out_r;  // ARs sent minus bursts completed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_out_r <= '0;
    end else begin
      for (int id = 0; id < AXI_IDS; id++) begin
        ar_out_r[id] <= ar_out_r[id]
            + AR_OUT_W'(o_axi_arvalid && i_axi_arready && (o_axi_arid == AXI_ID_W'(id)))
            - AR_OUT_W'(leave_last && (leave_id == AXI_ID_W'(id)));
      end
    end
  end

  property p_r_after_ar;
    @(posedge i_clk) disable iff (!i_rst_n) r_accept |-> (ar_out_r[i_axi_rid] != '0);
  endproperty
  assert property (p_r_after_ar)
  else $error("awl_axi: R beat of ID %0d before its AR left on the port", i_axi_rid);

  property p_fill_done_last_beat;
    @(posedge i_clk) disable iff (!i_rst_n) o_fill_done_valid |-> (o_r_valid && o_r_beat);
  endproperty
  assert property (p_fill_done_last_beat)
  else $error("awl_axi: fill report without the second beat");
`endif

endmodule
