// Data banks, fill buffers, write-back line store and response scheduler.
module awl_data
  import awl_pkg::*;
  import awl_data_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int WB_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMITS
    input  commit_t                                    i_commit,
    output logic    [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] o_bank_q_free,

    // INGRESS DATA SLOTS
    output logic                  o_slot_rd_valid,
    output cls_e                  o_slot_rd_cls,
    output logic [    SLOT_W-1:0] o_slot_rd_slot,
    input  logic [ LINE_BITS-1:0] i_slot_rd_data,
    input  logic [LINE_BYTES-1:0] i_slot_rd_be,
    output logic                  o_slot_release,
    output cls_e                  o_slot_release_cls,
    output logic [    SLOT_W-1:0] o_slot_release_slot,

    // RESPONSE PORT
    output logic              o_rsp_valid,
    input  logic              i_rsp_ready,
    output logic [BEAT_W-1:0] o_rsp_data,
    output logic [ SRC_W-1:0] o_rsp_src,
    output logic [RTAG_W-1:0] o_rsp_tag,
    output logic [       1:0] o_rsp_status,
    output logic              o_rsp_last,
    input  logic              i_err_rsp_valid,
    output logic              o_err_rsp_ready,
    input  logic [ SRC_W-1:0] i_err_rsp_src,
    input  logic [RTAG_W-1:0] i_err_rsp_tag,

    // FILLS
    input  logic                      i_r_valid,
    input  logic      [ AXI_ID_W-1:0] i_r_id,
    input  logic                      i_r_beat,
    input  logic      [   BEAT_W-1:0] i_r_data,
    output logic      [FILL_BUFS-1:0] o_fill_buf_busy,
    input  logic                      i_fill_valid,
    output logic                      o_fill_ready,
    input  fill_cmd_t                 i_fill,
    output logic                      o_fill_closed_valid,
    output logic      [TRK_IDX_W-1:0] o_fill_closed_trk,

    // LINE STORE
    output logic                  o_wb_ready_valid,
    output logic [  WB_IDX_W-1:0] o_wb_ready_idx,
    output logic                  o_fwd_done_valid,
    output logic [  WB_IDX_W-1:0] o_fwd_done_idx,
    input  logic                  i_ls_rd_valid,
    input  logic [  WB_IDX_W-1:0] i_ls_rd_idx,
    input  logic                  i_ls_rd_beat,
    output logic [    BEAT_W-1:0] o_ls_rdata,
    output logic [BEAT_BYTES-1:0] o_ls_rstrb,

    // ERRORS
    input  logic                              i_inj_single,
    input  logic                              i_inj_double,
    output logic                              o_inj_done,
    output logic [DATA_BANKS-1:0]             o_ecc_corr,
    output logic [DATA_BANKS-1:0]             o_ecc_uncorr,
    output logic [DATA_BANKS-1:0][LINE_W-1:0] o_ecc_line
);

  localparam int WAY_BITS = $clog2(WAYS);
  localparam int SLOT_USERS = DATA_BANKS + 1;  // banks and the line store copy
  localparam int SLOT_USER_W = $clog2(SLOT_USERS);
  localparam int COPY = DATA_BANKS;
  localparam int COPY_W = $bits(copy_cmd_t);
  localparam int FWD_W = $bits(fwd_cmd_t);

  // COMMIT DECODE
  logic commit_live;
  logic [DATA_BANK_W-1:0] commit_bank;
  logic [ROW_W-1:0] commit_row;
  logic commit_main;
  bank_cmd_t victim_cmd;
  bank_cmd_t main_cmd;
  logic [DATA_BANKS-1:0] push_first;
  logic [DATA_BANKS-1:0] push_second;

  // BANKS
  logic [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] bank_count;
  logic [DATA_BANKS-1:0] bank_pop;
  bank_cmd_t [DATA_BANKS-1:0] bank_head;
  logic [DATA_BANKS-1:0] bank_fill_wait;
  logic [DATA_BANKS-1:0] bank_fill_ok;
  logic [DATA_BANKS-1:0] bank_fill_gnt;
  logic [DATA_BANKS-1:0] bank_slot_req;
  logic [DATA_BANKS-1:0] bank_store_req;
  logic [DATA_BANKS-1:0] bank_store_gnt;
  logic [DATA_BANKS-1:0] bank_fwd_req;
  logic [DATA_BANKS-1:0] bank_fwd_gnt;
  logic [DATA_BANKS-1:0] bank_wr_now;
  logic [DATA_BANKS-1:0][1:0] bank_inj_flip;
  logic [DATA_BANKS-1:0] bank_rsp_valid;
  logic [DATA_BANKS-1:0][LINE_BITS-1:0] bank_rsp_data;
  logic [DATA_BANKS-1:0][SRC_W-1:0] bank_rsp_src;
  logic [DATA_BANKS-1:0][RTAG_W-1:0] bank_rsp_rtag;
  logic [DATA_BANKS-1:0] bank_rsp_poison;
  logic [DATA_BANKS-1:0] bank_rsp_take;
  logic [DATA_BANKS-1:0] bank_store_next;
  logic [DATA_BANKS-1:0] bank_store_valid;
  logic [DATA_BANKS-1:0][WB_IDX_W-1:0] bank_store_wb;
  logic [DATA_BANKS-1:0][LINE_BITS-1:0] bank_store_data;
  logic [DATA_BANKS-1:0] bank_store_poison;

  // SLOT READ PORT
  logic [SLOT_USERS-1:0] slot_req;
  logic [SLOT_USERS-1:0] slot_gnt;
  logic [SLOT_USER_W-1:0] slot_gnt_idx;
  logic slot_any;
  logic release_r;
  cls_e release_cls_r;
  logic [SLOT_W-1:0] release_slot_r;

  // LINE STORE COPY QUEUE
  logic copy_push;
  copy_cmd_t copy_in;
  copy_cmd_t copy_head;
  logic [COPY_W-1:0] copy_head_bits;
  logic copy_full;
  logic copy_empty;
  logic copy_go;
  logic copy_wr_r;
  logic [WB_IDX_W-1:0] copy_wb_r;
  logic copy_full_r;
  logic [$clog2(WB_ENTRIES+1)-1:0] copy_count;
  logic landing_next;

  // LINE STORE
  logic [DATA_BANK_W-1:0] store_bank_idx;
  logic store_any;
  logic store_wr_valid;
  logic [WB_IDX_W-1:0] store_wr_idx;
  logic [LINE_BITS-1:0] store_wr_data;
  logic [LINE_BYTES-1:0] store_wr_be;
  logic store_wr_poison;
  logic [DATA_BANKS-1:0] store_landing_gnt;

  // FORWARDS
  logic [DATA_BANK_W-1:0] fwd_bank_idx;
  logic fwd_any;
  fwd_cmd_t fwd_in;
  fwd_cmd_t fwd_head;
  logic [FWD_W-1:0] fwd_head_bits;
  logic fwd_full;
  logic fwd_empty;
  logic [$clog2(FWD_DEPTH+1)-1:0] fwd_count;
  logic fwd_pop;
  logic fwd_valid;
  logic [LINE_BITS-1:0] fwd_data;
  logic [SRC_W-1:0] fwd_src;
  logic [RTAG_W-1:0] fwd_rtag;
  logic fwd_poison;
  logic fwd_take;

  // FILLS
  logic fill_wr_valid;
  logic [DATA_BANK_W-1:0] fill_wr_bank;
  logic [ROW_W-1:0] fill_wr_row;
  logic [LINE_BITS-1:0] fill_wr_data;
  logic fill_rd_valid;
  logic [LINE_BITS-1:0] fill_rd_data;
  logic [SRC_W-1:0] fill_rd_src;
  logic [RTAG_W-1:0] fill_rd_rtag;
  logic fill_rd_err;
  logic fill_rd_take;

  // ERROR INJECTION
  logic inj_request;
  logic inj_apply;
  logic inj_wait_r;
  logic inj_done_r;
  logic [1:0] inj_flip;
  logic [DATA_BANKS-1:0] inj_target;

  // COMMIT DECODE
  // Every bank command of a commit goes to the bank of its set. The line store read of a victim
  // is queued first, so it reads the way before any write into it.
  assign commit_live = i_commit.valid && !i_commit.ret;
  assign commit_bank = i_commit.set[DATA_BANK_W-1:0];
  assign commit_row = row_of(i_commit.set, i_commit.way, WAY_BITS);
  assign commit_main = i_commit.bank_rd_rsp || i_commit.bank_wr_full || i_commit.bank_wr_part ||
      i_commit.wb_fwd;

  always_comb begin
    victim_cmd = '0;
    victim_cmd.kind = CMD_RD_WB;
    victim_cmd.row = commit_row;
    victim_cmd.line = i_commit.wb_line;
    victim_cmd.wb = i_commit.wb;

    main_cmd = '0;
    main_cmd.row = commit_row;
    main_cmd.line = i_commit.op.line;
    main_cmd.src = i_commit.op.src;
    main_cmd.rtag = i_commit.op.rtag;
    main_cmd.wb = i_commit.wb_ref;
    main_cmd.cls = i_commit.op.cls;
    main_cmd.slot = i_commit.op.slot;
    if (i_commit.bank_rd_rsp) begin
      main_cmd.kind = CMD_RD_RSP;
    end else if (i_commit.bank_wr_full) begin
      main_cmd.kind = CMD_WR_FULL;
    end else if (i_commit.bank_wr_part) begin
      main_cmd.kind = CMD_WR_PART;
    end else begin
      main_cmd.kind = CMD_FWD;
    end
  end

  always_comb begin
    push_first = '0;
    push_second = '0;
    push_first[commit_bank] = commit_live && i_commit.bank_rd_wb;
    push_second[commit_bank] = commit_live && commit_main;
  end

  // BANKS
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    awl_data_bank #(
        .SETS(SETS),
        .WAYS(WAYS)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push_first  (push_first[bank]),
        .i_cmd_first   (victim_cmd),
        .i_push_second (push_second[bank]),
        .i_cmd_second  (main_cmd),
        .o_free        (o_bank_q_free[bank]),
        .o_count       (bank_count[bank]),
        .o_pop         (bank_pop[bank]),
        .o_head        (bank_head[bank]),
        .i_fill_wait   (bank_fill_wait[bank]),
        .o_fill_ok     (bank_fill_ok[bank]),
        .i_fill_gnt    (bank_fill_gnt[bank]),
        .i_fill_row    (fill_wr_row),
        .i_fill_data   (fill_wr_data),
        .o_slot_req    (bank_slot_req[bank]),
        .i_slot_gnt    (slot_gnt[bank]),
        .i_slot_data   (i_slot_rd_data),
        .i_slot_be     (i_slot_rd_be),
        .o_store_req   (bank_store_req[bank]),
        .i_store_gnt   (bank_store_gnt[bank]),
        .o_fwd_req     (bank_fwd_req[bank]),
        .i_fwd_gnt     (bank_fwd_gnt[bank]),
        .o_wr_now      (bank_wr_now[bank]),
        .i_inj_flip    (bank_inj_flip[bank]),
        .o_rsp_valid   (bank_rsp_valid[bank]),
        .o_rsp_data    (bank_rsp_data[bank]),
        .o_rsp_src     (bank_rsp_src[bank]),
        .o_rsp_rtag    (bank_rsp_rtag[bank]),
        .o_rsp_poison  (bank_rsp_poison[bank]),
        .i_rsp_pop     (bank_rsp_take[bank]),
        .o_store_next  (bank_store_next[bank]),
        .o_store_valid (bank_store_valid[bank]),
        .o_store_wb    (bank_store_wb[bank]),
        .o_store_data  (bank_store_data[bank]),
        .o_store_poison(bank_store_poison[bank]),
        .o_ecc_corr    (o_ecc_corr[bank]),
        .o_ecc_uncorr  (o_ecc_uncorr[bank]),
        .o_ecc_line    (o_ecc_line[bank])
    );
  end

  // SLOT READ PORT
  // One slot read per cycle. The line arrives in the next cycle and is taken there, by the SRAM
  // request register of a bank or by the line store, and the slot is released in that cycle.
  assign slot_req = {copy_go, bank_slot_req};

  awl_rr_arb #(
      .N(SLOT_USERS)
  ) u_slot_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (slot_req),
      .i_advance(1'b1),
      .o_gnt    (slot_gnt),
      .o_gnt_idx(slot_gnt_idx),
      .o_valid  (slot_any)
  );

  assign o_slot_rd_valid = slot_any;

  always_comb begin
    o_slot_rd_cls  = copy_head.cls;
    o_slot_rd_slot = copy_head.slot;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      if (slot_gnt_idx == SLOT_USER_W'(bank)) begin
        o_slot_rd_cls  = bank_head[bank].cls;
        o_slot_rd_slot = bank_head[bank].slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= slot_any;
    end
  end

  always_ff @(posedge i_clk) begin
    release_cls_r  <= o_slot_rd_cls;
    release_slot_r <= o_slot_rd_slot;
  end

  assign o_slot_release = release_r;
  assign o_slot_release_cls = release_cls_r;
  assign o_slot_release_slot = release_slot_r;

  // LINE STORE COPY QUEUE
  // Store copies hold a write-back entry each, so the queue cannot overflow.
  assign copy_push = commit_live && i_commit.store_from_slot;

  always_comb begin
    copy_in = '0;
    copy_in.cls = i_commit.op.cls;
    copy_in.slot = i_commit.op.slot;
    copy_in.wb = i_commit.wb;
    copy_in.full = (i_commit.wb_kind == WB_THROUGH);
  end

  awl_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(WB_ENTRIES)
  ) u_copy_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (copy_push),
      .i_data (copy_in),
      .o_full (copy_full),
      .i_pop  (slot_gnt[COPY]),
      .o_data (copy_head_bits),
      .o_empty(copy_empty),
      .o_count(copy_count)
  );

  assign copy_head = copy_cmd_t'(copy_head_bits);

  // A copy writes the store in the cycle after its grant, so it is never granted in the cycle
  // before a bank read lands. Landings come at most one per cycle.
  assign landing_next = |bank_store_next;
  assign copy_go = !copy_empty && !landing_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wr_r <= 1'b0;
    end else begin
      copy_wr_r <= slot_gnt[COPY];
    end
  end

  always_ff @(posedge i_clk) begin
    copy_wb_r   <= copy_head.wb;
    copy_full_r <= copy_head.full;
  end

  // LINE STORE WRITE
  awl_rr_arb #(
      .N(DATA_BANKS)
  ) u_store_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (bank_store_req),
      .i_advance(1'b1),
      .o_gnt    (store_landing_gnt),
      .o_gnt_idx(store_bank_idx),
      .o_valid  (store_any)
  );

  assign bank_store_gnt = store_landing_gnt;

  always_comb begin
    store_wr_valid = copy_wr_r;
    store_wr_idx = copy_wb_r;
    store_wr_data = i_slot_rd_data;
    store_wr_be = copy_full_r ? '1 : i_slot_rd_be;
    store_wr_poison = 1'b0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      if (bank_store_valid[bank]) begin
        store_wr_valid = 1'b1;
        store_wr_idx = bank_store_wb[bank];
        store_wr_data = bank_store_data[bank];
        store_wr_be = '1;
        store_wr_poison = bank_store_poison[bank];
      end
    end
  end

  awl_data_store #(
      .WB_ENTRIES(WB_ENTRIES)
  ) u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (commit_live && i_commit.wb_alloc),
      .i_alloc_idx     (i_commit.wb),
      .i_wr_valid      (store_wr_valid),
      .i_wr_idx        (store_wr_idx),
      .i_wr_data       (store_wr_data),
      .i_wr_be         (store_wr_be),
      .i_wr_poison     (store_wr_poison),
      .o_wb_ready_valid(o_wb_ready_valid),
      .o_wb_ready_idx  (o_wb_ready_idx),
      .i_fwd_valid     (!fwd_empty),
      .i_fwd_idx       (fwd_head.wb),
      .i_fwd_src       (fwd_head.src),
      .i_fwd_rtag      (fwd_head.rtag),
      .o_fwd_pop       (fwd_pop),
      .o_fwd_valid     (fwd_valid),
      .o_fwd_data      (fwd_data),
      .o_fwd_src       (fwd_src),
      .o_fwd_rtag      (fwd_rtag),
      .o_fwd_poison    (fwd_poison),
      .i_fwd_take      (fwd_take),
      .o_fwd_done_valid(o_fwd_done_valid),
      .o_fwd_done_idx  (o_fwd_done_idx),
      .i_ls_rd_valid   (i_ls_rd_valid),
      .i_ls_rd_idx     (i_ls_rd_idx),
      .i_ls_rd_beat    (i_ls_rd_beat),
      .o_ls_rdata      (o_ls_rdata),
      .o_ls_rstrb      (o_ls_rstrb)
  );

  // FORWARDS
  awl_rr_arb #(
      .N(DATA_BANKS)
  ) u_fwd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (fwd_full ? '0 : bank_fwd_req),
      .i_advance(1'b1),
      .o_gnt    (bank_fwd_gnt),
      .o_gnt_idx(fwd_bank_idx),
      .o_valid  (fwd_any)
  );

  always_comb begin
    fwd_in = '0;
    fwd_in.wb = bank_head[fwd_bank_idx].wb;
    fwd_in.src = bank_head[fwd_bank_idx].src;
    fwd_in.rtag = bank_head[fwd_bank_idx].rtag;
  end

  awl_fifo #(
      .WIDTH(FWD_W),
      .DEPTH(FWD_DEPTH)
  ) u_fwd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fwd_any),
      .i_data (fwd_in),
      .o_full (fwd_full),
      .i_pop  (fwd_pop),
      .o_data (fwd_head_bits),
      .o_empty(fwd_empty),
      .o_count(fwd_count)
  );

  assign fwd_head = fwd_cmd_t'(fwd_head_bits);

  // FILL BUFFERS
  awl_data_fill #(
      .WAYS(WAYS)
  ) u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_r_valid     (i_r_valid),
      .i_r_id        (i_r_id),
      .i_r_beat      (i_r_beat),
      .i_r_data      (i_r_data),
      .o_busy        (o_fill_buf_busy),
      .i_fill_valid  (i_fill_valid),
      .o_fill_ready  (o_fill_ready),
      .i_fill        (i_fill),
      .o_closed_valid(o_fill_closed_valid),
      .o_closed_trk  (o_fill_closed_trk),
      .i_bank_count  (bank_count),
      .i_bank_pop    (bank_pop),
      .o_bank_wait   (bank_fill_wait),
      .i_bank_fill_ok(bank_fill_ok),
      .o_wr_valid    (fill_wr_valid),
      .o_wr_bank     (fill_wr_bank),
      .o_wr_row      (fill_wr_row),
      .o_wr_data     (fill_wr_data),
      .o_rd_valid    (fill_rd_valid),
      .o_rd_data     (fill_rd_data),
      .o_rd_src      (fill_rd_src),
      .o_rd_rtag     (fill_rd_rtag),
      .o_rd_err      (fill_rd_err),
      .i_rd_take     (fill_rd_take)
  );

  always_comb begin
    bank_fill_gnt = '0;
    bank_fill_gnt[fill_wr_bank] = fill_wr_valid;
  end

  // RESPONSE SCHEDULER
  awl_data_rsp u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank_valid (bank_rsp_valid),
      .i_bank_data  (bank_rsp_data),
      .i_bank_src   (bank_rsp_src),
      .i_bank_rtag  (bank_rsp_rtag),
      .i_bank_poison(bank_rsp_poison),
      .o_bank_take  (bank_rsp_take),
      .i_fill_valid (fill_rd_valid),
      .i_fill_data  (fill_rd_data),
      .i_fill_src   (fill_rd_src),
      .i_fill_rtag  (fill_rd_rtag),
      .i_fill_err   (fill_rd_err),
      .o_fill_take  (fill_rd_take),
      .i_fwd_valid  (fwd_valid),
      .i_fwd_data   (fwd_data),
      .i_fwd_src    (fwd_src),
      .i_fwd_rtag   (fwd_rtag),
      .i_fwd_poison (fwd_poison),
      .o_fwd_take   (fwd_take),
      .i_err_valid  (i_err_rsp_valid),
      .i_err_src    (i_err_rsp_src),
      .i_err_rtag   (i_err_rsp_tag),
      .o_err_take   (o_err_rsp_ready),
      .o_rsp_valid  (o_rsp_valid),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp_data   (o_rsp_data),
      .o_rsp_src    (o_rsp_src),
      .o_rsp_tag    (o_rsp_tag),
      .o_rsp_status (o_rsp_status),
      .o_rsp_last   (o_rsp_last)
  );

  // ERROR INJECTION
  // The request is a level that is cleared after the done pulse. Once applied it is ignored until
  // it drops, so one request corrupts exactly one write. The lowest bank wins when several write
  // in the same cycle.
  assign inj_request = (i_inj_single || i_inj_double) && !inj_wait_r;
  assign inj_flip = i_inj_double ? FLIP_DOUBLE : FLIP_SINGLE;
  assign inj_target = bank_wr_now & ~(bank_wr_now - 1'b1);
  assign inj_apply = inj_request && (bank_wr_now != '0);

  always_comb begin
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      bank_inj_flip[bank] = (inj_request && inj_target[bank]) ? inj_flip : 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_wait_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      inj_done_r <= inj_apply;
      if (inj_apply) begin
        inj_wait_r <= 1'b1;
      end else if (!i_inj_single && !i_inj_double) begin
        inj_wait_r <= 1'b0;
      end
    end
  end

  assign o_inj_done = inj_done_r;

  // UNUSED COMMIT FIELDS
  // The rest of the commit record belongs to the other units.
  logic unused_commit;
  assign unused_commit = ^{
      i_commit.reason,
      i_commit.op.op,
      i_commit.op.pid,
      i_commit.op.stash,
      i_commit.op.hint,
      i_commit.op.core,
      i_commit.op.way,
      i_commit.op.by_pid,
      i_commit.op.trk,
      i_commit.hit,
      i_commit.trk_alloc,
      i_commit.trk_merge,
      i_commit.trk,
      i_commit.trk_has_way,
      i_commit.trk_wait_wb,
      i_commit.occ_inc,
      i_commit.occ_dec,
      i_commit.occ_dec_pid,
      i_commit.complete,
      i_commit.status,
      i_commit.llc_written,
      i_commit.evict,
      i_commit.par_repair,
      copy_full,
      copy_count,
      fwd_count,
      store_any,
      store_bank_idx
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0][2**SLOT_W-1:0] slot_owed_r;  // WB and ST slots with data not yet consumed
  logic commit_slot_user;
  logic release_wb_st;

  assign commit_slot_user = commit_live &&
      (i_commit.bank_wr_full || i_commit.bank_wr_part || i_commit.store_from_slot);
  assign release_wb_st = (release_cls_r == CLS_WB) || (release_cls_r == CLS_ST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_owed_r <= '0;
    end else begin
      if (release_r && release_wb_st) begin
        slot_owed_r[release_cls_r==CLS_ST][release_slot_r] <= 1'b0;
      end
      if (commit_slot_user) begin
        slot_owed_r[i_commit.op.cls==CLS_ST][i_commit.op.slot] <= 1'b1;
      end
    end
  end

  property p_commit_one_main;
    @(posedge i_clk) disable iff (!i_rst_n) commit_live |-> $onehot0(
        {i_commit.bank_rd_rsp, i_commit.bank_wr_full, i_commit.bank_wr_part, i_commit.wb_fwd}
    );
  endproperty
  assert property (p_commit_one_main)
  else $error("awl_data: commit with more than one bank command after the victim read");

  property p_commit_one_slot_user;
    @(posedge i_clk) disable iff (!i_rst_n)
    commit_live |-> !(i_commit.store_from_slot &&
                      (i_commit.bank_wr_full || i_commit.bank_wr_part));
  endproperty
  assert property (p_commit_one_slot_user)
  else $error("awl_data: one slot consumed twice by a commit");

  property p_slot_class;
    @(posedge i_clk) disable iff (!i_rst_n)
    commit_slot_user |-> (i_commit.op.cls == CLS_WB || i_commit.op.cls == CLS_ST);
  endproperty
  assert property (p_slot_class)
  else $error("awl_data: write data from a class without data slots");

  property p_slot_not_owed_twice;
    @(posedge i_clk) disable iff (!i_rst_n)
    commit_slot_user |-> !slot_owed_r[i_commit.op.cls==CLS_ST][i_commit.op.slot];
  endproperty
  assert property (p_slot_not_owed_twice)
  else $error("awl_data: slot committed again before its release");

  property p_release_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    release_r |-> (release_wb_st && slot_owed_r[release_cls_r==CLS_ST][release_slot_r]);
  endproperty
  assert property (p_release_once)
  else $error("awl_data: slot released without a pending write");

  property p_copy_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) copy_push |-> !copy_full;
  endproperty
  assert property (p_copy_no_overflow)
  else $error("awl_data: line store copy queue overflow");

  property p_one_store_write;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {copy_wr_r, bank_store_valid}
    );
  endproperty
  assert property (p_one_store_write)
  else $error("awl_data: two line store writes in one cycle");

  property p_inj_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        inj_target
    );
  endproperty
  assert property (p_inj_one_hot)
  else $error("awl_data: injection into more than one bank");
`endif

endmodule
