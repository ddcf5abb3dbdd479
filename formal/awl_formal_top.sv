// Formal harness: the slice at 4 sets, 4 ways and 4 trackers under a legal environment.
module awl_formal_top
  import awl_pkg::*;
#(
    parameter int SETS       = 4,
    parameter int WAYS       = 4,
    parameter int TRACKERS   = 4,
    parameter int WB_ENTRIES = 2,
    parameter int RD_CREDITS = 2,
    parameter int WB_CREDITS = 2,
    parameter int ST_CREDITS = 1,
    parameter int LINE_SPAN  = 10,  // low line address bits that requests may set
    parameter int STALL      = 2,   // a ready or owed valid is low for fewer cycles in a row
    parameter int R_LAT      = 2,   // longest delay from AR to the first R beat offered
    parameter int B_LAT      = 2,   // longest delay from the last W beat to B offered
    parameter int RSP_BOUND  = 22,
    parameter int WB_BOUND   = 16,
    // Read by the progress task only.
    /* verilator lint_off UNUSEDPARAM */
    parameter int MAX_OUT    = 1,   // core requests outstanding at once
    parameter int WATCH_BY   = 5,   // last cycle in which the watched request is accepted
    parameter int REQUESTS   = 2,   // core reads in the whole trace, meeting tasks only
    parameter int ACCEPT_BY  = 5    // last cycle in which a core read is accepted, likewise
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLICE_ID_W-1:0] i_slice_id,

    // FREE CHOICES OF THE REQUESTERS
    input logic              i_creq_valid,
    input logic [ADDR_W-1:0] i_creq_addr,
    input logic [       1:0] i_creq_opcode,
    input logic [ PID_W-1:0] i_creq_pid,
    input logic [ SRC_W-1:0] i_creq_src,
    input logic [RTAG_W-1:0] i_creq_tag,
    input logic              i_cwd_valid,
    input logic              i_sreq_valid,
    input logic [ADDR_W-1:0] i_sreq_addr,
    input logic [       1:0] i_sreq_opcode,
    input logic [ PID_W-1:0] i_sreq_pid,
    input logic [ SRC_W-1:0] i_sreq_src,
    input logic [RTAG_W-1:0] i_sreq_tag,
    input logic              i_sreq_hint,
    input logic [CORE_W-1:0] i_sreq_core,
    input logic              i_swd_valid,
    input logic              i_crsp_ready,
    input logic              i_ccmp_ready,
    input logic              i_scmp_ready,
    input logic              i_watch_core,
    input logic              i_watch_stash,

    // FREE CHOICES OF THE MEMORY
    input logic                i_axi_awready,
    input logic                i_axi_wready,
    input logic                i_axi_arready,
    input logic [AXI_ID_W-1:0] i_r_pick,
    input logic [         2:0] i_r_delay,
    input logic [         1:0] i_r_resp,
    input logic [AXI_ID_W-1:0] i_b_pick,
    input logic [         2:0] i_b_delay,
    input logic [         1:0] i_b_resp
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int CREDIT_W = 5;
  localparam int STALL_W = 4;
  localparam int OWED_W = 6;

  // RESET
  // The slice leaves reset after the first cycle and is not reset again. The harness is read
  // by the formal tools only, which take the initial value.
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // SLICE
  logic                creq_ready;
  logic                cwd_ready;
  logic                cwd_last;
  logic                crsp_valid;
  logic [   SRC_W-1:0] crsp_src;
  logic [  RTAG_W-1:0] crsp_tag;
  logic                crsp_last;
  logic                ccmp_valid;
  logic [   SRC_W-1:0] ccmp_src;
  logic [  RTAG_W-1:0] ccmp_tag;
  logic                crd_rd;
  logic                crd_wb;
  logic                crd_st;
  logic                sreq_ready;
  logic                swd_ready;
  logic                swd_last;
  logic                scmp_valid;
  logic [   SRC_W-1:0] scmp_src;
  logic [  RTAG_W-1:0] scmp_tag;
  logic [AXI_ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic                awvalid;
  logic                wlast;
  logic                wvalid;
  logic                bready;
  logic [AXI_ID_W-1:0] arid;
  logic                arvalid;
  logic                rready;
  logic                rvalid_r;
  logic [AXI_ID_W-1:0] rid_r;
  logic [         1:0] rresp_r;
  logic                rlast_r;
  logic                bvalid_r;
  logic [AXI_ID_W-1:0] bid_r;
  logic [         1:0] bresp_r;

  // Outputs that no property reads are left open, so that their logic drops out of the proof.
  /* verilator lint_off PINCONNECTEMPTY */
  awl_top #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .RD_CREDITS(RD_CREDITS),
      .WB_CREDITS(WB_CREDITS),
      .ST_CREDITS(ST_CREDITS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slice_id   (i_slice_id),
      .i_creq_valid (i_creq_valid),
      .o_creq_ready (creq_ready),
      .i_creq_addr  (i_creq_addr),
      .i_creq_opcode(i_creq_opcode),
      .i_creq_pid   (i_creq_pid),
      .i_creq_src   (i_creq_src),
      .i_creq_tag   (i_creq_tag),
      .i_cwd_valid  (i_cwd_valid),
      .o_cwd_ready  (cwd_ready),
      .i_cwd_data   ('0),
      .i_cwd_be     ('1),
      .i_cwd_last   (cwd_last),
      .o_crsp_valid (crsp_valid),
      .i_crsp_ready (i_crsp_ready),
      .o_crsp_data  (),
      .o_crsp_src   (crsp_src),
      .o_crsp_tag   (crsp_tag),
      .o_crsp_status(),
      .o_crsp_last  (crsp_last),
      .o_ccmp_valid (ccmp_valid),
      .i_ccmp_ready (i_ccmp_ready),
      .o_ccmp_src   (ccmp_src),
      .o_ccmp_tag   (ccmp_tag),
      .o_ccmp_status(),
      .o_crd_rd     (crd_rd),
      .o_crd_wb     (crd_wb),
      .o_crd_st     (crd_st),
      .i_sreq_valid (i_sreq_valid),
      .o_sreq_ready (sreq_ready),
      .i_sreq_addr  (i_sreq_addr),
      .i_sreq_opcode(i_sreq_opcode),
      .i_sreq_pid   (i_sreq_pid),
      .i_sreq_src   (i_sreq_src),
      .i_sreq_tag   (i_sreq_tag),
      .i_sreq_hint  (i_sreq_hint),
      .i_sreq_core  (i_sreq_core),
      .i_swd_valid  (i_swd_valid),
      .o_swd_ready  (swd_ready),
      .i_swd_data   ('0),
      .i_swd_be     ('1),
      .i_swd_last   (swd_last),
      .o_scmp_valid (scmp_valid),
      .i_scmp_ready (i_scmp_ready),
      .o_scmp_src   (scmp_src),
      .o_scmp_tag   (scmp_tag),
      .o_scmp_status(),
      .o_hint_valid (),
      .i_hint_ready (1'b1),
      .o_hint_core  (),
      .o_hint_line  (),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (),
      .o_axi_awsize (),
      .o_axi_awburst(),
      .o_axi_awlock (),
      .o_axi_awcache(),
      .o_axi_awprot (),
      .o_axi_awqos  (),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (),
      .o_axi_wstrb  (),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_bid    (bid_r),
      .i_axi_bresp  (bresp_r),
      .i_axi_bvalid (bvalid_r),
      .o_axi_bready (bready),
      .o_axi_arid   (arid),
      .o_axi_araddr (),
      .o_axi_arlen  (),
      .o_axi_arsize (),
      .o_axi_arburst(),
      .o_axi_arlock (),
      .o_axi_arcache(),
      .o_axi_arprot (),
      .o_axi_arqos  (),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (rid_r),
      .i_axi_rdata  ('0),
      .i_axi_rresp  (rresp_r),
      .i_axi_rlast  (rlast_r),
      .i_axi_rvalid (rvalid_r),
      .o_axi_rready (rready),
      .i_apb_psel   (1'b0),
      .i_apb_penable(1'b0),
      .i_apb_pwrite (1'b0),
      .i_apb_paddr  ('0),
      .i_apb_pwdata ('0),
      .i_apb_pstrb  ('0),
      .i_apb_pprot  ('0),
      .o_apb_prdata (),
      .o_apb_pready (),
      .o_apb_pslverr(),
      .o_irq        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CHECKER
  awl_formal_check #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES),
      .RSP_BOUND (RSP_BOUND),
      .WB_BOUND  (WB_BOUND)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_commit     (u_dut.commit),
      .i_trk_free   (u_dut.trk_free),
      .i_wb_free    (u_dut.wb_free),
      .i_awvalid    (awvalid),
      .i_awready    (i_axi_awready),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_wvalid     (wvalid),
      .i_wready     (i_axi_wready),
      .i_wlast      (wlast),
      .i_bvalid     (bvalid_r),
      .i_bready     (bready),
      .i_bid        (bid_r),
      .i_watch_core (i_watch_core),
      .i_watch_stash(i_watch_stash),
      .i_creq_valid (i_creq_valid),
      .i_creq_ready (creq_ready),
      .i_creq_opcode(i_creq_opcode),
      .i_creq_src   (i_creq_src),
      .i_creq_tag   (i_creq_tag),
      .i_crsp_valid (crsp_valid),
      .i_crsp_ready (i_crsp_ready),
      .i_crsp_src   (crsp_src),
      .i_crsp_tag   (crsp_tag),
      .i_crsp_last  (crsp_last),
      .i_ccmp_valid (ccmp_valid),
      .i_ccmp_ready (i_ccmp_ready),
      .i_ccmp_src   (ccmp_src),
      .i_ccmp_tag   (ccmp_tag),
      .i_sreq_valid (i_sreq_valid),
      .i_sreq_ready (sreq_ready),
      .i_sreq_src   (i_sreq_src),
      .i_sreq_tag   (i_sreq_tag),
      .i_scmp_valid (scmp_valid),
      .i_scmp_ready (i_scmp_ready),
      .i_scmp_src   (scmp_src),
      .i_scmp_tag   (scmp_tag)
  );

  // SLICE ID
  logic [SLICE_ID_W-1:0] slice_id_r;

  always_ff @(posedge i_clk) begin
    slice_id_r <= i_slice_id;
  end

  always_comb begin
    if (started_r) assume (i_slice_id == slice_id_r);
  end

  // PROGRESS ENVIRONMENT
  // The progress proof runs the core port alone, with every ready high and OKAY responses, at
  // most MAX_OUT core requests outstanding, and watches only a request accepted by cycle
  // WATCH_BY, so that the depth covers its bound.
`ifdef AWL_FORMAL_PROGRESS
  logic [5:0] cycle_r;
  logic [2:0] outstanding_r;
  logic       answer_read;
  logic       answer_write;

  assign answer_read  = crsp_valid && i_crsp_ready && crsp_last;
  assign answer_write = ccmp_valid && i_ccmp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r       <= '0;
      outstanding_r <= '0;
    end else begin
      if (cycle_r != '1) cycle_r <= cycle_r + 1'b1;
      outstanding_r <= outstanding_r + 3'(i_creq_valid && creq_ready) - 3'(answer_read) -
          3'(answer_write);
    end
  end

  always_comb begin
    assume (!i_sreq_valid);
    assume (!i_watch_stash);
    if (32'(cycle_r) > WATCH_BY) assume (!i_watch_core);
    if (32'(outstanding_r) >= MAX_OUT) assume (!i_creq_valid);
    assume (i_crsp_ready && i_ccmp_ready && i_scmp_ready);
    assume (i_axi_awready && i_axi_wready && i_axi_arready);
    assume (i_r_resp == AXI_RESP_OKAY);
    assume (i_b_resp == AXI_RESP_OKAY);
    assume (32'(i_r_delay) == R_LAT);
    assume (32'(i_b_delay) == B_LAT);
    assume (i_creq_pid == '0);
    assume (i_creq_src == '0);
    assume (i_creq_tag[RTAG_W-1:1] == '0);
  end
`endif

  // REACH
  // Expected to fail: the watched read misses, takes a tracker and is answered from its fill.
`ifdef AWL_FORMAL_REACH
  logic watch_filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_filled_r <= 1'b0;
    end else if (u_check.watch_r && u_dut.commit.valid && !u_dut.commit.ret &&
                 u_dut.commit.trk_alloc && (u_dut.commit.op.src == u_check.watch_src_r) &&
                 (u_dut.commit.op.rtag == u_check.watch_tag_r) &&
                 (u_dut.commit.op.cls == CLS_RD)) begin
      watch_filled_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_reach_read_filled : assert (!(watch_filled_r && u_check.watch_r && u_check.watch_done));
    end
  end
`endif

  // REACH WITH MEETING READS
  // Expected to fail: a watched read merged into the tracker of the other read is answered.
`ifdef AWL_FORMAL_MEET_REACH
  logic watch_merged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_merged_r <= 1'b0;
    end else if (u_check.watch_r && u_dut.commit.valid && !u_dut.commit.ret &&
                 u_dut.commit.trk_merge && (u_dut.commit.op.src == u_check.watch_src_r) &&
                 (u_dut.commit.op.rtag == u_check.watch_tag_r)) begin
      watch_merged_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_reach_merge_answered : assert (!(watch_merged_r && u_check.watch_r && u_check.watch_done));
    end
  end
`endif

  // ADDRESSES
  // Lines are drawn from the low LINE_SPAN bits of the line address, so that requests meet on
  // lines and sets often. About one line in 32 maps to this slice.
  always_comb begin
    assume (i_creq_addr[ADDR_W-1:OFFSET_W+LINE_SPAN] == '0);
    assume (i_sreq_addr[ADDR_W-1:OFFSET_W+LINE_SPAN] == '0);
  end

  // CREDITS
  logic                core_take;
  logic                core_rd_class;
  logic                core_write;
  logic                stash_take;
  logic                stash_write;
  logic [CREDIT_W-1:0] rd_credit_r;
  logic [CREDIT_W-1:0] wb_credit_r;
  logic [CREDIT_W-1:0] st_credit_r;

  assign core_take = i_creq_valid && creq_ready;
  assign core_rd_class = i_creq_opcode inside {OPC_READ, OPC_RESERVED};
  assign core_write = core_take && !core_rd_class;
  assign stash_take = i_sreq_valid && sreq_ready;
  assign stash_write = stash_take && (i_sreq_opcode inside {OPC_WRITE_FULL, OPC_WRITE_PART});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credit_r <= '0;
      wb_credit_r <= '0;
      st_credit_r <= '0;
    end else begin
      rd_credit_r <= rd_credit_r + CREDIT_W'(crd_rd) - CREDIT_W'(core_take && core_rd_class);
      wb_credit_r <= wb_credit_r + CREDIT_W'(crd_wb) - CREDIT_W'(core_write);
      st_credit_r <= st_credit_r + CREDIT_W'(crd_st) - CREDIT_W'(stash_take);
    end
  end

  always_comb begin
    if (i_creq_valid) assume (core_rd_class ? (rd_credit_r != '0) : (wb_credit_r != '0));
    if (i_sreq_valid) assume (st_credit_r != '0);
  end

  // MEETING READS
  // At most REQUESTS core reads, all accepted by cycle ACCEPT_BY, to two lines of set 0 in slice
  // 0. The first read is presented as soon as the slice holds a read credit, and only the first is
  // watched, except by the reach task. The lines differ in bits 2 and 7, which fold into the same
  // bit of the slice hash.
`ifdef AWL_FORMAL_MEET
  localparam int SET_BITS = $clog2(SETS);

  logic [2:0] accepted_r;
  logic [LINE_W-1:0] meet_line;
  logic [1:0] read_tags_r;  // tags of reads not yet answered

  assign meet_line = i_creq_addr[ADDR_W-1:OFFSET_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r  <= '0;
      read_tags_r <= '0;
    end else begin
      if (core_take) begin
        accepted_r <= accepted_r + 1'b1;
      end
      if (answer_read) begin
        read_tags_r[crsp_tag[0]] <= 1'b0;
      end
      if (core_take) begin
        read_tags_r[i_creq_tag[0]] <= 1'b1;
      end
    end
  end

  // Read tags, times and lines
  always_comb begin
    assume (i_creq_opcode == OPC_READ);
    if (i_creq_valid) assume (!read_tags_r[i_creq_tag[0]]);
    if (32'(accepted_r) >= REQUESTS) assume (!i_creq_valid);
    if (32'(cycle_r) > ACCEPT_BY) assume (!i_creq_valid);
    if ((accepted_r == '0) && (rd_credit_r != '0)) assume (i_creq_valid);
`ifndef AWL_FORMAL_MEET_REACH
    if (accepted_r != '0) assume (!i_watch_core);
`endif
    assume (i_slice_id == '0);
    assume (meet_line[SET_BITS-1:0] == '0);
    assume (meet_line[SET_BITS] == meet_line[SET_BITS+SLICE_ID_W]);
    assume (meet_line[SET_BITS+SLICE_ID_W-1:SET_BITS+1] == '0);
    assume (meet_line[LINE_W-1:SET_BITS+SLICE_ID_W+1] == '0);
  end
`endif

  // WRITE DATA
  // Beats owed count two per accepted write, and beat 0 may go with its request.
  logic [ OWED_W-1:0] cwd_owed_r;
  logic [ OWED_W-1:0] swd_owed_r;
  logic [ OWED_W-1:0] cwd_owed;
  logic [ OWED_W-1:0] swd_owed;
  logic               cwd_beat_r;
  logic               swd_beat_r;
  logic               cwd_hold_r;
  logic               swd_hold_r;
  logic [STALL_W-1:0] cwd_wait_r;
  logic [STALL_W-1:0] swd_wait_r;

  assign cwd_owed = cwd_owed_r + (core_write ? OWED_W'(2) : '0);
  assign swd_owed = swd_owed_r + (stash_write ? OWED_W'(2) : '0);
  assign cwd_last = cwd_beat_r;
  assign swd_last = swd_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cwd_owed_r <= '0;
      swd_owed_r <= '0;
      cwd_beat_r <= 1'b0;
      swd_beat_r <= 1'b0;
      cwd_hold_r <= 1'b0;
      swd_hold_r <= 1'b0;
      cwd_wait_r <= '0;
      swd_wait_r <= '0;
    end else begin
      cwd_owed_r <= cwd_owed - OWED_W'(i_cwd_valid && cwd_ready);
      swd_owed_r <= swd_owed - OWED_W'(i_swd_valid && swd_ready);
      cwd_beat_r <= cwd_beat_r ^ (i_cwd_valid && cwd_ready);
      swd_beat_r <= swd_beat_r ^ (i_swd_valid && swd_ready);
      cwd_hold_r <= i_cwd_valid && !cwd_ready;
      swd_hold_r <= i_swd_valid && !swd_ready;
      cwd_wait_r <= ((cwd_owed != '0) && !i_cwd_valid) ? cwd_wait_r + 1'b1 : '0;
      swd_wait_r <= ((swd_owed != '0) && !i_swd_valid) ? swd_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (i_cwd_valid) assume (cwd_owed != '0);
    if (i_swd_valid) assume (swd_owed != '0);
    if (cwd_hold_r) assume (i_cwd_valid);
    if (swd_hold_r) assume (i_swd_valid);
    assume (32'(cwd_wait_r) < STALL);
    assume (32'(swd_wait_r) < STALL);
  end

  // WATCHED REQUEST
  // The tag of the watched request is not reused on its answer channel until it is answered.
  logic same_read;
  logic same_write;
  logic same_stash;

  assign same_read  = core_take && core_rd_class && (u_check.watch_kind_r == 2'd0);
  assign same_write = core_write && (u_check.watch_kind_r == 2'd1);
  assign same_stash = stash_take && (u_check.watch_kind_r == 2'd2);

  always_comb begin
    if (u_check.watch_r && (same_read || same_write)) begin
      assume ({i_creq_src, i_creq_tag} != {u_check.watch_src_r, u_check.watch_tag_r});
    end
    if (u_check.watch_r && same_stash) begin
      assume ({i_sreq_src, i_sreq_tag} != {u_check.watch_src_r, u_check.watch_tag_r});
    end
  end

  // READY STALLS
  logic [STALL_W-1:0] crsp_wait_r;
  logic [STALL_W-1:0] ccmp_wait_r;
  logic [STALL_W-1:0] scmp_wait_r;
  logic [STALL_W-1:0] aw_wait_r;
  logic [STALL_W-1:0] w_wait_r;
  logic [STALL_W-1:0] ar_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crsp_wait_r <= '0;
      ccmp_wait_r <= '0;
      scmp_wait_r <= '0;
      aw_wait_r   <= '0;
      w_wait_r    <= '0;
      ar_wait_r   <= '0;
    end else begin
      crsp_wait_r <= (crsp_valid && !i_crsp_ready) ? crsp_wait_r + 1'b1 : '0;
      ccmp_wait_r <= (ccmp_valid && !i_ccmp_ready) ? ccmp_wait_r + 1'b1 : '0;
      scmp_wait_r <= (scmp_valid && !i_scmp_ready) ? scmp_wait_r + 1'b1 : '0;
      aw_wait_r   <= (awvalid && !i_axi_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r    <= (wvalid && !i_axi_wready) ? w_wait_r + 1'b1 : '0;
      ar_wait_r   <= (arvalid && !i_axi_arready) ? ar_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (32'(crsp_wait_r) < STALL);
    assume (32'(ccmp_wait_r) < STALL);
    assume (32'(scmp_wait_r) < STALL);
    assume (32'(aw_wait_r) < STALL);
    assume (32'(w_wait_r) < STALL);
    assume (32'(ar_wait_r) < STALL);
  end

  // AXI READ MEMORY
  // One burst per ID at most, offered after a free delay of up to R_LAT cycles. Bursts of
  // different IDs may return in any order and interleave their beats.
  logic [IDS-1:0] r_pend_r;
  logic [IDS-1:0] r_second_r;
  logic [    2:0] r_delay_r      [IDS];
  logic [IDS-1:0] r_pend_after;
  logic [IDS-1:0] r_second_after;
  logic [IDS-1:0] r_due;
  logic           r_take;
  logic           r_load;
  logic           ar_take;

  assign ar_take = arvalid && i_axi_arready;
  assign r_take  = rvalid_r && rready;
  assign r_load  = !rvalid_r || rready;

  always_comb begin
    r_pend_after   = r_pend_r;
    r_second_after = r_second_r;
    if (r_take) begin
      if (rlast_r) begin
        r_pend_after[rid_r] = 1'b0;
      end else begin
        r_second_after[rid_r] = 1'b1;
      end
    end
    for (int id = 0; id < IDS; id++) begin
      r_due[id] = r_pend_after[id] && (r_delay_r[id] == '0) &&
          !(rvalid_r && !rready && (rid_r == AXI_ID_W'(id)));
    end
  end

  always_comb begin
    assume (32'(i_r_delay) <= R_LAT);
    if (r_load && (r_due != '0)) assume (r_due[i_r_pick]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_pend_r   <= '0;
      r_second_r <= '0;
      rvalid_r   <= 1'b0;
    end else begin
      r_pend_r   <= r_pend_after;
      r_second_r <= r_second_after;
      if (ar_take) begin
        r_pend_r[arid]   <= 1'b1;
        r_second_r[arid] <= 1'b0;
      end
      if (r_load) begin
        rvalid_r <= (r_due != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (ar_take && (arid == AXI_ID_W'(id))) begin
        r_delay_r[id] <= i_r_delay;
      end else if (r_delay_r[id] != '0) begin
        r_delay_r[id] <= r_delay_r[id] - 1'b1;
      end
    end
    if (r_load) begin
      rid_r   <= i_r_pick;
      rresp_r <= i_r_resp;
      rlast_r <= r_second_after[i_r_pick];
    end
  end

  // AXI WRITE MEMORY
  // B is offered up to B_LAT cycles after the last W beat of the burst.
  logic [     IDS-1:0] b_pend_r;
  logic [         2:0] b_delay_r[IDS];
  logic [     IDS-1:0] b_due;
  logic [AXI_ID_W-1:0] w_order_r[IDS];
  logic [AXI_ID_W-1:0] w_head_r;
  logic [AXI_ID_W-1:0] w_tail_r;
  logic                aw_take;
  logic                w_done;
  logic [AXI_ID_W-1:0] w_id;

  assign aw_take = awvalid && i_axi_awready;
  assign w_done  = wvalid && i_axi_wready && wlast;
  assign w_id    = w_order_r[w_head_r];

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      b_due[id] = b_pend_r[id] && (b_delay_r[id] == '0) && !(bvalid_r && (bid_r == AXI_ID_W'(id)));
    end
  end

  always_comb begin
    assume (32'(i_b_delay) <= B_LAT);
    if (b_due != '0) assume (b_due[i_b_pick]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_head_r <= '0;
      w_tail_r <= '0;
      b_pend_r <= '0;
      bvalid_r <= 1'b0;
    end else begin
      if (aw_take) begin
        w_tail_r <= w_tail_r + 1'b1;
      end
      if (w_done) begin
        w_head_r <= w_head_r + 1'b1;
        b_pend_r[w_id] <= 1'b1;
      end
      if (bvalid_r && bready) begin
        b_pend_r[bid_r] <= 1'b0;
      end
      if (!bvalid_r || bready) begin
        bvalid_r <= (b_due != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      w_order_r[w_tail_r] <= awid;
    end
    for (int id = 0; id < IDS; id++) begin
      if (w_done && (w_id == AXI_ID_W'(id))) begin
        b_delay_r[id] <= i_b_delay;
      end else if (b_delay_r[id] != '0) begin
        b_delay_r[id] <= b_delay_r[id] - 1'b1;
      end
    end
    if (!bvalid_r || bready) begin
      bid_r   <= i_b_pick;
      bresp_r <= i_b_resp;
    end
  end

  // ASSERTIONS
  // The environment relies on these slice rules: a credited request is accepted at once, one read
  // burst per ID, and one write burst per ID.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_env_creq_accepted : assert (!i_creq_valid || creq_ready);
      a_env_sreq_accepted : assert (!i_sreq_valid || sreq_ready);
      a_env_ar_id_free : assert (!ar_take || !r_pend_r[arid]);
      a_env_aw_id_free : assert (!aw_take || !b_pend_r[awid]);
    end
  end

endmodule
