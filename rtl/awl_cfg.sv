// APB4 registers, error logs and counters, interrupt, partition staging and maintenance control.
module awl_cfg
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16,
    parameter int WB_ENTRIES = 16
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_apb_psel,
    input  logic                                     i_apb_penable,
    input  logic                                     i_apb_pwrite,
    // Bits 1:0 of the byte address are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [APB_ADDR_W-1:0]             i_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [APB_DATA_W-1:0]             i_apb_pwdata,
    input  logic        [           3:0]             i_apb_pstrb,
    // Protection attributes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           2:0]             i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [APB_DATA_W-1:0]             o_apb_prdata,
    output logic                                     o_apb_pready,
    output logic                                     o_apb_pslverr,
    output logic                                     o_irq,
    output logic                                     o_misroute_en,
    output stash_mode_e                              o_stash_mode,
    output logic        [  WEIGHT_W-1:0]             o_weight_rd,
    output logic        [  WEIGHT_W-1:0]             o_weight_wb,
    output logic        [  WEIGHT_W-1:0]             o_weight_st,
    output logic        [  WEIGHT_W-1:0]             o_weight_mt,
    output logic                                     o_tbl_wr,
    output logic        [     PID_W-1:0]             o_tbl_wr_idx,
    output part_entry_t                              o_tbl_wr_entry,
    output logic        [     PID_W-1:0]             o_tbl_rd_idx,
    input  part_entry_t                              i_tbl_rd_entry,
    input  logic        [     OCC_W-1:0]             i_tbl_rd_occ,
    output logic                                     o_mt_valid,
    input  logic                                     i_mt_ready,
    output pipe_op_t                                 o_mt_op,
    output logic        [    LINE_W-1:0]             o_maint_lo,
    output logic        [    LINE_W-1:0]             o_maint_hi,
    // Each unit reads only its own fields of the shared commit record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t                                  i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [WB_ENTRIES-1:0]             i_wb_free,
    input  logic                                     i_init_done,
    input  logic                                     i_par_err,
    input  logic        [ SET_IDX_W-1:0]             i_par_err_set,
    input  logic        [ WAY_IDX_W-1:0]             i_par_err_way,
    input  logic                                     i_par_lost_dirty,
    input  logic                                     i_par_inexact,
    input  logic        [DATA_BANKS-1:0]             i_ecc_corr,
    input  logic        [DATA_BANKS-1:0]             i_ecc_uncorr,
    input  logic        [DATA_BANKS-1:0][LINE_W-1:0] i_ecc_line,
    input  logic                                     i_rd_err,
    input  logic        [    LINE_W-1:0]             i_rd_err_line,
    input  logic                                     i_wr_err,
    input  logic        [    LINE_W-1:0]             i_wr_err_line,
    input  logic                                     i_misroute,
    input  logic        [    LINE_W-1:0]             i_misroute_line,
    input  logic                                     i_hint_drop,
    output logic                                     o_inj_single,
    output logic                                     o_inj_double,
    input  logic                                     i_inj_data_done,
    output logic                                     o_inj_parity,
    input  logic                                     i_inj_parity_done
);

  // FIELDS AND RESET VALUES
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4157_4C01;
  localparam logic [2:0] CTRL_RESET = 3'b101;  // misroute check on, LLC plus hint
  localparam logic [4*WEIGHT_W-1:0] WEIGHT_RESET = 16'h1224;
  localparam int LINE_HI_W = LINE_W - 32;  // line address bits 41:32 in the log registers
  localparam int ADDR_HI_W = ADDR_W - 32;  // byte address bits 47:32 in the range registers
  localparam int LOG_VALID = 31;
  localparam int LOG_FLAG = 30;  // uncorrectable (ECC) or write (AXI)
  localparam int MAINT_CMD_W = 2 + PID_W;
  localparam int MAINT_START = 31;
  localparam int PART_COMMIT_BIT = 0;

  // Interrupt bits
  localparam int IRQS = 9;
  localparam int IRQ_MAINT_DONE = 0;
  localparam int IRQ_ECC_CORR = 1;
  localparam int IRQ_ECC_UNCORR = 2;
  localparam int IRQ_TAG_PARITY = 3;
  localparam int IRQ_AXI_RD = 4;
  localparam int IRQ_AXI_WR = 5;
  localparam int IRQ_MISROUTE = 6;
  localparam int IRQ_HINT_DROP = 7;
  localparam int IRQ_LOST_DIRTY = 8;

  // Counters, the saturating error counters first
  localparam int COUNT_W = 32;
  localparam int ADD_W = 3;
  localparam int COUNTERS = 12;
  localparam int SATURATING = 8;
  localparam int CNT_ECC_CORR = 0;
  localparam int CNT_ECC_UNCORR = 1;
  localparam int CNT_TAG_PARITY = 2;
  localparam int CNT_AXI_RD = 3;
  localparam int CNT_AXI_WR = 4;
  localparam int CNT_MISROUTE = 5;
  localparam int CNT_HINT_DROP = 6;
  localparam int CNT_LOST_DIRTY = 7;
  localparam int CNT_HIT = 8;
  localparam int CNT_MISS = 9;
  localparam int CNT_EVICT = 10;
  localparam int CNT_WB = 11;

  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_ARB_WEIGHT,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_PART_SEL,
    SEL_PART_MASK,
    SEL_PART_MIN,
    SEL_PART_MAX,
    SEL_PART_CFG,
    SEL_PART_COMMIT,
    SEL_MAINT_CMD,
    SEL_MAINT_LO_L,
    SEL_MAINT_LO_H,
    SEL_MAINT_HI_L,
    SEL_MAINT_HI_H,
    SEL_MAINT_STATUS,
    SEL_ECC_CORR_COUNT,
    SEL_ECC_UNCORR_COUNT,
    SEL_TAG_PARITY_COUNT,
    SEL_AXI_RD_ERR_COUNT,
    SEL_AXI_WR_ERR_COUNT,
    SEL_MISROUTE_COUNT,
    SEL_HINT_DROP_COUNT,
    SEL_LOST_DIRTY_COUNT,
    SEL_ECC_LOG_L,
    SEL_ECC_LOG_H,
    SEL_TAG_PARITY_LOG,
    SEL_AXI_ERR_LOG_L,
    SEL_AXI_ERR_LOG_H,
    SEL_MISROUTE_LOG_L,
    SEL_MISROUTE_LOG_H,
    SEL_INJECT,
    SEL_HIT_COUNT,
    SEL_MISS_COUNT,
    SEL_EVICT_COUNT,
    SEL_WB_COUNT,
    SEL_OCC,
    SEL_LIVE_MASK,
    SEL_LIVE_MIN,
    SEL_LIVE_MAX,
    SEL_LIVE_CFG
  } reg_sel_e;

  // APB
  logic                                     capture;
  logic      [ APB_ADDR_W-1:0]              addr;
  reg_sel_e                                 sel;
  logic                                     writable;
  logic                                     start_busy;
  logic                                     refuse;
  logic      [ APB_DATA_W-1:0]              rdata;
  logic                                     pready_r;
  logic                                     pslverr_r;
  logic      [ APB_DATA_W-1:0]              prdata_r;
  logic                                     wr_r;
  reg_sel_e                                 wr_sel_r;
  logic                                     tbl_wr_r;
  logic      [ APB_DATA_W-1:0]              wdata;

  // CONTROL
  logic      [            2:0]              ctrl_r;
  logic      [ 4*WEIGHT_W-1:0]              weight_r;
  logic      [       IRQS-1:0]              irq_enable_r;
  logic      [       IRQS-1:0]              irq_status_r;
  logic      [       IRQS-1:0]              irq_status_nxt;
  logic      [       IRQS-1:0]              irq_enable_nxt;
  logic      [       IRQS-1:0]              irq_set;
  logic                                     irq_r;
  logic                                     occ_inexact_r;
  logic      [            2:0]              inject_r;
  logic      [            2:0]              inject_nxt;

  // PARTITION STAGING
  logic      [      PID_W-1:0]              part_sel_r;
  logic      [   MAX_WAYS-1:0]              part_mask_r;
  logic      [      OCC_W-1:0]              part_min_r;
  logic      [      OCC_W-1:0]              part_max_r;
  logic      [            2:0]              part_cfg_r;
  enf_mode_e                                part_mode;

  // MAINTENANCE
  logic      [MAINT_CMD_W-1:0]              maint_cmd_r;
  logic      [     ADDR_W-1:0]              maint_lo_r;
  logic      [     ADDR_W-1:0]              maint_hi_r;
  logic                                     maint_start;
  logic                                     maint_busy;
  logic                                     maint_finish;
  logic                                     maint_wr_err;
  logic                                     maint_done_r;
  logic                                     maint_wr_err_r;

  // COUNTERS AND LOGS
  logic      [   COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic      [   COUNTERS-1:0][  ADD_W-1:0] count_add;
  logic                                     commit_live;
  logic                                     commit_request;
  logic                                     ecc_any;
  logic                                     ecc_pick_uncorr;
  logic      [     LINE_W-1:0]              ecc_pick_line;
  logic      [     LINE_W-1:0]              ecc_log_line_r;
  logic                                     ecc_log_uncorr_r;
  logic                                     ecc_log_valid_r;
  logic      [  SET_IDX_W-1:0]              tag_log_set_r;
  logic      [  WAY_IDX_W-1:0]              tag_log_way_r;
  logic                                     tag_log_valid_r;
  logic      [     LINE_W-1:0]              axi_log_line_r;
  logic                                     axi_log_write_r;
  logic                                     axi_log_valid_r;
  logic      [     LINE_W-1:0]              misroute_log_line_r;
  logic                                     misroute_log_valid_r;

  // Write strobes, one per register with write side effects
  logic                                     wr_ctrl;
  logic                                     wr_weight;
  logic                                     wr_status;
  logic                                     wr_irq_status;
  logic                                     wr_irq_enable;
  logic                                     wr_part_sel;
  logic                                     wr_part_mask;
  logic                                     wr_part_min;
  logic                                     wr_part_max;
  logic                                     wr_part_cfg;
  logic                                     wr_maint_cmd;
  logic                                     wr_maint_lo_l;
  logic                                     wr_maint_lo_h;
  logic                                     wr_maint_hi_l;
  logic                                     wr_maint_hi_h;
  logic                                     wr_maint_status;
  logic                                     wr_ecc_log;
  logic                                     wr_tag_log;
  logic                                     wr_axi_log;
  logic                                     wr_misroute_log;
  logic                                     wr_inject;

  function automatic logic [ADD_W-1:0] ones(input logic [DATA_BANKS-1:0] bits);
    logic [ADD_W-1:0] sum = '0;
    for (int b = 0; b < DATA_BANKS; b++) sum += ADD_W'(bits[b]);
    return sum;
  endfunction

  function automatic logic [COUNT_W-1:0] count_next(
      input logic [COUNT_W-1:0] count, input logic [ADD_W-1:0] add, input logic saturate);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(add);
    return (saturate && sum[COUNT_W]) ? '1 : sum[COUNT_W-1:0];
  endfunction

  // ADDRESS DECODE
  assign addr = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    sel = SEL_NONE;
    if (addr[11:7] == 5'b0_0100) begin
      sel = SEL_OCC;  // 0x200 to 0x27C
    end else if (addr[11:9] == 3'b010) begin
      case (addr[3:2])  // 0x400 to 0x5FC, four words per partition
        2'd0:    sel = SEL_LIVE_MASK;
        2'd1:    sel = SEL_LIVE_MIN;
        2'd2:    sel = SEL_LIVE_MAX;
        default: sel = SEL_LIVE_CFG;
      endcase
    end else begin
      case (addr)
        12'h000: sel = SEL_ID;
        12'h004: sel = SEL_CTRL;
        12'h008: sel = SEL_ARB_WEIGHT;
        12'h00C: sel = SEL_STATUS;
        12'h010: sel = SEL_IRQ_STATUS;
        12'h014: sel = SEL_IRQ_ENABLE;
        12'h020: sel = SEL_PART_SEL;
        12'h024: sel = SEL_PART_MASK;
        12'h028: sel = SEL_PART_MIN;
        12'h02C: sel = SEL_PART_MAX;
        12'h030: sel = SEL_PART_CFG;
        12'h034: sel = SEL_PART_COMMIT;
        12'h040: sel = SEL_MAINT_CMD;
        12'h044: sel = SEL_MAINT_LO_L;
        12'h048: sel = SEL_MAINT_LO_H;
        12'h04C: sel = SEL_MAINT_HI_L;
        12'h050: sel = SEL_MAINT_HI_H;
        12'h054: sel = SEL_MAINT_STATUS;
        12'h060: sel = SEL_ECC_CORR_COUNT;
        12'h064: sel = SEL_ECC_UNCORR_COUNT;
        12'h068: sel = SEL_TAG_PARITY_COUNT;
        12'h06C: sel = SEL_AXI_RD_ERR_COUNT;
        12'h070: sel = SEL_AXI_WR_ERR_COUNT;
        12'h074: sel = SEL_MISROUTE_COUNT;
        12'h078: sel = SEL_HINT_DROP_COUNT;
        12'h07C: sel = SEL_LOST_DIRTY_COUNT;
        12'h080: sel = SEL_ECC_LOG_L;
        12'h084: sel = SEL_ECC_LOG_H;
        12'h088: sel = SEL_TAG_PARITY_LOG;
        12'h090: sel = SEL_AXI_ERR_LOG_L;
        12'h094: sel = SEL_AXI_ERR_LOG_H;
        12'h098: sel = SEL_MISROUTE_LOG_L;
        12'h09C: sel = SEL_MISROUTE_LOG_H;
        12'h0A0: sel = SEL_INJECT;
        12'h0C0: sel = SEL_HIT_COUNT;
        12'h0C4: sel = SEL_MISS_COUNT;
        12'h0C8: sel = SEL_EVICT_COUNT;
        12'h0CC: sel = SEL_WB_COUNT;
        default: sel = SEL_NONE;
      endcase
    end
  end

  assign o_tbl_rd_idx = (addr[11:9] == 3'b010) ? addr[8:4] : addr[6:2];

  always_comb begin
    case (sel)
      SEL_CTRL, SEL_ARB_WEIGHT, SEL_STATUS, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_PART_SEL,
          SEL_PART_MASK, SEL_PART_MIN, SEL_PART_MAX, SEL_PART_CFG, SEL_PART_COMMIT, SEL_MAINT_CMD,
          SEL_MAINT_LO_L, SEL_MAINT_LO_H, SEL_MAINT_HI_L, SEL_MAINT_HI_H, SEL_MAINT_STATUS,
          SEL_ECC_LOG_H, SEL_TAG_PARITY_LOG, SEL_AXI_ERR_LOG_H, SEL_MISROUTE_LOG_H, SEL_INJECT:
      writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  // ACCESS CHECK
  // The check and the read are made in the setup phase and registered, so every APB output comes
  // from a flop. A start is judged by the busy state that the access phase will see, and only a
  // finishing command can change it in between.
  assign capture = i_apb_psel && !(i_apb_penable && pready_r);
  assign start_busy = (sel == SEL_MAINT_CMD) && i_apb_pwdata[MAINT_START] && maint_busy &&
      !maint_finish;
  assign refuse = (sel == SEL_NONE) ||
      (i_apb_pwrite && (!writable || (i_apb_pstrb != 4'b1111) || start_busy));

  // READ DATA
  always_comb begin
    rdata = '0;
    case (sel)
      SEL_ID:               rdata = ID_VALUE;
      SEL_CTRL:             rdata = APB_DATA_W'(ctrl_r);
      SEL_ARB_WEIGHT:       rdata = APB_DATA_W'(weight_r);
      SEL_STATUS:           rdata = APB_DATA_W'({occ_inexact_r, i_init_done});
      SEL_IRQ_STATUS:       rdata = APB_DATA_W'(irq_status_r);
      SEL_IRQ_ENABLE:       rdata = APB_DATA_W'(irq_enable_r);
      SEL_PART_SEL:         rdata = APB_DATA_W'(part_sel_r);
      SEL_PART_MASK:        rdata = APB_DATA_W'(part_mask_r);
      SEL_PART_MIN:         rdata = APB_DATA_W'(part_min_r);
      SEL_PART_MAX:         rdata = APB_DATA_W'(part_max_r);
      SEL_PART_CFG:         rdata = APB_DATA_W'(part_cfg_r);
      SEL_MAINT_CMD:        rdata = APB_DATA_W'(maint_cmd_r);
      SEL_MAINT_LO_L:       rdata = maint_lo_r[31:0];
      SEL_MAINT_LO_H:       rdata = APB_DATA_W'(maint_lo_r[ADDR_W-1:32]);
      SEL_MAINT_HI_L:       rdata = maint_hi_r[31:0];
      SEL_MAINT_HI_H:       rdata = APB_DATA_W'(maint_hi_r[ADDR_W-1:32]);
      SEL_MAINT_STATUS:     rdata = APB_DATA_W'({maint_wr_err_r, maint_done_r, maint_busy});
      SEL_ECC_CORR_COUNT:   rdata = count_r[CNT_ECC_CORR];
      SEL_ECC_UNCORR_COUNT: rdata = count_r[CNT_ECC_UNCORR];
      SEL_TAG_PARITY_COUNT: rdata = count_r[CNT_TAG_PARITY];
      SEL_AXI_RD_ERR_COUNT: rdata = count_r[CNT_AXI_RD];
      SEL_AXI_WR_ERR_COUNT: rdata = count_r[CNT_AXI_WR];
      SEL_MISROUTE_COUNT:   rdata = count_r[CNT_MISROUTE];
      SEL_HINT_DROP_COUNT:  rdata = count_r[CNT_HINT_DROP];
      SEL_LOST_DIRTY_COUNT: rdata = count_r[CNT_LOST_DIRTY];
      SEL_ECC_LOG_L:        rdata = ecc_log_line_r[31:0];
      SEL_ECC_LOG_H: begin
        rdata[LINE_HI_W-1:0] = ecc_log_line_r[LINE_W-1:32];
        rdata[LOG_FLAG]      = ecc_log_uncorr_r;
        rdata[LOG_VALID]     = ecc_log_valid_r;
      end
      SEL_TAG_PARITY_LOG: begin
        rdata[SET_IDX_W-1:0] = tag_log_set_r;
        rdata[19:16]         = tag_log_way_r;
        rdata[LOG_VALID]     = tag_log_valid_r;
      end
      SEL_AXI_ERR_LOG_L:    rdata = axi_log_line_r[31:0];
      SEL_AXI_ERR_LOG_H: begin
        rdata[LINE_HI_W-1:0] = axi_log_line_r[LINE_W-1:32];
        rdata[LOG_FLAG]      = axi_log_write_r;
        rdata[LOG_VALID]     = axi_log_valid_r;
      end
      SEL_MISROUTE_LOG_L:   rdata = misroute_log_line_r[31:0];
      SEL_MISROUTE_LOG_H: begin
        rdata[LINE_HI_W-1:0] = misroute_log_line_r[LINE_W-1:32];
        rdata[LOG_VALID]     = misroute_log_valid_r;
      end
      SEL_INJECT:           rdata = APB_DATA_W'(inject_r);
      SEL_HIT_COUNT:        rdata = count_r[CNT_HIT];
      SEL_MISS_COUNT:       rdata = count_r[CNT_MISS];
      SEL_EVICT_COUNT:      rdata = count_r[CNT_EVICT];
      SEL_WB_COUNT:         rdata = count_r[CNT_WB];
      SEL_OCC:              rdata = APB_DATA_W'(i_tbl_rd_occ);
      SEL_LIVE_MASK:        rdata = APB_DATA_W'(i_tbl_rd_entry.way_mask);
      SEL_LIVE_MIN:         rdata = APB_DATA_W'(i_tbl_rd_entry.min_lines);
      SEL_LIVE_MAX:         rdata = APB_DATA_W'(i_tbl_rd_entry.max_lines);
      SEL_LIVE_CFG:         rdata = APB_DATA_W'({i_tbl_rd_entry.no_alloc, i_tbl_rd_entry.mode});
      default:              rdata = '0;
    endcase
  end

  // APB OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      wr_r      <= 1'b0;
      wr_sel_r  <= SEL_NONE;
      tbl_wr_r  <= 1'b0;
    end else begin
      pready_r <= capture;
      pslverr_r <= capture && refuse;
      prdata_r <= (capture && !i_apb_pwrite && !refuse) ? rdata : '0;
      wr_r <= capture && i_apb_pwrite && !refuse;
      wr_sel_r <= sel;
      tbl_wr_r  <= capture && i_apb_pwrite && !refuse && (sel == SEL_PART_COMMIT) &&
          i_apb_pwdata[PART_COMMIT_BIT];
    end
  end

  assign o_apb_pready    = pready_r;
  assign o_apb_pslverr   = pslverr_r;
  assign o_apb_prdata    = prdata_r;

  // WRITE STROBES
  // A write lands in its access phase, with the data that the master holds there.
  assign wdata           = i_apb_pwdata;
  assign wr_ctrl         = wr_r && (wr_sel_r == SEL_CTRL);
  assign wr_weight       = wr_r && (wr_sel_r == SEL_ARB_WEIGHT);
  assign wr_status       = wr_r && (wr_sel_r == SEL_STATUS);
  assign wr_irq_status   = wr_r && (wr_sel_r == SEL_IRQ_STATUS);
  assign wr_irq_enable   = wr_r && (wr_sel_r == SEL_IRQ_ENABLE);
  assign wr_part_sel     = wr_r && (wr_sel_r == SEL_PART_SEL);
  assign wr_part_mask    = wr_r && (wr_sel_r == SEL_PART_MASK);
  assign wr_part_min     = wr_r && (wr_sel_r == SEL_PART_MIN);
  assign wr_part_max     = wr_r && (wr_sel_r == SEL_PART_MAX);
  assign wr_part_cfg     = wr_r && (wr_sel_r == SEL_PART_CFG);
  assign wr_maint_cmd    = wr_r && (wr_sel_r == SEL_MAINT_CMD);
  assign wr_maint_lo_l   = wr_r && (wr_sel_r == SEL_MAINT_LO_L);
  assign wr_maint_lo_h   = wr_r && (wr_sel_r == SEL_MAINT_LO_H);
  assign wr_maint_hi_l   = wr_r && (wr_sel_r == SEL_MAINT_HI_L);
  assign wr_maint_hi_h   = wr_r && (wr_sel_r == SEL_MAINT_HI_H);
  assign wr_maint_status = wr_r && (wr_sel_r == SEL_MAINT_STATUS);
  assign wr_ecc_log      = wr_r && (wr_sel_r == SEL_ECC_LOG_H) && wdata[LOG_VALID];
  assign wr_tag_log      = wr_r && (wr_sel_r == SEL_TAG_PARITY_LOG) && wdata[LOG_VALID];
  assign wr_axi_log      = wr_r && (wr_sel_r == SEL_AXI_ERR_LOG_H) && wdata[LOG_VALID];
  assign wr_misroute_log = wr_r && (wr_sel_r == SEL_MISROUTE_LOG_H) && wdata[LOG_VALID];
  assign wr_inject       = wr_r && (wr_sel_r == SEL_INJECT);
  assign maint_start     = wr_maint_cmd && wdata[MAINT_START];

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r   <= CTRL_RESET;
      weight_r <= WEIGHT_RESET;
    end else begin
      if (wr_ctrl) begin
        ctrl_r <= wdata[2:0];
      end
      if (wr_weight) begin
        weight_r <= wdata[4*WEIGHT_W-1:0];
      end
    end
  end

  assign o_misroute_en = ctrl_r[0];
  assign o_stash_mode  = (ctrl_r[2:1] == 2'd3) ? STASH_HINT : stash_mode_e'(ctrl_r[2:1]);
  assign o_weight_rd   = weight_r[0*WEIGHT_W+:WEIGHT_W];
  assign o_weight_wb   = weight_r[1*WEIGHT_W+:WEIGHT_W];
  assign o_weight_st   = weight_r[2*WEIGHT_W+:WEIGHT_W];
  assign o_weight_mt   = weight_r[3*WEIGHT_W+:WEIGHT_W];

  // PARTITION STAGING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_sel_r  <= '0;
      part_mask_r <= PART_ENTRY_RESET.way_mask;
      part_min_r  <= PART_ENTRY_RESET.min_lines;
      part_max_r  <= PART_ENTRY_RESET.max_lines;
      part_cfg_r  <= '0;
    end else begin
      if (wr_part_sel) begin
        part_sel_r <= wdata[PID_W-1:0];
      end
      if (wr_part_mask) begin
        part_mask_r <= wdata[MAX_WAYS-1:0];
      end
      if (wr_part_min) begin
        part_min_r <= wdata[OCC_W-1:0];
      end
      if (wr_part_max) begin
        part_max_r <= wdata[OCC_W-1:0];
      end
      if (wr_part_cfg) begin
        part_cfg_r <= wdata[2:0];
      end
    end
  end

  assign part_mode = (part_cfg_r[1:0] == 2'd3) ? ENF_QUOTA : enf_mode_e'(part_cfg_r[1:0]);

  // The staging registers cannot change in the cycle after the commit access, because the next
  // access is at best in its setup phase then.
  assign o_tbl_wr = tbl_wr_r;
  assign o_tbl_wr_idx = part_sel_r;
  assign o_tbl_wr_entry.way_mask = part_mask_r;
  assign o_tbl_wr_entry.min_lines = part_min_r;
  assign o_tbl_wr_entry.max_lines = part_max_r;
  assign o_tbl_wr_entry.mode = part_mode;
  assign o_tbl_wr_entry.no_alloc = part_cfg_r[2];

  // MAINTENANCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_cmd_r <= '0;
      maint_lo_r  <= '0;
      maint_hi_r  <= '0;
    end else begin
      if (wr_maint_cmd) begin
        maint_cmd_r <= wdata[MAINT_CMD_W-1:0];
      end
      if (wr_maint_lo_l) begin
        maint_lo_r[31:0] <= wdata;
      end
      if (wr_maint_lo_h) begin
        maint_lo_r[ADDR_W-1:32] <= wdata[ADDR_HI_W-1:0];
      end
      if (wr_maint_hi_l) begin
        maint_hi_r[31:0] <= wdata;
      end
      if (wr_maint_hi_h) begin
        maint_hi_r[ADDR_W-1:32] <= wdata[ADDR_HI_W-1:0];
      end
    end
  end

  awl_cfg_maint #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_maint (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (maint_start),
      .i_invalidate(wdata[0]),
      .i_by_pid    (wdata[1]),
      .i_pid       (wdata[2+:PID_W]),
      .i_lo        (maint_lo_r[ADDR_W-1:OFFSET_W]),
      .i_hi        (maint_hi_r[ADDR_W-1:OFFSET_W]),
      .i_init_done (i_init_done),
      .o_mt_valid  (o_mt_valid),
      .i_mt_ready  (i_mt_ready),
      .o_mt_op     (o_mt_op),
      .o_maint_lo  (o_maint_lo),
      .o_maint_hi  (o_maint_hi),
      .i_commit    (i_commit),
      .i_wb_free   (i_wb_free),
      .i_wr_err    (i_wr_err),
      .o_busy      (maint_busy),
      .o_finish    (maint_finish),
      .o_wr_err    (maint_wr_err)
  );

  // A start clears the outcome of the previous command. Completion wins over a clear written in
  // the same cycle, so it is never lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_r   <= 1'b0;
      maint_wr_err_r <= 1'b0;
    end else if (maint_finish) begin
      maint_done_r   <= 1'b1;
      maint_wr_err_r <= maint_wr_err_r || maint_wr_err;
    end else if (maint_start) begin
      maint_done_r   <= 1'b0;
      maint_wr_err_r <= 1'b0;
    end else if (wr_maint_status) begin
      maint_done_r   <= maint_done_r && !wdata[1];
      maint_wr_err_r <= maint_wr_err_r && !wdata[2];
    end
  end

  // EVENT COUNTS
  assign commit_live = i_commit.valid && !i_commit.ret;
  assign commit_request = commit_live &&
      ((i_commit.op.cls == CLS_RD) || (i_commit.op.cls == CLS_WB) || (i_commit.op.cls == CLS_ST));

  always_comb begin
    count_add                 = '0;
    count_add[CNT_ECC_CORR]   = ones(i_ecc_corr);
    count_add[CNT_ECC_UNCORR] = ones(i_ecc_uncorr);
    count_add[CNT_TAG_PARITY] = ADD_W'(i_par_err);
    count_add[CNT_AXI_RD]     = ADD_W'(i_rd_err);
    count_add[CNT_AXI_WR]     = ADD_W'(i_wr_err);
    count_add[CNT_MISROUTE]   = ADD_W'(i_misroute);
    count_add[CNT_HINT_DROP]  = ADD_W'(i_hint_drop);
    count_add[CNT_LOST_DIRTY] = ADD_W'(i_par_lost_dirty);
    count_add[CNT_HIT]        = ADD_W'(commit_request && i_commit.hit);
    count_add[CNT_MISS]       = ADD_W'(commit_request && !i_commit.hit);
    count_add[CNT_EVICT]      = ADD_W'(commit_live && i_commit.evict);
    count_add[CNT_WB]         = ADD_W'(commit_live && i_commit.wb_alloc);
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
      end else if (count_add[c] != '0) begin
        count_r[c] <= count_next(count_r[c], count_add[c], c < SATURATING);
      end
    end
  end

  // ERROR LOGS
  // One ECC event is logged per cycle: the lowest bank with an uncorrectable error, else the
  // lowest bank with a corrected one. Every event is counted.
  always_comb begin
    ecc_pick_line   = '0;
    ecc_pick_uncorr = 1'b0;
    for (int b = DATA_BANKS - 1; b >= 0; b--) begin
      if (i_ecc_corr[b]) begin
        ecc_pick_line = i_ecc_line[b];
      end
    end
    for (int b = DATA_BANKS - 1; b >= 0; b--) begin
      if (i_ecc_uncorr[b]) begin
        ecc_pick_line   = i_ecc_line[b];
        ecc_pick_uncorr = 1'b1;
      end
    end
  end

  assign ecc_any = (i_ecc_corr != '0) || (i_ecc_uncorr != '0);

  // A new event overwrites a log and wins over a clear of VALID in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_log_line_r       <= '0;
      ecc_log_uncorr_r     <= 1'b0;
      ecc_log_valid_r      <= 1'b0;
      tag_log_set_r        <= '0;
      tag_log_way_r        <= '0;
      tag_log_valid_r      <= 1'b0;
      axi_log_line_r       <= '0;
      axi_log_write_r      <= 1'b0;
      axi_log_valid_r      <= 1'b0;
      misroute_log_line_r  <= '0;
      misroute_log_valid_r <= 1'b0;
    end else begin
      if (ecc_any) begin
        ecc_log_line_r   <= ecc_pick_line;
        ecc_log_uncorr_r <= ecc_pick_uncorr;
        ecc_log_valid_r  <= 1'b1;
      end else if (wr_ecc_log) begin
        ecc_log_valid_r <= 1'b0;
      end

      if (i_par_err) begin
        tag_log_set_r   <= i_par_err_set;
        tag_log_way_r   <= i_par_err_way;
        tag_log_valid_r <= 1'b1;
      end else if (wr_tag_log) begin
        tag_log_valid_r <= 1'b0;
      end

      // A write error is logged ahead of a read error in the same cycle, because its data is lost.
      if (i_wr_err) begin
        axi_log_line_r  <= i_wr_err_line;
        axi_log_write_r <= 1'b1;
        axi_log_valid_r <= 1'b1;
      end else if (i_rd_err) begin
        axi_log_line_r  <= i_rd_err_line;
        axi_log_write_r <= 1'b0;
        axi_log_valid_r <= 1'b1;
      end else if (wr_axi_log) begin
        axi_log_valid_r <= 1'b0;
      end

      if (i_misroute) begin
        misroute_log_line_r  <= i_misroute_line;
        misroute_log_valid_r <= 1'b1;
      end else if (wr_misroute_log) begin
        misroute_log_valid_r <= 1'b0;
      end
    end
  end

  // STATUS AND INTERRUPT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_inexact_r <= 1'b0;
    end else if (i_par_inexact) begin
      occ_inexact_r <= 1'b1;
    end else if (wr_status && wdata[1]) begin
      occ_inexact_r <= 1'b0;
    end
  end

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_MAINT_DONE] = maint_finish;
    irq_set[IRQ_ECC_CORR]   = (i_ecc_corr != '0);
    irq_set[IRQ_ECC_UNCORR] = (i_ecc_uncorr != '0);
    irq_set[IRQ_TAG_PARITY] = i_par_err;
    irq_set[IRQ_AXI_RD]     = i_rd_err;
    irq_set[IRQ_AXI_WR]     = i_wr_err;
    irq_set[IRQ_MISROUTE]   = i_misroute;
    irq_set[IRQ_HINT_DROP]  = i_hint_drop;
    irq_set[IRQ_LOST_DIRTY] = i_par_lost_dirty;
  end

  always_comb begin
    irq_status_nxt = irq_status_r;
    if (wr_irq_status) begin
      irq_status_nxt = irq_status_r & ~wdata[IRQS-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;
    irq_enable_nxt = wr_irq_enable ? wdata[IRQS-1:0] : irq_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= ((irq_status_nxt & irq_enable_nxt) != '0);
    end
  end

  assign o_irq = irq_r;

  // ERROR INJECTION
  // An applied injection clears its bits even when software rewrites them in the same cycle.
  // Otherwise the level would stay high without a break, and the data banks, which re-arm only
  // on a low level, would never apply it.
  always_comb begin
    inject_nxt = wr_inject ? wdata[2:0] : inject_r;
    if (i_inj_data_done) begin
      inject_nxt[1:0] = 2'b00;
    end
    if (i_inj_parity_done) begin
      inject_nxt[2] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r <= '0;
    end else begin
      inject_r <= inject_nxt;
    end
  end

  assign o_inj_single = inject_r[0];
  assign o_inj_double = inject_r[1];
  assign o_inj_parity = inject_r[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+4:0] apb_request;
  assign apb_request = {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb};

  property p_enable_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        i_apb_penable
    ) |-> $past(
        i_apb_psel
    );
  endproperty
  assert property (p_enable_after_setup)
  else $error("awl_cfg: PENABLE without a setup phase");

  property p_enable_with_select;
    @(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel;
  endproperty
  assert property (p_enable_with_select)
  else $error("awl_cfg: PENABLE without PSEL");

  property p_access_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_apb_psel && i_apb_penable) |-> $stable(
        apb_request
    );
  endproperty
  assert property (p_access_stable)
  else $error("awl_cfg: APB address, direction or data changed in the access phase");

  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |-> (i_apb_psel && i_apb_penable);
  endproperty
  assert property (p_ready_in_access)
  else $error("awl_cfg: PREADY outside an access phase");

  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready;
  endproperty
  assert property (p_error_with_ready)
  else $error("awl_cfg: PSLVERR without PREADY");

  property p_one_maint_command;
    @(posedge i_clk) disable iff (!i_rst_n) maint_start |-> !maint_busy;
  endproperty
  assert property (p_one_maint_command)
  else $error("awl_cfg: maintenance start while a command runs");

  property p_table_write_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_wr |=> !o_tbl_wr;
  endproperty
  assert property (p_table_write_one_cycle)
  else $error("awl_cfg: partition table write longer than one cycle");

  property p_irq_matches_status;
    @(posedge i_clk) disable iff (!i_rst_n) o_irq == ((irq_status_r & irq_enable_r) != '0);
  endproperty
  assert property (p_irq_matches_status)
  else $error("awl_cfg: interrupt output differs from status and enable");

  property p_mt_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) (o_mt_valid && !i_mt_ready) |=> o_mt_valid;
  endproperty
  assert property (p_mt_handshake)
  else $error("awl_cfg: maintenance operation withdrawn");
`endif

endmodule
