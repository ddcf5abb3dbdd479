// Register block with the partition table behind it, on flat ports for the C++ test.
module awl_cfg_harness
  import awl_pkg::*;
#(
    parameter int SETS = 16,
    parameter int WAYS = 4,
    parameter int WB_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // CONTROL
    output logic                misroute_en,
    output logic [         1:0] stash_mode,
    output logic [WEIGHT_W-1:0] weight_rd,
    output logic [WEIGHT_W-1:0] weight_wb,
    output logic [WEIGHT_W-1:0] weight_st,
    output logic [WEIGHT_W-1:0] weight_mt,
    output logic                tbl_wr,
    output logic [   PID_W-1:0] tbl_wr_idx,

    // MAINTENANCE
    output logic                 mt_valid,
    input  logic                 mt_ready,
    output logic [          2:0] mt_cls,
    output logic [          2:0] mt_opcode,
    output logic [   LINE_W-1:0] mt_line,
    output logic [WAY_IDX_W-1:0] mt_way,
    output logic                 mt_by_pid,
    output logic [    PID_W-1:0] mt_pid,
    output logic [   LINE_W-1:0] maint_lo,
    output logic [   LINE_W-1:0] maint_hi,

    // COMMIT
    input logic                  c_valid,
    input logic                  c_ret,
    input logic [           2:0] c_cls,
    input logic                  c_hit,
    input logic                  c_evict,
    input logic                  c_wb_alloc,
    input logic [  WB_IDX_W-1:0] c_wb,
    input logic                  c_occ_inc,
    input logic                  c_occ_dec,
    input logic [     PID_W-1:0] c_pid,
    input logic [     PID_W-1:0] c_dec_pid,
    input logic [WB_ENTRIES-1:0] wb_free,
    input logic                  init_done,

    // EVENTS
    input  logic                 par_err,
    input  logic [SET_IDX_W-1:0] par_err_set,
    input  logic [WAY_IDX_W-1:0] par_err_way,
    input  logic                 par_lost_dirty,
    input  logic                 par_inexact,
    input  logic [          3:0] ecc_corr,
    input  logic [          3:0] ecc_uncorr,
    input  logic [   LINE_W-1:0] ecc_line0,
    input  logic [   LINE_W-1:0] ecc_line1,
    input  logic [   LINE_W-1:0] ecc_line2,
    input  logic [   LINE_W-1:0] ecc_line3,
    input  logic                 rd_err,
    input  logic [   LINE_W-1:0] rd_err_line,
    input  logic                 wr_err,
    input  logic [   LINE_W-1:0] wr_err_line,
    input  logic                 misroute,
    input  logic [   LINE_W-1:0] misroute_line,
    input  logic                 hint_drop,
    output logic                 inj_single,
    output logic                 inj_double,
    input  logic                 inj_data_done,
    output logic                 inj_parity,
    input  logic                 inj_parity_done,

    // SIZE SEEN BY THE TEST
    output logic [31:0] cfg_sets,
    output logic [31:0] cfg_ways,
    output logic [31:0] cfg_wb_entries
);

  stash_mode_e                              stash_mode_out;
  part_entry_t                              tbl_wr_entry;
  logic        [     PID_W-1:0]             tbl_rd_idx;
  part_entry_t                              tbl_rd_entry;
  logic        [     OCC_W-1:0]             tbl_rd_occ;
  // The test sees only the fields that maintenance sets.
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t                                 mt_op;
  /* verilator lint_on UNUSEDSIGNAL */
  commit_t                                  commit;
  // Lookup outputs of the partition table are not part of this test.
  /* verilator lint_off UNUSEDSIGNAL */
  part_entry_t                              part_entry;
  logic        [     PARTS-1:0]             over_max;
  logic        [     PARTS-1:0]             above_min;
  logic        [     PARTS-1:0]             at_max;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [DATA_BANKS-1:0][LINE_W-1:0] ecc_line;

  assign cfg_sets       = SETS;
  assign cfg_ways       = WAYS;
  assign cfg_wb_entries = WB_ENTRIES;

  always_comb begin
    commit             = '0;
    commit.valid       = c_valid;
    commit.ret         = c_ret;
    commit.op.cls      = cls_e'(c_cls);
    commit.op.pid      = c_pid;
    commit.hit         = c_hit;
    commit.evict       = c_evict;
    commit.wb_alloc    = c_wb_alloc;
    commit.wb          = c_wb;
    commit.occ_inc     = c_occ_inc;
    commit.occ_dec     = c_occ_dec;
    commit.occ_dec_pid = c_dec_pid;
  end

  assign ecc_line   = {ecc_line3, ecc_line2, ecc_line1, ecc_line0};
  assign stash_mode = stash_mode_out;
  assign mt_cls     = mt_op.cls;
  assign mt_opcode  = mt_op.op;
  assign mt_line    = mt_op.line;
  assign mt_way     = mt_op.way;
  assign mt_by_pid  = mt_op.by_pid;
  assign mt_pid     = mt_op.pid;

  awl_cfg #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_cfg (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (pstrb),
      .i_apb_pprot      (3'b000),
      .o_apb_prdata     (prdata),
      .o_apb_pready     (pready),
      .o_apb_pslverr    (pslverr),
      .o_irq            (irq),
      .o_misroute_en    (misroute_en),
      .o_stash_mode     (stash_mode_out),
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

  awl_part #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_part (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pid         ('0),
      .o_entry       (part_entry),
      .o_over_max    (over_max),
      .o_above_min   (above_min),
      .o_at_max      (at_max),
      .i_commit      (commit),
      .i_tbl_wr      (tbl_wr),
      .i_tbl_wr_idx  (tbl_wr_idx),
      .i_tbl_wr_entry(tbl_wr_entry),
      .i_rd_idx      (tbl_rd_idx),
      .o_rd_entry    (tbl_rd_entry),
      .o_rd_occ      (tbl_rd_occ)
  );

endmodule
