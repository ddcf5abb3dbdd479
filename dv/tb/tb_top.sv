// Top-level testbench of the cache slice.
`ifndef AWL_SETS
`define AWL_SETS 2048
`endif
`ifndef AWL_WAYS
`define AWL_WAYS 16
`endif
`ifndef AWL_TRACKERS
`define AWL_TRACKERS 64
`endif
`ifndef AWL_WB_ENTRIES
`define AWL_WB_ENTRIES 16
`endif
`ifndef AWL_RD_CREDITS
`define AWL_RD_CREDITS 16
`endif
`ifndef AWL_WB_CREDITS
`define AWL_WB_CREDITS 8
`endif
`ifndef AWL_ST_CREDITS
`define AWL_ST_CREDITS 8
`endif

module tb_top;
  import awl_pkg::*;

  localparam int SETS = `AWL_SETS;
  localparam int WAYS = `AWL_WAYS;
  localparam int TRACKERS = `AWL_TRACKERS;
  localparam int WB_ENTRIES = `AWL_WB_ENTRIES;
  localparam int RD_CREDITS = `AWL_RD_CREDITS;
  localparam int WB_CREDITS = `AWL_WB_CREDITS;
  localparam int ST_CREDITS = `AWL_ST_CREDITS;
  localparam int SET_W = $clog2(SETS);
  localparam logic [SLICE_ID_W-1:0] SLICE_ID = 5'd9;
  localparam logic [LINE_W-1:0] LAST_LINE = '1;

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ARB_WEIGHT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PART_SEL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MASK = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MIN = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MAX = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_PART_CFG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_PART_COMMIT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_LO_L = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_LO_H = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_HI_L = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_HI_H = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CORR_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UNCORR_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_PARITY_COUNT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_RD_ERR_COUNT = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_WR_ERR_COUNT = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_MISROUTE_COUNT = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_HINT_DROP_COUNT = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_LOST_DIRTY_COUNT = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG_L = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG_H = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_PARITY_LOG = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERR_LOG_L = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERR_LOG_H = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_MISROUTE_LOG_L = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_MISROUTE_LOG_H = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_COUNT = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_MISS_COUNT = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_EVICT_COUNT = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_WB_COUNT = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_OCC_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_LIVE_BASE = 12'h400;

  // IRQ_STATUS BITS
  localparam int IRQ_MAINT_DONE = 0;
  localparam int IRQ_ECC_CORR = 1;
  localparam int IRQ_ECC_UNCORR = 2;
  localparam int IRQ_TAG_PARITY = 3;
  localparam int IRQ_AXI_RD = 4;
  localparam int IRQ_AXI_WR = 5;
  localparam int IRQ_MISROUTE = 6;
  localparam int IRQ_HINT_DROP = 7;
  localparam int IRQ_LOST_DIRTY = 8;

  // NETS
  logic clk;
  logic rst_n;
  logic [SLICE_ID_W-1:0] slice_id;
  logic creq_valid;
  logic creq_ready;
  logic [ADDR_W-1:0] creq_addr;
  logic [1:0] creq_opcode;
  logic [PID_W-1:0] creq_pid;
  logic [SRC_W-1:0] creq_src;
  logic [RTAG_W-1:0] creq_tag;
  logic cwd_valid;
  logic cwd_ready;
  logic [BEAT_W-1:0] cwd_data;
  logic [BEAT_BYTES-1:0] cwd_be;
  logic cwd_last;
  logic crsp_valid;
  logic crsp_ready;
  logic [BEAT_W-1:0] crsp_data;
  logic [SRC_W-1:0] crsp_src;
  logic [RTAG_W-1:0] crsp_tag;
  logic [1:0] crsp_status;
  logic crsp_last;
  logic ccmp_valid;
  logic ccmp_ready;
  logic [SRC_W-1:0] ccmp_src;
  logic [RTAG_W-1:0] ccmp_tag;
  logic [1:0] ccmp_status;
  logic crd_rd;
  logic crd_wb;
  logic crd_st;
  logic sreq_valid;
  logic sreq_ready;
  logic [ADDR_W-1:0] sreq_addr;
  logic [1:0] sreq_opcode;
  logic [PID_W-1:0] sreq_pid;
  logic [SRC_W-1:0] sreq_src;
  logic [RTAG_W-1:0] sreq_tag;
  logic sreq_hint;
  logic [CORE_W-1:0] sreq_core;
  logic swd_valid;
  logic swd_ready;
  logic [BEAT_W-1:0] swd_data;
  logic [BEAT_BYTES-1:0] swd_be;
  logic swd_last;
  logic scmp_valid;
  logic scmp_ready;
  logic [SRC_W-1:0] scmp_src;
  logic [RTAG_W-1:0] scmp_tag;
  logic [1:0] scmp_status;
  logic hint_valid;
  logic hint_ready;
  logic [CORE_W-1:0] hint_core;
  logic [LINE_W-1:0] hint_line;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [BEAT_W-1:0] axi_wdata;
  logic [BEAT_BYTES-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [BEAT_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  commit_t commit;
  logic [TRACKERS-1:0] trk_free;
  logic [WB_ENTRIES-1:0] wb_free;
  logic slot_release;
  cls_e slot_release_cls;
  logic [SLOT_W-1:0] slot_release_slot;
  logic slot_read;
  cls_e slot_read_cls;
  logic in_valid;
  logic in_ready;
  logic hint_ready_bfm;
  logic hint_take;

  // AXI INPUT OVERRIDE
  // The axi_comb_paths test flips bits of the AXI inputs of the slice between clock edges and
  // clears them before the next edge. The memory model and the checkers keep the memory's own
  // values. The flip vector follows the order of the port list, AWREADY in its top bit.
  localparam int AXI_IN_W = 2 * AXI_ID_W + BEAT_W + 10;
  logic [AXI_IN_W-1:0] axi_in_flip = '0;
  logic dut_axi_awready;
  logic dut_axi_wready;
  logic [AXI_ID_W-1:0] dut_axi_bid;
  logic [1:0] dut_axi_bresp;
  logic dut_axi_bvalid;
  logic dut_axi_arready;
  logic [AXI_ID_W-1:0] dut_axi_rid;
  logic [BEAT_W-1:0] dut_axi_rdata;
  logic [1:0] dut_axi_rresp;
  logic dut_axi_rlast;
  logic dut_axi_rvalid;
  assign {dut_axi_awready, dut_axi_wready, dut_axi_bid, dut_axi_bresp, dut_axi_bvalid,
          dut_axi_arready, dut_axi_rid, dut_axi_rdata, dut_axi_rresp, dut_axi_rlast,
          dut_axi_rvalid} = {axi_awready, axi_wready, axi_bid, axi_bresp, axi_bvalid, axi_arready,
                             axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_rvalid} ^ axi_in_flip;

  // CLOCK AND CYCLE COUNT

  // The count moves on the falling edge, so every process woken by a rising edge reads the same
  // value.
  longint unsigned cycle;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
    end
  end

  // DUT
  awl_top #(
      .SETS(SETS),
      .WAYS(WAYS),
      .TRACKERS(TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slice_id(slice_id),
      .i_creq_valid(creq_valid),
      .o_creq_ready(creq_ready),
      .i_creq_addr(creq_addr),
      .i_creq_opcode(creq_opcode),
      .i_creq_pid(creq_pid),
      .i_creq_src(creq_src),
      .i_creq_tag(creq_tag),
      .i_cwd_valid(cwd_valid),
      .o_cwd_ready(cwd_ready),
      .i_cwd_data(cwd_data),
      .i_cwd_be(cwd_be),
      .i_cwd_last(cwd_last),
      .o_crsp_valid(crsp_valid),
      .i_crsp_ready(crsp_ready),
      .o_crsp_data(crsp_data),
      .o_crsp_src(crsp_src),
      .o_crsp_tag(crsp_tag),
      .o_crsp_status(crsp_status),
      .o_crsp_last(crsp_last),
      .o_ccmp_valid(ccmp_valid),
      .i_ccmp_ready(ccmp_ready),
      .o_ccmp_src(ccmp_src),
      .o_ccmp_tag(ccmp_tag),
      .o_ccmp_status(ccmp_status),
      .o_crd_rd(crd_rd),
      .o_crd_wb(crd_wb),
      .o_crd_st(crd_st),
      .i_sreq_valid(sreq_valid),
      .o_sreq_ready(sreq_ready),
      .i_sreq_addr(sreq_addr),
      .i_sreq_opcode(sreq_opcode),
      .i_sreq_pid(sreq_pid),
      .i_sreq_src(sreq_src),
      .i_sreq_tag(sreq_tag),
      .i_sreq_hint(sreq_hint),
      .i_sreq_core(sreq_core),
      .i_swd_valid(swd_valid),
      .o_swd_ready(swd_ready),
      .i_swd_data(swd_data),
      .i_swd_be(swd_be),
      .i_swd_last(swd_last),
      .o_scmp_valid(scmp_valid),
      .i_scmp_ready(scmp_ready),
      .o_scmp_src(scmp_src),
      .o_scmp_tag(scmp_tag),
      .o_scmp_status(scmp_status),
      .o_hint_valid(hint_valid),
      .i_hint_ready(hint_ready),
      .o_hint_core(hint_core),
      .o_hint_line(hint_line),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock(axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_awqos(axi_awqos),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(dut_axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(dut_axi_wready),
      .i_axi_bid(dut_axi_bid),
      .i_axi_bresp(dut_axi_bresp),
      .i_axi_bvalid(dut_axi_bvalid),
      .o_axi_bready(axi_bready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock(axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot(axi_arprot),
      .o_axi_arqos(axi_arqos),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(dut_axi_arready),
      .i_axi_rid(dut_axi_rid),
      .i_axi_rdata(dut_axi_rdata),
      .i_axi_rresp(dut_axi_rresp),
      .i_axi_rlast(dut_axi_rlast),
      .i_axi_rvalid(dut_axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

  // INTERNAL PROBES
  // A netlist keeps the ports of the units but not the names of the nets between them. Synthesis
  // dissolves the small awl_mshr into the slice, and its two sub-modules keep escaped names.
`ifdef AWL_NETLIST
  assign commit   = u_dut.u_tagpipe.o_commit;
  assign trk_free = u_dut.\u_mshr.u_trk .o_free;
  assign wb_free  = u_dut.\u_mshr.u_wb .o_free;
  assign in_valid = 1'b0;
  assign in_ready = 1'b0;
`else
  assign commit   = u_dut.commit;
  assign trk_free = u_dut.trk_free;
  assign wb_free  = u_dut.wb_free;
  assign in_valid = u_dut.u_mshr.o_in_valid;
  assign in_ready = u_dut.u_mshr.i_in_ready;
`endif

  // The slot read port and the release of awl_data are unit ports, which a netlist keeps.
  assign slot_release = u_dut.u_data.o_slot_release;
  assign slot_release_cls = cls_e'(u_dut.u_data.o_slot_release_cls);
  assign slot_release_slot = u_dut.u_data.o_slot_release_slot;
  assign slot_read = u_dut.u_data.o_slot_rd_valid;
  assign slot_read_cls = cls_e'(u_dut.u_data.o_slot_rd_cls);

  // HINT READY AROUND A SLOT RELEASE
  // A hint joins the queue in the cycle its ST slot is released, and the slot is read in the cycle
  // before. With hint_take_offset -1, 0 or 1 an armed test raises the hint ready for one cycle
  // before, at or after the next release of an ST slot.
  bit   hint_take_armed = 1'b0;
  int   hint_take_offset = 0;
  logic release_st_last;
  always @(posedge clk) release_st_last <= slot_release && slot_release_cls == CLS_ST;
  assign hint_take = hint_take_armed && hint_valid &&
      ((hint_take_offset < 0 && slot_read && slot_read_cls == CLS_ST) ||
       (hint_take_offset == 0 && slot_release && slot_release_cls == CLS_ST) ||
       (hint_take_offset > 0 && release_st_last));
  assign hint_ready = hint_ready_bfm || hint_take;

  // FORMAL PROPERTIES AS ASSERTIONS
  awl_formal_check #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .RSP_BOUND (20000),
      .WB_BOUND  (20000)
  ) u_formal_check (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_commit     (commit),
      .i_trk_free   (trk_free),
      .i_wb_free    (wb_free),
      .i_awvalid    (axi_awvalid),
      .i_awready    (axi_awready),
      .i_awid       (axi_awid),
      .i_awaddr     (axi_awaddr),
      .i_wvalid     (axi_wvalid),
      .i_wready     (axi_wready),
      .i_wlast      (axi_wlast),
      .i_bvalid     (axi_bvalid),
      .i_bready     (axi_bready),
      .i_bid        (axi_bid),
      .i_watch_core (1'b1),
      .i_watch_stash(1'b1),
      .i_creq_valid (creq_valid),
      .i_creq_ready (creq_ready),
      .i_creq_opcode(creq_opcode),
      .i_creq_src   (creq_src),
      .i_creq_tag   (creq_tag),
      .i_crsp_valid (crsp_valid),
      .i_crsp_ready (crsp_ready),
      .i_crsp_src   (crsp_src),
      .i_crsp_tag   (crsp_tag),
      .i_crsp_last  (crsp_last),
      .i_ccmp_valid (ccmp_valid),
      .i_ccmp_ready (ccmp_ready),
      .i_ccmp_src   (ccmp_src),
      .i_ccmp_tag   (ccmp_tag),
      .i_sreq_valid (sreq_valid),
      .i_sreq_ready (sreq_ready),
      .i_sreq_src   (sreq_src),
      .i_sreq_tag   (sreq_tag),
      .i_scmp_valid (scmp_valid),
      .i_scmp_ready (scmp_ready),
      .i_scmp_src   (scmp_src),
      .i_scmp_tag   (scmp_tag)
  );

  // BUS-FUNCTIONAL MODELS
  awl_core_bfm #(
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS)
  ) u_core (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_creq_valid(creq_valid),
      .i_creq_ready(creq_ready),
      .o_creq_addr(creq_addr),
      .o_creq_opcode(creq_opcode),
      .o_creq_pid(creq_pid),
      .o_creq_src(creq_src),
      .o_creq_tag(creq_tag),
      .o_cwd_valid(cwd_valid),
      .i_cwd_ready(cwd_ready),
      .o_cwd_data(cwd_data),
      .o_cwd_be(cwd_be),
      .o_cwd_last(cwd_last),
      .i_crsp_valid(crsp_valid),
      .o_crsp_ready(crsp_ready),
      .i_crsp_data(crsp_data),
      .i_crsp_src(crsp_src),
      .i_crsp_tag(crsp_tag),
      .i_crsp_status(crsp_status),
      .i_crsp_last(crsp_last),
      .i_ccmp_valid(ccmp_valid),
      .o_ccmp_ready(ccmp_ready),
      .i_ccmp_src(ccmp_src),
      .i_ccmp_tag(ccmp_tag),
      .i_ccmp_status(ccmp_status),
      .i_crd_rd(crd_rd),
      .i_crd_wb(crd_wb)
  );

  awl_stash_bfm #(
      .ST_CREDITS(ST_CREDITS)
  ) u_stash (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_sreq_valid(sreq_valid),
      .i_sreq_ready(sreq_ready),
      .o_sreq_addr(sreq_addr),
      .o_sreq_opcode(sreq_opcode),
      .o_sreq_pid(sreq_pid),
      .o_sreq_src(sreq_src),
      .o_sreq_tag(sreq_tag),
      .o_sreq_hint(sreq_hint),
      .o_sreq_core(sreq_core),
      .o_swd_valid(swd_valid),
      .i_swd_ready(swd_ready),
      .o_swd_data(swd_data),
      .o_swd_be(swd_be),
      .o_swd_last(swd_last),
      .i_scmp_valid(scmp_valid),
      .o_scmp_ready(scmp_ready),
      .i_scmp_src(scmp_src),
      .i_scmp_tag(scmp_tag),
      .i_scmp_status(scmp_status),
      .i_hint_valid(hint_valid),
      .o_hint_ready(hint_ready_bfm),
      .i_hint_take(hint_take),
      .i_hint_core(hint_core),
      .i_hint_line(hint_line),
      .i_crd_st(crd_st)
  );

  awl_axi_mem u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_axi_awid(axi_awid),
      .i_axi_awaddr(axi_awaddr),
      .i_axi_awlen(axi_awlen),
      .i_axi_awsize(axi_awsize),
      .i_axi_awburst(axi_awburst),
      .i_axi_awlock(axi_awlock),
      .i_axi_awcache(axi_awcache),
      .i_axi_awprot(axi_awprot),
      .i_axi_awqos(axi_awqos),
      .i_axi_awvalid(axi_awvalid),
      .o_axi_awready(axi_awready),
      .i_axi_wdata(axi_wdata),
      .i_axi_wstrb(axi_wstrb),
      .i_axi_wlast(axi_wlast),
      .i_axi_wvalid(axi_wvalid),
      .o_axi_wready(axi_wready),
      .o_axi_bid(axi_bid),
      .o_axi_bresp(axi_bresp),
      .o_axi_bvalid(axi_bvalid),
      .i_axi_bready(axi_bready),
      .i_axi_arid(axi_arid),
      .i_axi_araddr(axi_araddr),
      .i_axi_arlen(axi_arlen),
      .i_axi_arsize(axi_arsize),
      .i_axi_arburst(axi_arburst),
      .i_axi_arlock(axi_arlock),
      .i_axi_arcache(axi_arcache),
      .i_axi_arprot(axi_arprot),
      .i_axi_arqos(axi_arqos),
      .i_axi_arvalid(axi_arvalid),
      .o_axi_arready(axi_arready),
      .o_axi_rid(axi_rid),
      .o_axi_rdata(axi_rdata),
      .o_axi_rresp(axi_rresp),
      .o_axi_rlast(axi_rlast),
      .o_axi_rvalid(axi_rvalid),
      .i_axi_rready(axi_rready)
  );

  awl_apb_bfm u_apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(apb_psel),
      .o_penable(apb_penable),
      .o_pwrite(apb_pwrite),
      .o_paddr(apb_paddr),
      .o_pwdata(apb_pwdata),
      .o_pstrb(apb_pstrb),
      .o_pprot(apb_pprot),
      .i_prdata(apb_prdata),
      .i_pready(apb_pready),
      .i_pslverr(apb_pslverr)
  );

  // CHECKER
  awl_checker #(
      .SETS(SETS),
      .WAYS(WAYS),
      .TRACKERS(TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS)
  ) u_chk (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slice_id(slice_id),
      .i_creq_valid(creq_valid),
      .o_creq_ready(creq_ready),
      .i_creq_addr(creq_addr),
      .i_creq_opcode(creq_opcode),
      .i_creq_pid(creq_pid),
      .i_creq_src(creq_src),
      .i_creq_tag(creq_tag),
      .i_cwd_valid(cwd_valid),
      .o_cwd_ready(cwd_ready),
      .i_cwd_data(cwd_data),
      .i_cwd_be(cwd_be),
      .i_cwd_last(cwd_last),
      .o_crsp_valid(crsp_valid),
      .i_crsp_ready(crsp_ready),
      .o_crsp_data(crsp_data),
      .o_crsp_src(crsp_src),
      .o_crsp_tag(crsp_tag),
      .o_crsp_status(crsp_status),
      .o_crsp_last(crsp_last),
      .o_ccmp_valid(ccmp_valid),
      .i_ccmp_ready(ccmp_ready),
      .o_ccmp_src(ccmp_src),
      .o_ccmp_tag(ccmp_tag),
      .o_ccmp_status(ccmp_status),
      .o_crd_rd(crd_rd),
      .o_crd_wb(crd_wb),
      .o_crd_st(crd_st),
      .i_sreq_valid(sreq_valid),
      .o_sreq_ready(sreq_ready),
      .i_sreq_addr(sreq_addr),
      .i_sreq_opcode(sreq_opcode),
      .i_sreq_pid(sreq_pid),
      .i_sreq_src(sreq_src),
      .i_sreq_tag(sreq_tag),
      .i_sreq_hint(sreq_hint),
      .i_sreq_core(sreq_core),
      .i_swd_valid(swd_valid),
      .o_swd_ready(swd_ready),
      .i_swd_data(swd_data),
      .i_swd_be(swd_be),
      .i_swd_last(swd_last),
      .o_scmp_valid(scmp_valid),
      .i_scmp_ready(scmp_ready),
      .o_scmp_src(scmp_src),
      .o_scmp_tag(scmp_tag),
      .o_scmp_status(scmp_status),
      .o_hint_valid(hint_valid),
      .i_hint_ready(hint_ready),
      .o_hint_core(hint_core),
      .o_hint_line(hint_line),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock(axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_awqos(axi_awqos),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock(axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot(axi_arprot),
      .o_axi_arqos(axi_arqos),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid(axi_rid),
      .i_axi_rdata(axi_rdata),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq),
      .i_commit(commit),
      .i_trk_free(trk_free),
      .i_slot_release(slot_release),
      .i_slot_release_cls(slot_release_cls),
      .i_slot_release_slot(slot_release_slot)
  );

  // TEST STATE
  string test_name = "";
  int unsigned seed = 1;
  bit finished = 1'b0;
  bit test_go = 1'b0;
  int unsigned tb_errors = 0;
  string tb_first_error = "";
  int unsigned watchdog_limit = 5000;  // cycles without any handshake
  longint unsigned max_cycles = 3_000_000;
  int unsigned error_limit = 20;
  int unsigned stall_cycles = 0;
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned last_id;  // id of a request whose answer is not followed
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void tb_error(input string msg);
    tb_errors++;
    if (tb_errors == 1) tb_first_error = msg;
    $display("ERROR tb cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void tb_check(input bit ok, input string msg);
    if (!ok) tb_error(msg);
  endfunction

  function automatic int unsigned total_errors();
    return tb_errors + u_core.error_count + u_stash.error_count + u_mem.error_count +
        u_apb.error_count + int'(u_chk.errors());
  endfunction

  function automatic string first_error();
    if (tb_errors > 0) return tb_first_error;
    if (u_core.error_count > 0) return u_core.first_error;
    if (u_stash.error_count > 0) return u_stash.first_error;
    if (u_mem.error_count > 0) return u_mem.first_error;
    if (u_apb.error_count > 0) return u_apb.first_error;
    return "checker, see log";
  endfunction

  // Prints the one result line. A reason means the test was stopped before its end.
  task automatic end_test(input string reason = "");
    int unsigned errors;
    if (finished) return;
    if (reason == "") u_chk.final_check();
    finished = 1'b1;
    errors   = total_errors();
    if (reason != "") $display("TEST %s FAILED (%s)", test_name, reason);
    else if (errors > 0)
      $display("TEST %s FAILED (%0d errors, first: %s)", test_name, errors, first_error());
    else $display("TEST %s PASSED", test_name);
    $finish;
  endtask

  // PROGRESS WATCHDOG
  logic progress;
  assign progress = (creq_valid && creq_ready) || (cwd_valid && cwd_ready) ||
      (crsp_valid && crsp_ready) || (ccmp_valid && ccmp_ready) || (sreq_valid && sreq_ready) ||
      (swd_valid && swd_ready) || (scmp_valid && scmp_ready) || (hint_valid && hint_ready) ||
      crd_rd || crd_wb || crd_st || (axi_awvalid && axi_awready) || (axi_wvalid && axi_wready) ||
      (axi_bvalid && axi_bready) || (axi_arvalid && axi_arready) || (axi_rvalid && axi_rready) ||
      (apb_psel && apb_penable && apb_pready) || !rst_n;

  initial begin
    forever begin
      @(posedge clk);
      stall_cycles = progress ? 0 : stall_cycles + 1;
      if (!finished && stall_cycles >= watchdog_limit)
        end_test($sformatf("no handshake for %0d cycles", watchdog_limit));
      if (!finished && cycle >= max_cycles) end_test($sformatf("cycle limit %0d", max_cycles));
      if (!finished && total_errors() > error_limit)
        end_test($sformatf("more than %0d errors, first: %s", error_limit, first_error()));
    end
  end

  // PORTS AROUND RESET

  // No ready, valid or credit output may be high in a cycle with rst_n low, BREADY and RREADY
  // stay low in the first cycle after reset, and from then until the first credit returns no
  // valid may be high. The cycles of the first credit and the first accepted request are kept for
  // the reset tests.
  bit reset_quiet = 1'b0;
  bit reset_last = 1'b0;
  int unsigned quiet_cycles = 0;
  longint unsigned release_cycle = 0;
  longint unsigned first_crd_rd_cycle = 0;
  longint unsigned first_crd_st_cycle = 0;
  longint unsigned first_creq_cycle = 0;
  longint unsigned first_sreq_cycle = 0;
  int unsigned credit_pulses[3];

  initial begin
    forever begin
      @(posedge clk);

      // in reset, the first cycle included
      if (!rst_n && (creq_ready || cwd_ready || sreq_ready || swd_ready || crsp_valid ||
                     ccmp_valid || scmp_valid || hint_valid || crd_rd || crd_wb || crd_st ||
                     axi_arvalid || axi_awvalid || axi_wvalid || axi_bready || axi_rready ||
                     apb_pready)) begin
        if (reset_last) tb_error("a ready, valid or credit output is high in reset");
        else tb_error("a ready, valid or credit output is high in the first cycle of reset");
      end

      // first cycle after reset
      if (rst_n && reset_last && (axi_bready || axi_rready))
        tb_error("BREADY or RREADY high in the first cycle after reset");

      // tag walk, request readies only until its SETS / 4 cycles have passed
      if (rst_n && (crd_rd || crd_wb || crd_st)) reset_quiet = 1'b0;
      if (rst_n) quiet_cycles++;
      if (rst_n && reset_quiet && (((creq_ready || cwd_ready || sreq_ready || swd_ready) &&
                                    quiet_cycles <= SETS / 4) || crsp_valid || ccmp_valid ||
                                   scmp_valid || hint_valid || axi_arvalid || axi_awvalid ||
                                   axi_wvalid))
        tb_error("a ready or valid is high during the initialization walk");
      reset_last = !rst_n;

      if (!rst_n) begin
        reset_quiet = 1'b1;
        quiet_cycles = 0;
        first_crd_rd_cycle = 0;
        first_crd_st_cycle = 0;
        first_creq_cycle = 0;
        first_sreq_cycle = 0;
        credit_pulses = '{0, 0, 0};
      end else begin
        if (crd_rd && first_crd_rd_cycle == 0) first_crd_rd_cycle = cycle;
        if (crd_st && first_crd_st_cycle == 0) first_crd_st_cycle = cycle;
        if (creq_valid && creq_ready && first_creq_cycle == 0) first_creq_cycle = cycle;
        if (sreq_valid && sreq_ready && first_sreq_cycle == 0) first_sreq_cycle = cycle;
        if (crd_rd) credit_pulses[0]++;
        if (crd_wb) credit_pulses[1]++;
        if (crd_st) credit_pulses[2]++;
      end
    end
  end

  // Holds reset for the given number of cycles. Returns at the edge after which the slice is out of
  // reset, so an access started by the caller falls in the first cycle after reset.
  task automatic reset_dut(input int unsigned cycles = 8);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  // Waits for the initial credits of every class after a reset.
  task automatic wait_ready();
    longint unsigned limit;
    limit = cycle + longint'(SETS) / 4 + 1000;
    while ((credit_pulses[0] < RD_CREDITS || credit_pulses[1] < WB_CREDITS ||
            credit_pulses[2] < ST_CREDITS) && cycle < limit)
      @(posedge clk);
    if (cycle >= limit) end_test("initial credits not returned after reset");
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ADDRESSES AND DATA

  // Functions without side effects are kept out of line. Verilator inlines every other task call,
  // and the test bodies would otherwise grow past what the C++ compiler handles quickly.

  // The low five tag bits are chosen so that the line hashes to this slice.
  function automatic logic [LINE_W-1:0] line_at(input int unsigned set, input int unsigned index);
    /* verilator no_inline_task */
    logic [LINE_W-1:0] line;
    logic [SLICE_ID_W-1:0] fix;
    line = (LINE_W'(index) << (SET_W + SLICE_ID_W)) | LINE_W'(set % SETS);
    fix  = slice_of(line) ^ SLICE_ID;
    for (int k = 0; k < SLICE_ID_W; k++) begin
      if (fix[k]) line[SET_W+(k-SET_W%SLICE_ID_W+SLICE_ID_W)%SLICE_ID_W] ^= 1'b1;
    end
    return line;
  endfunction

  function automatic logic [LINE_W-1:0] foreign_line(input int unsigned set,
                                                     input int unsigned index);
    /* verilator no_inline_task */
    logic [LINE_W-1:0] line;
    line = line_at(set, index);
    line[SET_W+(SLICE_ID_W-SET_W%SLICE_ID_W)%SLICE_ID_W] ^= 1'b1;
    return line;
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(input logic [LINE_W-1:0] line);
    /* verilator no_inline_task */
    return {line, {OFFSET_W{1'b0}}};
  endfunction

  function automatic int unsigned set_of(input logic [LINE_W-1:0] line);
    return int'(line % LINE_W'(SETS));
  endfunction

  function automatic logic [LINE_BITS-1:0] random_line();
    /* verilator no_inline_task */
    logic [LINE_BITS-1:0] data;
    for (int i = 0; i < LINE_BITS / 32; i++) data[i*32+:32] = $urandom();
    return data;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_be();
    /* verilator no_inline_task */
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [LINE_BITS-1:0] merge_bytes(input logic [LINE_BITS-1:0] old,
                                                       input logic [LINE_BITS-1:0] data,
                                                       input logic [LINE_BYTES-1:0] be);
    /* verilator no_inline_task */
    logic [LINE_BITS-1:0] line;
    line = old;
    for (int i = 0; i < LINE_BYTES; i++) if (be[i]) line[i*8+:8] = data[i*8+:8];
    return line;
  endfunction

  // CORE AND STASH REQUESTS

  // The shadow keeps what a directed test wrote, for lines that only one class writes.
  logic [LINE_BITS-1:0] shadow[logic [LINE_W-1:0]];

  function automatic logic [LINE_BITS-1:0] shadow_of(input logic [LINE_W-1:0] line);
    return shadow.exists(line) ? shadow[line] : u_mem.peek_line(line);
  endfunction

  task automatic core_read(input logic [LINE_W-1:0] line, input logic [PID_W-1:0] pid,
                           output int unsigned id, input logic [SRC_W-1:0] src = '0,
                           input int unsigned gap = 0);
    u_core.send(OPC_READ, addr_of(line), '0, '0, pid, src, -1, gap, id);
  endtask

  task automatic core_write(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                            input logic [PID_W-1:0] pid, output int unsigned id,
                            input logic [SRC_W-1:0] src = '0, input int unsigned gap = 0);
    u_core.send(OPC_WRITE_FULL, addr_of(line), data, '1, pid, src, -1, gap, id);
    shadow[line] = data;
  endtask

  task automatic core_write_part(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                                 input logic [LINE_BYTES-1:0] be, input logic [PID_W-1:0] pid,
                                 output int unsigned id, input logic [SRC_W-1:0] src = '0,
                                 input int unsigned gap = 0);
    u_core.send(OPC_WRITE_PART, addr_of(line), data, be, pid, src, -1, gap, id);
    shadow[line] = merge_bytes(shadow_of(line), data, be);
  endtask

  task automatic stash_write(
      input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
      input logic [LINE_BYTES-1:0] be, input bit full, input logic [PID_W-1:0] pid, input bit hint,
      input logic [CORE_W-1:0] core, output int unsigned id, input int unsigned gap = 0);
    u_stash.send(full ? OPC_WRITE_FULL : OPC_WRITE_PART, addr_of(line), data, be, pid, '0, -1, hint,
                 core, gap, id);
    shadow[line] = full ? data : merge_bytes(shadow_of(line), data, be);
  endtask

  task automatic wait_core(input int unsigned id, input logic [1:0] exp_status, input string what);
    u_core.wait_done(id);
    if (u_core.result_status(id) != exp_status)
      tb_error($sformatf("%s: status %0d, expected %0d", what, u_core.result_status(id), exp_status
               ));
  endtask

  task automatic wait_stash(input int unsigned id, input logic [1:0] exp_status, input string what);
    u_stash.wait_done(id);
    if (u_stash.result_status(id) != exp_status)
      tb_error($sformatf("%s: status %0d, expected %0d", what, u_stash.result_status(id), exp_status
               ));
  endtask

  task automatic read_line(input logic [LINE_W-1:0] line, input logic [PID_W-1:0] pid,
                           output logic [LINE_BITS-1:0] data, output logic [1:0] status);
    int unsigned id;
    core_read(line, pid, id);
    u_core.wait_done(id);
    data   = u_core.result_data(id);
    status = u_core.result_status(id);
  endtask

  // Reads a line and compares it with the shadow, or with the memory image for a line never
  // written by the test.
  task automatic expect_line(input logic [LINE_W-1:0] line, input logic [PID_W-1:0] pid,
                             input string what);
    logic [LINE_BITS-1:0] data;
    logic [1:0] status;
    read_line(line, pid, data, status);
    if (status != STATUS_OK) tb_error($sformatf("%s: line %h status %0d", what, line, status));
    else if (data != shadow_of(line))
      tb_error($sformatf("%s: line %h reads %h, expected %h", what, line, data, shadow_of(line)));
  endtask

  task automatic write_line(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                            input logic [PID_W-1:0] pid);
    int unsigned id;
    core_write(line, data, pid, id);
    wait_core(id, STATUS_OK, $sformatf("write of line %h", line));
  endtask

  task automatic write_line_part(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                                 input logic [LINE_BYTES-1:0] be, input logic [PID_W-1:0] pid);
    int unsigned id;
    core_write_part(line, data, be, pid, id);
    wait_core(id, STATUS_OK, $sformatf("partial write of line %h", line));
  endtask

  // REGISTERS
  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic set_ctrl(input bit misroute_en, input logic [1:0] stash_mode);
    reg_write(REG_CTRL, {29'd0, stash_mode, misroute_en});
  endtask

  task automatic set_partition(input logic [PID_W-1:0] pid, input logic [15:0] mask,
                               input logic [15:0] min_lines, input logic [15:0] max_lines,
                               input logic [1:0] mode, input bit no_alloc);
    reg_write(REG_PART_SEL, 32'(pid));
    reg_write(REG_PART_MASK, 32'(mask));
    reg_write(REG_PART_MIN, 32'(min_lines));
    reg_write(REG_PART_MAX, 32'(max_lines));
    reg_write(REG_PART_CFG, {29'd0, no_alloc, mode});
    reg_write(REG_PART_COMMIT, 32'd1);
  endtask

  function automatic logic [APB_ADDR_W-1:0] occ_reg(input int unsigned pid);
    return REG_OCC_BASE + APB_ADDR_W'(4 * pid);
  endfunction

  // MAINTENANCE
  task automatic maint_start(input bit invalidate, input bit by_pid, input logic [PID_W-1:0] pid,
                             input logic [LINE_W-1:0] lo, input logic [LINE_W-1:0] hi,
                             input bit exp_err = 1'b0);
    logic [ADDR_W-1:0] lo_addr;
    logic [ADDR_W-1:0] hi_addr;
    lo_addr = addr_of(lo);
    hi_addr = addr_of(hi);
    reg_write(REG_MAINT_LO_L, lo_addr[31:0]);
    reg_write(REG_MAINT_LO_H, 32'(lo_addr[ADDR_W-1:32]));
    reg_write(REG_MAINT_HI_L, hi_addr[31:0]);
    reg_write(REG_MAINT_HI_H, 32'(hi_addr[ADDR_W-1:32]));
    u_apb.write(REG_MAINT_CMD, {1'b1, 24'd0, pid, by_pid, invalidate}, exp_err);
  endtask

  // Polls until DONE, then clears DONE, WR_ERR and the interrupt bit. Returns the status seen.
  task automatic maint_wait(output logic [31:0] status);
    longint unsigned limit;
    limit = cycle + 64 * longint'(SETS * WAYS) + 100_000;
    do begin
      reg_read(REG_MAINT_STATUS, status);
    end while (!status[1] && cycle < limit);
    if (!status[1]) tb_error("maintenance command did not complete");
    if (status[0]) tb_error("MAINT_STATUS.BUSY still set with DONE");
    reg_write(REG_MAINT_STATUS, 32'h6);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_MAINT_DONE));
  endtask

  task automatic maint_run(input bit invalidate, input bit by_pid, input logic [PID_W-1:0] pid,
                           input logic [LINE_W-1:0] lo, input logic [LINE_W-1:0] hi);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] status;  // only WR_ERR is checked here
    /* verilator lint_on UNUSEDSIGNAL */
    maint_start(invalidate, by_pid, pid, lo, hi);
    maint_wait(status);
    if (status[2]) tb_error("maintenance command reports a write error");
  endtask

  // QUIESCENT POINTS

  // Waits until every model is idle and no handshake or valid has been seen for the given cycles.
  task automatic wait_quiet(input int unsigned quiet_cycles = 200);
    int unsigned n;
    n = 0;
    while (n < quiet_cycles) begin
      @(posedge clk);
      if (u_core.idle() && u_stash.idle() && u_mem.idle() && !progress && !crsp_valid &&
          !ccmp_valid && !scmp_valid && !hint_valid && !axi_arvalid && !axi_awvalid &&
          !axi_wvalid)
        n++;
      else n = 0;
    end
  endtask

  task automatic release_holds();
    u_mem.hold_ar = 1'b0;
    u_mem.hold_aw = 1'b0;
    u_mem.hold_w = 1'b0;
    u_mem.hold_r = 1'b0;
    u_mem.hold_b = 1'b0;
    u_stash.hint_hold = 1'b0;
  endtask

  task automatic quiescent_check();
    release_holds();
    wait_quiet();
    u_chk.check_quiescent();
  endtask

  // Cleans every line, then compares the memory image with the model.
  task automatic memory_check();
    release_holds();
    wait_quiet();
    maint_run(1'b0, 1'b0, '0, '0, LAST_LINE);
    wait_quiet();
    u_chk.check_quiescent();
    u_chk.check_memory();
  endtask

  // RANDOM TRAFFIC
  logic [LINE_W-1:0] hot_lines[$];
  logic [PID_W-1:0] traffic_pids[$];
  int unsigned pct_read = 45;
  int unsigned pct_full = 20;
  int unsigned pct_part = 20;  // the rest are stashes
  int unsigned traffic_srcs = 4;
  bit traffic_stop = 1'b0;
  int unsigned traffic_running = 0;

  task automatic random_op();
    logic [LINE_W-1:0] line;
    logic [PID_W-1:0] pid;
    logic [SRC_W-1:0] src;
    int unsigned pick;
    line = hot_lines[$urandom_range(hot_lines.size()-1)];
    pid  = traffic_pids[$urandom_range(traffic_pids.size()-1)];
    src  = SRC_W'($urandom_range(traffic_srcs - 1));
    pick = $urandom_range(99);
    if (pick < pct_read) begin
      u_core.send(OPC_READ, addr_of(line), '0, '0, pid, src, -1, 0, last_id);
    end else if (pick < pct_read + pct_full) begin
      u_core.send(OPC_WRITE_FULL, addr_of(line), random_line(), '1, pid, src, -1, 0, last_id);
    end else if (pick < pct_read + pct_full + pct_part) begin
      u_core.send(OPC_WRITE_PART, addr_of(line), random_line(), random_be(), pid, src, -1, 0,
                  last_id);
    end else begin
      u_stash.send($urandom_range(1) != 0 ? OPC_WRITE_FULL : OPC_WRITE_PART, addr_of(line),
                   random_line(), random_be(), pid, src, -1, 1'($urandom_range(1)),
                   CORE_W'($urandom_range(63)), 0, last_id);
    end
  endtask

  // Sends random requests over the hot lines, keeping at most the given number outstanding.
  task automatic traffic_body(input int unsigned count, input int unsigned depth);
    for (int unsigned i = 0; i < count && !traffic_stop; i++) begin
      while (u_core.outstanding() + u_stash.outstanding() >= depth && !traffic_stop) @(posedge clk);
      if (!traffic_stop) random_op();
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    traffic_running--;
  endtask

  task automatic run_traffic(input int unsigned count, input int unsigned depth = 24);
    traffic_running++;
    traffic_body(count, depth);
  endtask

  // The count is raised before the fork, because a forked process starts only when the caller
  // blocks, and a caller that waits for the count to fall would otherwise not wait at all.
  task automatic start_traffic(input int unsigned count, input int unsigned depth = 24);
    traffic_stop = 1'b0;
    traffic_running++;
    fork
      traffic_body(count, depth);
    join_none
  endtask

  task automatic stop_traffic();
    traffic_stop = 1'b1;
    while (traffic_running > 0) @(posedge clk);
  endtask

  // Sets every backpressure and reordering knob for random tests.
  task automatic set_backpressure(input int unsigned pct);
    u_core.rsp_stall_pct = pct;
    u_core.cmp_stall_pct = pct;
    u_core.req_gap_pct = pct / 2;
    u_core.wd_gap_pct = pct;
    u_stash.cmp_stall_pct = pct;
    u_stash.hint_stall_pct = pct;
    u_stash.req_gap_pct = pct / 2;
    u_stash.wd_gap_pct = pct;
    u_mem.ar_stall_pct = pct;
    u_mem.aw_stall_pct = pct;
    u_mem.w_stall_pct = pct;
    u_mem.r_stall_pct = pct;
    u_mem.b_stall_pct = pct;
    u_mem.reorder = pct > 0;
    u_mem.interleave = pct > 0;
  endtask

  // TESTS

  // SLEEPER MONITOR

  // Follows one request that a test expects to be returned and put to sleep, and flags every
  // operation of a younger request that issues against the rule of the returned reason while it
  // waits. Requests are told apart by class, source and tag, and aged by their acceptance cycle.
  localparam int REQ_KEY_W = 3 + SRC_W + RTAG_W;
  // P0 to P4, and one pick made in the cycle of a return, before the entry's state shows it
  localparam int unsigned RETURN_SHADOW = 5;
  localparam int unsigned OVERTAKES_SHOWN = 4;

  // Issue bound of the specification, 128 + N - 1 eligible cycles
  localparam int unsigned ISSUE_BOUND = 128 + RD_CREDITS + WB_CREDITS + ST_CREDITS + MT_DEPTH - 1;

  // The specification gives no figure from the last R beat of a fill to the close of its tracker,
  // so the tests allow 32 cycles for it. The other 6 cycles are the wake, the pick and P0 to P4.
  localparam int unsigned FILL_CLOSE_CYCLES = 32;
  localparam int unsigned WAKE_BOUND = FILL_CLOSE_CYCLES + ISSUE_BOUND + 6;

  longint unsigned accept_cycle[logic [REQ_KEY_W-1:0]];
  logic [LINE_W-1:0] ar_lines[1<<AXI_ID_W][$];  // lines of the open bursts of each read ID

  bit sleep_watch = 1'b0;
  logic [REQ_KEY_W-1:0] sleep_key;
  ret_e sleep_reason;
  logic [LINE_W-1:0] sleep_line;
  longint unsigned sleep_accept;
  int unsigned sleep_returns;  // returns with the followed reason
  int unsigned sleep_other_returns;
  bit sleep_waiting;
  longint unsigned sleep_last_return;
  longint unsigned sleep_fill;  // last R beat of the first fill that can wake it
  longint unsigned sleep_commit;
  int unsigned sleep_younger;  // younger requests of its line or set accepted while it slept
  int unsigned sleep_overtakes;
  string sleep_first_overtake;

  function automatic logic [REQ_KEY_W-1:0] req_key(input cls_e cls, input logic [SRC_W-1:0] src,
                                                   input logic [RTAG_W-1:0] tag);
    return {3'(cls), src, tag};
  endfunction

  // A line meets the followed request when it is its line (line busy) or in its set (set full).
  function automatic bit sleep_meets(input logic [LINE_W-1:0] line);
    if (sleep_reason == RET_SET_FULL) return set_of(line) == set_of(sleep_line);
    return line == sleep_line;
  endfunction

  function automatic string sleep_scope();
    if (sleep_reason == RET_SET_FULL) return "set";
    return "line";
  endfunction

  // Line busy: no younger operation of the line may issue. Set full: no younger miss of the set
  // may allocate a way. Only the fields of those rules are read from the commit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit sleep_breaks(input commit_t c);
    if (!sleep_meets(c.op.line)) return 1'b0;
    if (sleep_reason != RET_SET_FULL) return 1'b1;
    return !c.ret && !c.hit && (c.occ_inc || (c.trk_alloc && c.trk_has_way));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void note_accept(input cls_e cls, input logic [SRC_W-1:0] src,
                                      input logic [RTAG_W-1:0] tag, input logic [LINE_W-1:0] line);
    logic [REQ_KEY_W-1:0] key;
    key = req_key(cls, src, tag);
    accept_cycle[key] = cycle;
    if (!sleep_watch) return;
    if (key == sleep_key) sleep_accept = cycle;
    else if (sleep_returns > 0 && sleep_commit == 0 && sleep_meets(line)) sleep_younger++;
  endfunction

  function automatic void note_commit(input commit_t c);
    logic [REQ_KEY_W-1:0] key;
    string outcome;
    key = req_key(c.op.cls, c.op.src, c.op.rtag);
    if (key == sleep_key) begin
      if (c.ret && c.reason == sleep_reason) begin
        sleep_returns++;
        sleep_waiting = 1'b1;
        sleep_last_return = cycle;
      end else if (c.ret) begin
        sleep_other_returns++;
        sleep_waiting = 1'b0;
      end else begin
        sleep_commit  = cycle;
        sleep_waiting = 1'b0;
      end
      return;
    end

    // Only an operation that commits more than RETURN_SHADOW cycles after the return was picked
    // while the followed request slept.
    if (!sleep_waiting || cycle <= sleep_last_return + longint'(RETURN_SHADOW)) return;
    if (!(c.op.cls inside {CLS_RD, CLS_WB, CLS_ST}) || !accept_cycle.exists(key)) return;
    if (accept_cycle[key] <= sleep_accept || !sleep_breaks(c)) return;
    sleep_overtakes++;
    if (c.ret) outcome = "returned";
    else outcome = "committed";
    if (sleep_overtakes <= OVERTAKES_SHOWN)
      $display(
          "tb_top: cycle %0d: class %0d src %0d tag %0d line %h, accepted in cycle %0d, %s while the followed request waits since cycle %0d",
          cycle,
          c.op.cls,
          c.op.src,
          c.op.rtag,
          c.op.line,
          accept_cycle[key],
          outcome,
          sleep_last_return
      );
    if (sleep_overtakes == 1)
      sleep_first_overtake = $sformatf(
          "class %0d src %0d tag %0d line %h accepted in cycle %0d, %s in cycle %0d",
          c.op.cls,
          c.op.src,
          c.op.rtag,
          c.op.line,
          accept_cycle[key],
          outcome,
          cycle
      );
  endfunction

  // PORT COUNTS

  // Credits, answers and commits per class since the last clear_counts(). A write or stash credit
  // must not come back ahead of the completions taken, which early_credits counts.
  int unsigned rd_credits;
  int unsigned wb_credits;
  int unsigned st_credits;
  int unsigned rd_commits;
  int unsigned wb_commits;
  int unsigned st_commits;
  int unsigned rsp_taken;
  int unsigned cmp_taken;
  int unsigned scmp_taken;
  int unsigned early_credits;

  function automatic void clear_counts();
    rd_credits = 0;
    wb_credits = 0;
    st_credits = 0;
    rd_commits = 0;
    wb_commits = 0;
    st_commits = 0;
    rsp_taken = 0;
    cmp_taken = 0;
    scmp_taken = 0;
    early_credits = 0;
  endfunction

  function automatic void count_ports();
    if (crd_rd) rd_credits++;
    if (crd_wb) wb_credits++;
    if (crd_st) st_credits++;
    if (crsp_valid && crsp_ready && crsp_last) rsp_taken++;
    if (ccmp_valid && ccmp_ready) cmp_taken++;
    if (scmp_valid && scmp_ready) scmp_taken++;
    if (commit.valid && !commit.ret) begin
      if (commit.op.cls == CLS_RD) rd_commits++;
      if (commit.op.cls == CLS_WB) wb_commits++;
      if (commit.op.cls == CLS_ST) st_commits++;
    end
    if (wb_credits > cmp_taken || st_credits > scmp_taken) early_credits++;
  endfunction

  // RESOURCE MONITOR

  // What the ports show of used-up resources: AXI reads in flight (a tracker each, once its AR is
  // sent), writes from AW to B (a write-back entry each, once its AW is sent), reads in flight per
  // set, and cycles in which a requester holds requests of a class without a credit for it. The
  // commit record adds the returns by reason.
  int unsigned res_ar_open;
  int unsigned res_aw_open;
  int unsigned res_ar_set[int unsigned];
  int unsigned res_sets_at_ways;
  logic [LINE_W-1:0] res_ar_q[1<<AXI_ID_W][$];
  int unsigned res_ar_max;
  int unsigned res_aw_max;
  int unsigned res_set_max;
  longint unsigned res_trk_cycles;  // cycles with TRACKERS reads in flight
  longint unsigned res_wb_cycles;  // cycles with WB_ENTRIES writes in flight
  longint unsigned res_set_cycles;  // cycles with WAYS reads in flight to one set
  longint unsigned res_credit_stalls[3];
  int unsigned res_returns[8];  // by return reason

  function automatic void clear_resources();
    res_ar_max = 0;
    res_aw_max = 0;
    res_set_max = 0;
    res_trk_cycles = 0;
    res_wb_cycles = 0;
    res_set_cycles = 0;
    res_credit_stalls = '{0, 0, 0};
    foreach (res_returns[i]) res_returns[i] = 0;
  endfunction

  function automatic void note_resources();
    int unsigned set;
    logic [LINE_W-1:0] line;
    if (axi_arvalid && axi_arready) begin
      line = axi_araddr[ADDR_W-1:OFFSET_W];
      set  = set_of(line);
      res_ar_q[axi_arid].push_back(line);
      res_ar_open++;
      res_ar_set[set] = res_ar_set.exists(set) ? res_ar_set[set] + 1 : 1;
      if (res_ar_set[set] == WAYS) res_sets_at_ways++;
      if (res_ar_set[set] > res_set_max) res_set_max = res_ar_set[set];
    end
    if (axi_rvalid && axi_rready && axi_rlast && res_ar_q[axi_rid].size() > 0) begin
      line = res_ar_q[axi_rid].pop_front();
      set  = set_of(line);
      res_ar_open--;
      if (res_ar_set[set] == WAYS) res_sets_at_ways--;
      res_ar_set[set]--;
      if (res_ar_set[set] == 0) res_ar_set.delete(set);
    end
    if (axi_awvalid && axi_awready) res_aw_open++;
    if (axi_bvalid && axi_bready && res_aw_open > 0) res_aw_open--;
    if (res_ar_open > res_ar_max) res_ar_max = res_ar_open;
    if (res_aw_open > res_aw_max) res_aw_max = res_aw_open;
    if (res_ar_open >= TRACKERS) res_trk_cycles++;
    if (res_aw_open >= WB_ENTRIES) res_wb_cycles++;
    if (res_sets_at_ways > 0) res_set_cycles++;
    if (u_core.rd_credits == 0 && u_core.rd_q.size() > 0) res_credit_stalls[0]++;
    if (u_core.wb_credits == 0 && u_core.wb_q.size() > 0) res_credit_stalls[1]++;
    if (u_stash.st_credits == 0 && u_stash.req_q.size() > 0) res_credit_stalls[2]++;
    if (commit.valid && commit.ret) res_returns[int'(commit.reason)]++;
  endfunction

  initial begin
    clear_resources();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        res_ar_open = 0;
        res_aw_open = 0;
        res_sets_at_ways = 0;
        res_ar_set.delete();
        foreach (res_ar_q[i]) res_ar_q[i].delete();
      end else begin
        note_resources();
      end
    end
  end

  task automatic print_resources(input string label);
    $display("%s: AXI reads in flight: most %0d of %0d trackers, %0d cycles with all in flight",
             label, res_ar_max, TRACKERS, res_trk_cycles);
    $display(
        "%s: AXI writes in flight: most %0d of %0d write-back entries, %0d cycles with all in flight",
        label, res_aw_max, WB_ENTRIES, res_wb_cycles);
    $display(
        "%s: AXI reads in flight to one set: most %0d of %0d ways, %0d cycles with a set at %0d",
        label, res_set_max, WAYS, res_set_cycles, WAYS);
    $display("%s: cycles with requests held for lack of credit: RD %0d, WB %0d, ST %0d", label,
             res_credit_stalls[0], res_credit_stalls[1], res_credit_stalls[2]);
    $display(
        "%s: returns in the commit record: set full %0d, trackers full %0d, write-back full %0d, line busy %0d, bank full %0d, replay %0d",
        label, res_returns[RET_SET_FULL], res_returns[RET_TRK_FULL], res_returns[RET_WB_FULL],
        res_returns[RET_LINE_BUSY], res_returns[RET_BANK_FULL], res_returns[RET_REPLAY]);
  endtask

  // ISSUE LOG

  // Cycle and class of every operation leaving P4, returned or not, while logging is on. One
  // operation is issued per commit record, so the log gives the arbiter's picks in order.
  bit issue_log_on = 1'b0;
  longint unsigned issue_cycles[$];
  cls_e issue_classes[$];

  // BACKLOG TRAFFIC

  // Keeps the RD, WB and ST classes supplied with hits on resident lines, so that each has a
  // request waiting at every pick.
  logic [LINE_W-1:0] busy_read_lines[$];
  logic [LINE_W-1:0] busy_write_lines[$];
  logic [LINE_W-1:0] busy_stash_lines[$];
  bit busy_stop = 1'b0;
  bit busy_running = 1'b0;
  bit busy_reads = 1'b1;
  logic [PID_W-1:0] busy_write_pid = '0;

  task automatic run_busy();
    busy_running = 1'b1;
    while (!busy_stop) begin
      if (busy_reads && u_core.queued_reads() < 8)
        u_core.send(OPC_READ, addr_of(busy_read_lines[$urandom_range(busy_read_lines.size()-1)]),
                    '0, '0, '0, SRC_W'($urandom_range(3)), -1, 0, last_id);
      else if (u_core.outstanding() < RD_CREDITS + WB_CREDITS + 16)
        u_core.send(OPC_WRITE_FULL, addr_of(
                    busy_write_lines[$urandom_range(busy_write_lines.size()-1)]), random_line(), '1,
                    busy_write_pid, SRC_W'($urandom_range(3)), -1, 0, last_id);
      if (u_stash.outstanding() < ST_CREDITS + 8)
        u_stash.send(OPC_WRITE_FULL, addr_of(
                     busy_stash_lines[$urandom_range(busy_stash_lines.size()-1)]), random_line(),
                     '1, '0, SRC_W'($urandom_range(3)), -1, 1'b0, '0, 0, last_id);
      @(posedge clk);
    end
    busy_running = 1'b0;
  endtask

  task automatic start_busy();
    busy_stop = 1'b0;
    fork
      run_busy();
    join_none
  endtask

  task automatic stop_busy();
    busy_stop = 1'b1;
    while (busy_running) @(posedge clk);
  endtask

  // WRITE-BACK RESERVATION MONITOR

  // Follows the request that holds the write-back reservation and a later request returned with
  // RET_WB_FULL, and counts the entries that requests younger than the waiter take while it waits.
  // A return of the waiter is lost when a younger request took an entry since its previous return.
  bit resv_watch = 1'b0;
  logic [REQ_KEY_W-1:0] resv_holder;
  logic [REQ_KEY_W-1:0] resv_waiter;
  logic [LINE_W-1:0] resv_fill_line;  // line whose fill lets the holder commit
  int unsigned resv_holder_returns;  // with RET_WB_FULL
  int unsigned resv_holder_busy;  // RET_LINE_BUSY after a RET_WB_FULL, so while holding
  longint unsigned resv_holder_commit;
  int unsigned resv_waiter_returns;  // with RET_WB_FULL
  int unsigned resv_waiter_other;
  int unsigned resv_losses;
  int unsigned resv_younger_takes;
  bit resv_taken;
  longint unsigned resv_waiter_commit;
  longint unsigned resv_answer;  // last response beat of the waiter
  longint unsigned resv_fill;  // last R beat of the first fill of resv_fill_line
  localparam int unsigned RESV_RETURNS_SHOWN = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void note_resv_commit(input commit_t c);
    logic [REQ_KEY_W-1:0] key;
    key = req_key(c.op.cls, c.op.src, c.op.rtag);
    if (key == resv_holder) begin
      if (!c.ret) resv_holder_commit = cycle;
      else if (c.reason == RET_WB_FULL) resv_holder_returns++;
      else if (c.reason == RET_LINE_BUSY && resv_holder_returns > 0) resv_holder_busy++;
      return;
    end

    if (key == resv_waiter) begin
      if (!c.ret) begin
        resv_waiter_commit = cycle;
      end else if (c.reason == RET_WB_FULL) begin
        if (resv_taken) resv_losses++;
        resv_waiter_returns++;
        if (resv_waiter_returns <= RESV_RETURNS_SHOWN)
          $display(
              "tb_top: cycle %0d: waiter return %0d with RET_WB_FULL, %0d lost",
              cycle,
              resv_waiter_returns,
              resv_losses
          );
        resv_taken = 1'b0;
      end else begin
        resv_waiter_other++;
      end
      return;
    end

    // younger than the waiter and taking a write-back entry
    if (resv_waiter_returns == 0 || resv_waiter_commit != 0 || c.ret || !c.wb_alloc) return;
    if (!accept_cycle.exists(key) || !accept_cycle.exists(resv_waiter)) return;
    if (accept_cycle[key] <= accept_cycle[resv_waiter]) return;
    resv_younger_takes++;
    resv_taken = 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void note_resv_answer();
    if (resv_answer == 0 && req_key(CLS_RD, crsp_src, crsp_tag) == resv_waiter) resv_answer = cycle;
  endfunction

  initial begin
    clear_counts();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        foreach (ar_lines[i]) ar_lines[i].delete();
      end else begin
        count_ports();
        if (issue_log_on && commit.valid) begin
          issue_cycles.push_back(cycle);
          issue_classes.push_back(commit.op.cls);
        end
        if (creq_valid && creq_ready)
          note_accept(
              (creq_opcode == OPC_WRITE_FULL || creq_opcode == OPC_WRITE_PART) ? CLS_WB : CLS_RD,
              creq_src, creq_tag, creq_addr[ADDR_W-1:OFFSET_W]);
        if (sreq_valid && sreq_ready)
          note_accept(CLS_ST, sreq_src, sreq_tag, sreq_addr[ADDR_W-1:OFFSET_W]);
        if (commit.valid && sleep_watch) note_commit(commit);
        if (commit.valid && resv_watch) note_resv_commit(commit);
        if (resv_watch && crsp_valid && crsp_ready && crsp_last) note_resv_answer();
        if (axi_arvalid && axi_arready) ar_lines[axi_arid].push_back(axi_araddr[ADDR_W-1:OFFSET_W]);
        if (axi_rvalid && axi_rready && axi_rlast && ar_lines[axi_rid].size() > 0) begin
          if (sleep_watch && sleep_returns > 0 && sleep_fill == 0 && sleep_meets(
                  ar_lines[axi_rid][0]
              ))
            sleep_fill = cycle;
          if (resv_watch && resv_fill == 0 && ar_lines[axi_rid][0] == resv_fill_line)
            resv_fill = cycle;
          void'(ar_lines[axi_rid].pop_front());
        end
      end
    end
  end

  // Call before the followed request is queued.
  task automatic watch_sleeper(input cls_e cls, input logic [SRC_W-1:0] src,
                               input logic [RTAG_W-1:0] tag, input ret_e reason,
                               input logic [LINE_W-1:0] line);
    sleep_key = req_key(cls, src, tag);
    sleep_reason = reason;
    sleep_line = line;
    sleep_accept = '1;
    sleep_returns = 0;
    sleep_other_returns = 0;
    sleep_waiting = 1'b0;
    sleep_last_return = 0;
    sleep_fill = 0;
    sleep_commit = 0;
    sleep_younger = 0;
    sleep_overtakes = 0;
    sleep_first_overtake = "";
    sleep_watch = 1'b1;
  endtask

  // Returns once the followed request has been returned with its reason, or after the limit.
  task automatic wait_sleep(input int unsigned limit);
    longint unsigned stop_at;
    stop_at = cycle + longint'(limit);
    while (sleep_returns == 0 && sleep_commit == 0 && cycle < stop_at) @(posedge clk);
  endtask

  // Checks one followed request once it has committed, and returns whether it slept.
  task automatic check_sleeper(input string what, output bit slept);
    longint unsigned delay;
    sleep_watch = 1'b0;
    slept = sleep_returns > 0;
    $display(
        "tb_top: %s: %0d returns with reason %0d, %0d other returns, %0d younger requests of its %s accepted while it slept, %0d issued against the rule",
        what, sleep_returns, sleep_reason, sleep_other_returns, sleep_younger, sleep_scope(),
        sleep_overtakes);
    if (!slept) begin
      tb_error($sformatf(
               "%s: never returned with reason %0d, the sleep was not reached", what, sleep_reason
               ));
      return;
    end
    tb_check(sleep_younger > 0, $sformatf("%s: no younger request arrived while it slept", what));
    if (sleep_overtakes > 0)
      tb_error($sformatf(
               "%s: %0d younger operations issued while it waited, first: %s",
               what,
               sleep_overtakes,
               sleep_first_overtake
               ));
    if (sleep_commit == 0) begin
      tb_error($sformatf("%s: never committed", what));
    end else if (sleep_fill == 0 || sleep_fill > sleep_commit) begin
      tb_error($sformatf(
               "%s: committed in cycle %0d with no fill of its %s before",
               what,
               sleep_commit,
               sleep_scope()
               ));
    end else begin
      delay = sleep_commit - sleep_fill;
      $display(
          "tb_top: %s: committed %0d cycles after the first fill that could wake it (bound %0d)",
          what, delay, WAKE_BOUND);
      tb_check(delay <= longint'(WAKE_BOUND), $sformatf(
               "%s: committed %0d cycles after the first fill that could wake it, bound %0d",
               what,
               delay,
               WAKE_BOUND
               ));
    end
  endtask

  // Call before the holder is queued.
  task automatic watch_reservation(input logic [REQ_KEY_W-1:0] holder,
                                   input logic [REQ_KEY_W-1:0] waiter,
                                   input logic [LINE_W-1:0] fill_line);
    resv_holder = holder;
    resv_waiter = waiter;
    resv_fill_line = fill_line;
    resv_holder_returns = 0;
    resv_holder_busy = 0;
    resv_holder_commit = 0;
    resv_waiter_returns = 0;
    resv_waiter_other = 0;
    resv_losses = 0;
    resv_younger_takes = 0;
    resv_taken = 1'b0;
    resv_waiter_commit = 0;
    resv_answer = 0;
    resv_fill = 0;
    resv_watch = 1'b1;
  endtask

  // Checks that the holder slept for its line while it held the reservation, that the waiter was
  // returned for the pool, lost at most the given number of returns, and was answered before the
  // fill that lets the holder commit.
  task automatic check_reservation(input int unsigned loss_max);
    resv_watch = 1'b0;
    $display(
        "tb_top: holder: %0d returns with RET_WB_FULL, then %0d with RET_LINE_BUSY while holding the reservation, committed in cycle %0d",
        resv_holder_returns, resv_holder_busy, resv_holder_commit);
    $display(
        "tb_top: waiter: %0d returns with RET_WB_FULL (%0d lost), %0d other returns, %0d entries taken by younger requests while it waited, committed in cycle %0d, answered in cycle %0d",
        resv_waiter_returns, resv_losses, resv_waiter_other, resv_younger_takes,
        resv_waiter_commit, resv_answer);
    $display("tb_top: fill of line %h in cycle %0d", resv_fill_line, resv_fill);
    if (resv_holder_returns == 0 || resv_holder_busy == 0 || resv_waiter_returns == 0) begin
      tb_error($sformatf(
               "sequence not reached: holder %0d pool and %0d line-busy returns, waiter %0d pool returns",
               resv_holder_returns,
               resv_holder_busy,
               resv_waiter_returns
               ));
      return;
    end
    tb_check(resv_losses <= loss_max, $sformatf(
             "waiter lost %0d returns, at most %0d allowed", resv_losses, loss_max));
    if (resv_answer == 0) tb_error("waiter never answered");
    else if (resv_fill == 0) tb_error($sformatf("no fill of line %h seen", resv_fill_line));
    else if (resv_fill < resv_answer)
      tb_error($sformatf(
               "waiter answered in cycle %0d, after the fill of line %h in cycle %0d",
               resv_answer,
               resv_fill_line,
               resv_fill
               ));
  endtask

  // Requests whose answers a test does not follow and registers of which it reads one field leave
  // variables and bits unused in the test bodies.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "smoke_paths.svh"
  `include "reset_mid_traffic.svh"
  `include "reset_first_cycle.svh"
  `include "random_traffic.svh"
  `include "corner_set_all_held.svh"
  `include "corner_wb_read_race.svh"
  `include "corner_read_wb_buffer.svh"
  `include "corner_stash_evict.svh"
  `include "corner_mask_shrink.svh"
  `include "corner_same_set_pairs.svh"
  `include "corner_credit_cycling.svh"
  `include "corner_last_resource.svh"
  `include "corner_fill_interleave.svh"
  `include "corner_ecc_poison.svh"
  `include "review_part_full_wb_full.svh"
  `include "review_poll_wb_line.svh"
  `include "review_maint_clean_done.svh"
  `include "credits_classes.svh"
  `include "stash_modes.svh"
  `include "axi_errors.svh"
  `include "perf_read_hits.svh"
  `include "perf_stream_miss.svh"
  `include "perf_stream_slices.svh"
  `include "perf_isolation.svh"
  `include "registers.svh"
  `include "cex_class_order.svh"
  `include "cex_late_forward.svh"
  `include "cex_reserve.svh"
  `include "cex_line_order.svh"
  `include "cex_set_order.svh"
  `include "cex_wake_from_issue.svh"
  `include "cex_reserve_counts_p4.svh"
  `include "cex_window.svh"
  `include "cex_window_depth.svh"
  `include "p1_line_sleeper.svh"
  `include "p2_set_sleeper.svh"
  `include "stash_mode_accept.svh"
  `include "credit_return.svh"
  `include "arb_weights.svh"
  `include "cex_single_reservation.svh"
  `include "maint_bound.svh"
  `include "part_mode_changes.svh"
  `include "stash_quota_hints.svh"
  `include "ingress_starvation.svh"
  `include "victim_quota.svh"
  `include "maint_range_edges.svh"
  `include "stash_hit_hints.svh"
  `include "maint_held_way.svh"
  `include "part_commit_atomic.svh"
  `include "hint_queue_edge.svh"
  `include "in_priority.svh"
  `include "victim_tiers_traffic.svh"
  `include "trk_commit_load.svh"
  `include "data_slot_enables.svh"
  `include "data_fill_order.svh"
  `include "part_no_allocation.svh"
  `include "quota_set_limit.svh"
  `include "one_credit_slots.svh"
  `include "part_mask_high_ways.svh"
  `include "axi_bready_after_reset.svh"
  `include "axi_comb_paths.svh"
  `include "corner_r_stage.svh"
  `include "reset_partial.svh"
  `include "axi_id_rotation.svh"
  `include "hint_staged.svh"
  `include "ingress_back_to_back.svh"
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    rst_n = 1'b0;
    slice_id = SLICE_ID;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_paths";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    void'($urandom(seed));
    $display(
        "tb_top: test %s seed %0d, %0d sets, %0d ways, %0d trackers, %0d write-back entries, credits RD %0d WB %0d ST %0d",
        test_name, seed, SETS, WAYS, TRACKERS, WB_ENTRIES, RD_CREDITS, WB_CREDITS, ST_CREDITS);
    reset_dut(8);
    wait_ready();
    test_go = 1'b1;
    if (!(test_name inside {"smoke_paths", "reset_mid_traffic", "reset_first_cycle", "random_traffic", "corner_set_all_held", "corner_wb_read_race", "corner_read_wb_buffer", "corner_stash_evict", "corner_mask_shrink", "corner_same_set_pairs", "corner_credit_cycling", "corner_last_resource", "corner_fill_interleave", "corner_ecc_poison", "review_part_full_wb_full", "review_poll_wb_line", "review_maint_clean_done", "credits_classes", "stash_modes", "axi_errors", "perf_read_hits", "perf_stream_miss", "perf_isolation", "registers", "cex_class_order", "cex_late_forward", "cex_reserve", "cex_line_order", "cex_set_order", "cex_wake_from_issue", "cex_reserve_counts_p4", "cex_window", "cex_window_depth", "p1_line_sleeper", "p2_set_sleeper", "stash_mode_accept", "credit_return", "arb_weights", "cex_single_reservation", "maint_bound", "part_mode_changes", "stash_quota_hints", "ingress_starvation", "maint_bound_urgent", "random_traffic_full", "victim_quota", "maint_range_edges", "stash_hit_hints", "maint_held_way", "part_commit_atomic", "hint_queue_edge", "in_priority", "victim_tiers_traffic", "trk_commit_load", "data_slot_enables", "data_fill_order", "part_no_allocation", "quota_set_limit", "one_credit_slots", "part_mask_high_ways", "axi_bready_after_reset", "axi_comb_paths", "corner_r_stage", "reset_partial", "axi_id_rotation", "perf_stream_slices", "hint_staged", "ingress_back_to_back"}))
      end_test($sformatf("unknown test %s", test_name));
  end

  // Each test runs in its own process, which keeps the generated code of one test apart from the
  // others and the C++ build short.

  initial begin
    wait (test_go);
    if (test_name == "smoke_paths") begin
      test_smoke_paths();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_mid_traffic") begin
      test_reset_mid_traffic();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_first_cycle") begin
      test_reset_first_cycle();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "random_traffic") begin
      test_random_traffic();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_set_all_held") begin
      test_corner_set_all_held();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_wb_read_race") begin
      test_corner_wb_read_race();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_read_wb_buffer") begin
      test_corner_read_wb_buffer();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_stash_evict") begin
      test_corner_stash_evict();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_mask_shrink") begin
      test_corner_mask_shrink();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_same_set_pairs") begin
      test_corner_same_set_pairs();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_credit_cycling") begin
      test_corner_credit_cycling();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_last_resource") begin
      test_corner_last_resource();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_fill_interleave") begin
      test_corner_fill_interleave();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_ecc_poison") begin
      test_corner_ecc_poison();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "review_part_full_wb_full") begin
      test_review_part_full_wb_full();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "review_poll_wb_line") begin
      test_review_poll_wb_line();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "review_maint_clean_done") begin
      test_review_maint_clean_done();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "credits_classes") begin
      test_credits_classes();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stash_modes") begin
      test_stash_modes();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "axi_errors") begin
      test_axi_errors();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_read_hits") begin
      test_perf_read_hits();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_stream_miss") begin
      test_perf_stream_miss();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_stream_slices") begin
      test_perf_stream_slices();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_isolation") begin
      test_perf_isolation();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "registers") begin
      test_registers();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_class_order") begin
      test_cex_class_order();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_late_forward") begin
      test_cex_late_forward();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_reserve") begin
      test_cex_reserve();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_line_order") begin
      test_cex_line_order();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_set_order") begin
      test_cex_set_order();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_wake_from_issue") begin
      test_cex_wake_from_issue();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_reserve_counts_p4") begin
      test_cex_reserve_counts_p4();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_window") begin
      test_cex_window();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_window_depth") begin
      test_cex_window_depth();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "p1_line_sleeper") begin
      test_p1_line_sleeper();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "p2_set_sleeper") begin
      test_p2_set_sleeper();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stash_mode_accept") begin
      test_stash_mode_accept();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "credit_return") begin
      test_credit_return();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "arb_weights") begin
      test_arb_weights();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "cex_single_reservation") begin
      test_cex_single_reservation();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "maint_bound") begin
      test_maint_bound();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "part_mode_changes") begin
      test_part_mode_changes();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stash_quota_hints") begin
      test_stash_quota_hints();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ingress_starvation") begin
      test_ingress_starvation();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "maint_bound_urgent") begin
      test_maint_bound_urgent();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victim_quota") begin
      test_victim_quota();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "maint_range_edges") begin
      test_maint_range_edges();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stash_hit_hints") begin
      test_stash_hit_hints();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "maint_held_way") begin
      test_maint_held_way();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "part_commit_atomic") begin
      test_part_commit_atomic();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hint_queue_edge") begin
      test_hint_queue_edge();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "in_priority") begin
      test_in_priority();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victim_tiers_traffic") begin
      test_victim_tiers_traffic();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "trk_commit_load") begin
      test_trk_commit_load();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "data_slot_enables") begin
      test_data_slot_enables();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "data_fill_order") begin
      test_data_fill_order();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "part_no_allocation") begin
      test_part_no_allocation();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "quota_set_limit") begin
      test_quota_set_limit();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "one_credit_slots") begin
      test_one_credit_slots();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "part_mask_high_ways") begin
      test_part_mask_high_ways();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "axi_bready_after_reset") begin
      test_axi_bready_after_reset();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "axi_comb_paths") begin
      test_axi_comb_paths();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "corner_r_stage") begin
      test_corner_r_stage();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_partial") begin
      test_reset_partial();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "axi_id_rotation") begin
      test_axi_id_rotation();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hint_staged") begin
      test_hint_staged();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ingress_back_to_back") begin
      test_ingress_back_to_back();
      end_test();
    end
  end

  // The same test under its own name for the full-size seeds, which have a known issue of their
  // own.
  initial begin
    wait (test_go);
    if (test_name == "random_traffic_full") begin
      test_random_traffic();
      end_test();
    end
  end
endmodule
