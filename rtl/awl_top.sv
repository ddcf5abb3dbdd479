// Last-level cache slice: ports and the wiring between its eight units.
module awl_top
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
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLICE_ID_W-1:0] i_slice_id,

    // CORE REQUEST
    input  logic                  i_creq_valid,
    output logic                  o_creq_ready,
    input  logic [    ADDR_W-1:0] i_creq_addr,
    input  logic [           1:0] i_creq_opcode,
    input  logic [     PID_W-1:0] i_creq_pid,
    input  logic [     SRC_W-1:0] i_creq_src,
    input  logic [    RTAG_W-1:0] i_creq_tag,
    input  logic                  i_cwd_valid,
    output logic                  o_cwd_ready,
    input  logic [    BEAT_W-1:0] i_cwd_data,
    input  logic [BEAT_BYTES-1:0] i_cwd_be,
    input  logic                  i_cwd_last,

    // CORE RESPONSE AND COMPLETION
    output logic              o_crsp_valid,
    input  logic              i_crsp_ready,
    output logic [BEAT_W-1:0] o_crsp_data,
    output logic [ SRC_W-1:0] o_crsp_src,
    output logic [RTAG_W-1:0] o_crsp_tag,
    output logic [       1:0] o_crsp_status,
    output logic              o_crsp_last,
    output logic              o_ccmp_valid,
    input  logic              i_ccmp_ready,
    output logic [ SRC_W-1:0] o_ccmp_src,
    output logic [RTAG_W-1:0] o_ccmp_tag,
    output logic [       1:0] o_ccmp_status,

    // CREDIT RETURNS
    output logic o_crd_rd,
    output logic o_crd_wb,
    output logic o_crd_st,

    // STASH REQUEST, DATA AND COMPLETION
    input  logic                  i_sreq_valid,
    output logic                  o_sreq_ready,
    input  logic [    ADDR_W-1:0] i_sreq_addr,
    input  logic [           1:0] i_sreq_opcode,
    input  logic [     PID_W-1:0] i_sreq_pid,
    input  logic [     SRC_W-1:0] i_sreq_src,
    input  logic [    RTAG_W-1:0] i_sreq_tag,
    input  logic                  i_sreq_hint,
    input  logic [    CORE_W-1:0] i_sreq_core,
    input  logic                  i_swd_valid,
    output logic                  o_swd_ready,
    input  logic [    BEAT_W-1:0] i_swd_data,
    input  logic [BEAT_BYTES-1:0] i_swd_be,
    input  logic                  i_swd_last,
    output logic                  o_scmp_valid,
    input  logic                  i_scmp_ready,
    output logic [     SRC_W-1:0] o_scmp_src,
    output logic [    RTAG_W-1:0] o_scmp_tag,
    output logic [           1:0] o_scmp_status,

    // HINT
    output logic              o_hint_valid,
    input  logic              i_hint_ready,
    output logic [CORE_W-1:0] o_hint_core,
    output logic [LINE_W-1:0] o_hint_line,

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

    // APB4 SLAVE
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // CONFIGURATION
  logic                                           misroute_en;
  stash_mode_e                                    stash_mode;
  logic        [  WEIGHT_W-1:0]                   weight_rd;
  logic        [  WEIGHT_W-1:0]                   weight_wb;
  logic        [  WEIGHT_W-1:0]                   weight_st;
  logic        [  WEIGHT_W-1:0]                   weight_mt;
  logic        [    LINE_W-1:0]                   maint_lo;
  logic        [    LINE_W-1:0]                   maint_hi;

  // PIPELINE
  logic                                           init_done;
  logic                                           issue_valid;
  pipe_op_t                                       issue_op;
  commit_t                                        commit;
  logic        [ TAG_BANKS-1:0]                   tag_bank_busy;
  logic        [ TAG_BANKS-1:0]                   tag_bank_stall;
  logic        [DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] bank_q_free;

  // RESERVATIONS FOR SLEEPERS
  logic        [RESV_CNT_W-1:0]                   resv_trk_count;
  logic        [RESV_CNT_W-1:0]                   resv_wb_count;
  resv_hold_t                                     issue_resv;
  resv_rank_t                                     p3_rank;

  // PARTITIONS AND STASH
  logic        [     PID_W-1:0]                   part_pid;
  part_entry_t                                    part_entry;
  logic        [     PARTS-1:0]                   part_over_max;
  logic        [     PARTS-1:0]                   part_above_min;
  logic        [     PARTS-1:0]                   part_at_max;
  logic                                           tbl_wr;
  logic        [     PID_W-1:0]                   tbl_wr_idx;
  part_entry_t                                    tbl_wr_entry;
  logic        [     PID_W-1:0]                   tbl_rd_idx;
  part_entry_t                                    tbl_rd_entry;
  logic        [     OCC_W-1:0]                   tbl_rd_occ;
  logic        [     PID_W-1:0]                   stash_pid;
  logic                                           stash_over_quota;
  logic                                           hint_drop;

  // TRACKER AND WRITE-BACK SEARCHES
  logic                                           lk_valid;
  logic        [    LINE_W-1:0]                   lk_line;
  logic        [ SET_IDX_W-1:0]                   lk_set;
  logic                                           lk_trk_hit;
  logic        [ TRK_IDX_W-1:0]                   lk_trk_idx;
  logic                                           lk_trk_mergeable;
  logic                                           lk_wb_hit;
  logic        [  WB_IDX_W-1:0]                   lk_wb_idx;
  logic                                           lk_wb_fwd_ok;
  logic        [  MAX_WAYS-1:0]                   lk_held_ways;
  logic        [  TRACKERS-1:0]                   trk_free;
  logic        [  TRACKERS-1:0]                   trk_sealed;
  logic        [WB_ENTRIES-1:0]                   wb_free;
  logic                                           evt_trk_close;
  logic                                           evt_wb_free;

  // MEMORY ISSUE
  logic                                           ar_valid;
  logic                                           ar_ready;
  logic        [ TRK_IDX_W-1:0]                   ar_trk;
  logic        [    LINE_W-1:0]                   ar_line;
  logic                                           aw_valid;
  logic                                           aw_ready;
  logic        [  WB_IDX_W-1:0]                   aw_wb;
  logic        [    LINE_W-1:0]                   aw_line;
  logic                                           fill_done_valid;
  logic        [ TRK_IDX_W-1:0]                   fill_done_trk;
  logic        [  AXI_ID_W-1:0]                   fill_done_buf;
  logic                                           fill_done_err;
  logic                                           b_valid;
  logic        [  WB_IDX_W-1:0]                   b_wb;
  logic                                           b_err;

  // FILLS AND LINE STORE
  logic                                           r_valid;
  logic        [  AXI_ID_W-1:0]                   r_id;
  logic                                           r_beat;
  logic        [    BEAT_W-1:0]                   r_data;
  logic        [ FILL_BUFS-1:0]                   fill_buf_busy;
  logic                                           fill_valid;
  logic                                           fill_ready;
  fill_cmd_t                                      fill;
  logic                                           fill_closed_valid;
  logic        [ TRK_IDX_W-1:0]                   fill_closed_trk;
  logic                                           wb_ready_valid;
  logic        [  WB_IDX_W-1:0]                   wb_ready_idx;
  logic                                           fwd_done_valid;
  logic        [  WB_IDX_W-1:0]                   fwd_done_idx;
  logic                                           ls_rd_valid;
  logic        [  WB_IDX_W-1:0]                   ls_rd_idx;
  logic                                           ls_rd_beat;
  logic        [    BEAT_W-1:0]                   ls_rdata;
  logic        [BEAT_BYTES-1:0]                   ls_rstrb;

  // INGRESS DATA SLOTS
  logic                                           slot_rd_valid;
  cls_e                                           slot_rd_cls;
  logic        [    SLOT_W-1:0]                   slot_rd_slot;
  logic        [ LINE_BITS-1:0]                   slot_rd_data;
  logic        [LINE_BYTES-1:0]                   slot_rd_be;
  logic                                           slot_release;
  cls_e                                           slot_release_cls;
  logic        [    SLOT_W-1:0]                   slot_release_slot;

  // ERROR RESPONSES, INTERNAL AND MAINTENANCE OPERATIONS
  logic                                           err_rsp_valid;
  logic                                           err_rsp_ready;
  logic        [     SRC_W-1:0]                   err_rsp_src;
  logic        [    RTAG_W-1:0]                   err_rsp_tag;
  logic                                           in_valid;
  logic                                           in_ready;
  pipe_op_t                                       in_op;
  logic                                           mt_valid;
  logic                                           mt_ready;
  pipe_op_t                                       mt_op;

  // ERRORS, LOGS AND INJECTION
  logic                                           misroute;
  logic        [    LINE_W-1:0]                   misroute_line;
  logic                                           par_err;
  logic        [ SET_IDX_W-1:0]                   par_err_set;
  logic        [ WAY_IDX_W-1:0]                   par_err_way;
  logic                                           par_lost_dirty;
  logic                                           par_inexact;
  logic        [DATA_BANKS-1:0]                   ecc_corr;
  logic        [DATA_BANKS-1:0]                   ecc_uncorr;
  logic        [DATA_BANKS-1:0][      LINE_W-1:0] ecc_line;
  logic                                           rd_err;
  logic        [    LINE_W-1:0]                   rd_err_line;
  logic                                           wr_err;
  logic        [    LINE_W-1:0]                   wr_err_line;
  logic                                           inj_single;
  logic                                           inj_double;
  logic                                           inj_data_done;
  logic                                           inj_parity;
  logic                                           inj_parity_done;

  // HANDSHAKES BEFORE THE RESET GATE
  logic                                           creq_ready;
  logic                                           cwd_ready;
  logic                                           sreq_ready;
  logic                                           swd_ready;
  logic                                           crsp_valid;
  logic                                           ccmp_valid;
  logic                                           scmp_valid;
  logic                                           hint_valid;
  logic                                           crd_rd;
  logic                                           crd_wb;
  logic                                           crd_st;
  logic                                           axi_awvalid;
  logic                                           axi_wvalid;
  logic                                           axi_arvalid;
  logic                                           axi_bready;
  logic                                           axi_rready;
  logic                                           apb_pready;
  logic                                           apb_pslverr;
  logic        [APB_DATA_W-1:0]                   apb_prdata;

  // INGRESS
  awl_ingress #(
      .SETS      (SETS),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS)
  ) u_ingress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slice_id         (i_slice_id),
      .i_creq_valid       (i_creq_valid),
      .o_creq_ready       (creq_ready),
      .i_creq_addr        (i_creq_addr),
      .i_creq_opcode      (i_creq_opcode),
      .i_creq_pid         (i_creq_pid),
      .i_creq_src         (i_creq_src),
      .i_creq_tag         (i_creq_tag),
      .i_cwd_valid        (i_cwd_valid),
      .o_cwd_ready        (cwd_ready),
      .i_cwd_data         (i_cwd_data),
      .i_cwd_be           (i_cwd_be),
      .i_cwd_last         (i_cwd_last),
      .o_ccmp_valid       (ccmp_valid),
      .i_ccmp_ready       (i_ccmp_ready),
      .o_ccmp_src         (o_ccmp_src),
      .o_ccmp_tag         (o_ccmp_tag),
      .o_ccmp_status      (o_ccmp_status),
      .o_crd_rd           (crd_rd),
      .o_crd_wb           (crd_wb),
      .o_crd_st           (crd_st),
      .i_sreq_valid       (i_sreq_valid),
      .o_sreq_ready       (sreq_ready),
      .i_sreq_addr        (i_sreq_addr),
      .i_sreq_opcode      (i_sreq_opcode),
      .i_sreq_pid         (i_sreq_pid),
      .i_sreq_src         (i_sreq_src),
      .i_sreq_tag         (i_sreq_tag),
      .i_sreq_hint        (i_sreq_hint),
      .i_sreq_core        (i_sreq_core),
      .i_swd_valid        (i_swd_valid),
      .o_swd_ready        (swd_ready),
      .i_swd_data         (i_swd_data),
      .i_swd_be           (i_swd_be),
      .i_swd_last         (i_swd_last),
      .o_scmp_valid       (scmp_valid),
      .i_scmp_ready       (i_scmp_ready),
      .o_scmp_src         (o_scmp_src),
      .o_scmp_tag         (o_scmp_tag),
      .o_scmp_status      (o_scmp_status),
      .i_misroute_en      (misroute_en),
      .i_stash_mode       (stash_mode),
      .i_weight_rd        (weight_rd),
      .i_weight_wb        (weight_wb),
      .i_weight_st        (weight_st),
      .i_weight_mt        (weight_mt),
      .i_mt_valid         (mt_valid),
      .o_mt_ready         (mt_ready),
      .i_mt_op            (mt_op),
      .i_in_valid         (in_valid),
      .o_in_ready         (in_ready),
      .i_in_op            (in_op),
      .i_init_done        (init_done),
      .i_tag_bank_busy    (tag_bank_busy),
      .i_tag_bank_stall   (tag_bank_stall),
      .i_bank_q_free      (bank_q_free),
      .o_issue_valid      (issue_valid),
      .o_issue_op         (issue_op),
      .i_commit           (commit),
      .o_resv_trk_count   (resv_trk_count),
      .o_resv_wb_count    (resv_wb_count),
      .o_issue_resv       (issue_resv),
      .o_p3_rank          (p3_rank),
      .i_evt_trk_close    (evt_trk_close),
      .i_evt_wb_free      (evt_wb_free),
      .i_slot_rd_valid    (slot_rd_valid),
      .i_slot_rd_cls      (slot_rd_cls),
      .i_slot_rd_slot     (slot_rd_slot),
      .o_slot_rd_data     (slot_rd_data),
      .o_slot_rd_be       (slot_rd_be),
      .i_slot_release     (slot_release),
      .i_slot_release_cls (slot_release_cls),
      .i_slot_release_slot(slot_release_slot),
      .o_err_rsp_valid    (err_rsp_valid),
      .i_err_rsp_ready    (err_rsp_ready),
      .o_err_rsp_src      (err_rsp_src),
      .o_err_rsp_tag      (err_rsp_tag),
      .o_misroute         (misroute),
      .o_misroute_line    (misroute_line)
  );

  // TAG PIPELINE
  awl_tagpipe #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_tagpipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (init_done),
      .i_issue_valid     (issue_valid),
      .i_issue_op        (issue_op),
      .i_issue_resv      (issue_resv),
      .i_p3_rank         (p3_rank),
      .o_tag_bank_busy   (tag_bank_busy),
      .o_tag_bank_stall  (tag_bank_stall),
      .o_part_pid        (part_pid),
      .i_part_entry      (part_entry),
      .i_part_over_max   (part_over_max),
      .i_part_above_min  (part_above_min),
      .i_part_at_max     (part_at_max),
      .o_stash_pid       (stash_pid),
      .i_stash_over_quota(stash_over_quota),
      .o_lk_valid        (lk_valid),
      .o_lk_line         (lk_line),
      .o_lk_set          (lk_set),
      .i_lk_trk_hit      (lk_trk_hit),
      .i_lk_trk_idx      (lk_trk_idx),
      .i_lk_trk_mergeable(lk_trk_mergeable),
      .i_lk_wb_hit       (lk_wb_hit),
      .i_lk_wb_idx       (lk_wb_idx),
      .i_lk_wb_fwd_ok    (lk_wb_fwd_ok),
      .i_lk_held_ways    (lk_held_ways),
      .i_trk_free        (trk_free),
      .i_trk_sealed      (trk_sealed),
      .i_wb_free         (wb_free),
      .i_resv_trk_count  (resv_trk_count),
      .i_resv_wb_count   (resv_wb_count),
      .i_bank_q_free     (bank_q_free),
      .i_maint_lo        (maint_lo),
      .i_maint_hi        (maint_hi),
      .i_inj_parity      (inj_parity),
      .o_inj_parity_done (inj_parity_done),
      .o_par_err         (par_err),
      .o_par_err_set     (par_err_set),
      .o_par_err_way     (par_err_way),
      .o_par_lost_dirty  (par_lost_dirty),
      .o_par_inexact     (par_inexact),
      .o_commit          (commit)
  );

  // TRACKERS AND WRITE-BACK BUFFER
  awl_mshr #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_mshr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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

  // MEMORY PORT
  awl_axi #(
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awlock     (o_axi_awlock),
      .o_axi_awcache    (o_axi_awcache),
      .o_axi_awprot     (o_axi_awprot),
      .o_axi_awqos      (o_axi_awqos),
      .o_axi_awvalid    (axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .o_axi_wvalid     (axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (axi_bready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arlock     (o_axi_arlock),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .o_axi_arqos      (o_axi_arqos),
      .o_axi_arvalid    (axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (axi_rready),
      .i_ar_valid       (ar_valid),
      .o_ar_ready       (ar_ready),
      .i_ar_trk         (ar_trk),
      .i_ar_line        (ar_line),
      .i_aw_valid       (aw_valid),
      .o_aw_ready       (aw_ready),
      .i_aw_wb          (aw_wb),
      .i_aw_line        (aw_line),
      .o_r_valid        (r_valid),
      .o_r_id           (r_id),
      .o_r_beat         (r_beat),
      .o_r_data         (r_data),
      .i_fill_buf_busy  (fill_buf_busy),
      .o_fill_done_valid(fill_done_valid),
      .o_fill_done_trk  (fill_done_trk),
      .o_fill_done_buf  (fill_done_buf),
      .o_fill_done_err  (fill_done_err),
      .o_ls_rd_valid    (ls_rd_valid),
      .o_ls_rd_idx      (ls_rd_idx),
      .o_ls_rd_beat     (ls_rd_beat),
      .i_ls_rdata       (ls_rdata),
      .i_ls_rstrb       (ls_rstrb),
      .o_b_valid        (b_valid),
      .o_b_wb           (b_wb),
      .o_b_err          (b_err)
  );

  // DATA BANKS
  awl_data #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_data (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .o_rsp_valid        (crsp_valid),
      .i_rsp_ready        (i_crsp_ready),
      .o_rsp_data         (o_crsp_data),
      .o_rsp_src          (o_crsp_src),
      .o_rsp_tag          (o_crsp_tag),
      .o_rsp_status       (o_crsp_status),
      .o_rsp_last         (o_crsp_last),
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
      .o_inj_done         (inj_data_done),
      .o_ecc_corr         (ecc_corr),
      .o_ecc_uncorr       (ecc_uncorr),
      .o_ecc_line         (ecc_line)
  );

  // PARTITION TABLE
  awl_part #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_part (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pid         (part_pid),
      .o_entry       (part_entry),
      .o_over_max    (part_over_max),
      .o_above_min   (part_above_min),
      .o_at_max      (part_at_max),
      .i_commit      (commit),
      .i_tbl_wr      (tbl_wr),
      .i_tbl_wr_idx  (tbl_wr_idx),
      .i_tbl_wr_entry(tbl_wr_entry),
      .i_rd_idx      (tbl_rd_idx),
      .o_rd_entry    (tbl_rd_entry),
      .o_rd_occ      (tbl_rd_occ)
  );

  // STASH
  awl_stash u_stash (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_q_pid            (stash_pid),
      .o_q_over_quota     (stash_over_quota),
      .i_part_at_max      (part_at_max),
      .i_commit           (commit),
      .i_slot_release     (slot_release),
      .i_slot_release_cls (slot_release_cls),
      .i_slot_release_slot(slot_release_slot),
      .o_hint_valid       (hint_valid),
      .i_hint_ready       (i_hint_ready),
      .o_hint_core        (o_hint_core),
      .o_hint_line        (o_hint_line),
      .o_hint_drop        (hint_drop)
  );

  // REGISTERS AND MAINTENANCE
  awl_cfg #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_prdata     (apb_prdata),
      .o_apb_pready     (apb_pready),
      .o_apb_pslverr    (apb_pslverr),
      .o_irq            (o_irq),
      .o_misroute_en    (misroute_en),
      .o_stash_mode     (stash_mode),
      .o_weight_rd      (weight_rd),
      .o_weight_wb      (weight_wb),
      .o_weight_st      (weight_st),
      .o_weight_mt      (weight_mt),
      .o_tbl_wr         (tbl_wr),
      .o_tbl_wr_idx     (tbl_wr_idx),
      .o_tbl_wr_entry   (tbl_wr_entry),
      .o_tbl_rd_idx     (tbl_rd_idx),
      .i_tbl_rd_entry   (tbl_rd_entry),
      .i_tbl_rd_occ     (tbl_rd_occ),
      .o_mt_valid       (mt_valid),
      .i_mt_ready       (mt_ready),
      .o_mt_op          (mt_op),
      .o_maint_lo       (maint_lo),
      .o_maint_hi       (maint_hi),
      .i_commit         (commit),
      .i_wb_free        (wb_free),
      .i_init_done      (init_done),
      .i_par_err        (par_err),
      .i_par_err_set    (par_err_set),
      .i_par_err_way    (par_err_way),
      .i_par_lost_dirty (par_lost_dirty),
      .i_par_inexact    (par_inexact),
      .i_ecc_corr       (ecc_corr),
      .i_ecc_uncorr     (ecc_uncorr),
      .i_ecc_line       (ecc_line),
      .i_rd_err         (rd_err),
      .i_rd_err_line    (rd_err_line),
      .i_wr_err         (wr_err),
      .i_wr_err_line    (wr_err_line),
      .i_misroute       (misroute),
      .i_misroute_line  (misroute_line),
      .i_hint_drop      (hint_drop),
      .o_inj_single     (inj_single),
      .o_inj_double     (inj_double),
      .i_inj_data_done  (inj_data_done),
      .o_inj_parity     (inj_parity),
      .i_inj_parity_done(inj_parity_done)
  );

  // PORTS IN RESET
  // These outputs come from unit registers, which clear only at the first clock edge of a reset.
  // The gate keeps them low from the first cycle in which i_rst_n is low, so no transfer is made
  // while the logic behind a port is in reset.
  assign o_creq_ready  = i_rst_n && creq_ready;
  assign o_cwd_ready   = i_rst_n && cwd_ready;
  assign o_sreq_ready  = i_rst_n && sreq_ready;
  assign o_swd_ready   = i_rst_n && swd_ready;
  assign o_crsp_valid  = i_rst_n && crsp_valid;
  assign o_ccmp_valid  = i_rst_n && ccmp_valid;
  assign o_scmp_valid  = i_rst_n && scmp_valid;
  assign o_hint_valid  = i_rst_n && hint_valid;
  assign o_crd_rd      = i_rst_n && crd_rd;
  assign o_crd_wb      = i_rst_n && crd_wb;
  assign o_crd_st      = i_rst_n && crd_st;
  assign o_axi_awvalid = i_rst_n && axi_awvalid;
  assign o_axi_wvalid  = i_rst_n && axi_wvalid;
  assign o_axi_arvalid = i_rst_n && axi_arvalid;
  assign o_axi_bready  = i_rst_n && axi_bready;
  assign o_axi_rready  = i_rst_n && axi_rready;
  assign o_apb_pready  = i_rst_n && apb_pready;
  assign o_apb_pslverr = i_rst_n && apb_pslverr;
  assign o_apb_prdata  = i_rst_n ? apb_prdata : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ports_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !(o_creq_ready || o_cwd_ready || o_sreq_ready || o_swd_ready ||
                                    o_crsp_valid || o_ccmp_valid || o_scmp_valid || o_hint_valid ||
                                    o_crd_rd || o_crd_wb || o_crd_st || o_axi_awvalid ||
                                    o_axi_wvalid || o_axi_arvalid || o_axi_bready ||
                                    o_axi_rready || o_apb_pready || o_apb_pslverr ||
                                    (o_apb_prdata != '0));
  endproperty
  assert property (p_ports_quiet_in_reset)
  else $error("awl_top: handshake output high in reset");
`endif

endmodule
