// Formal environment of the unit harnesses: reset, issue history and rules, and the checker.
module awl_formal_env
  import awl_pkg::*;
#(
    parameter int SETS       = 4,
    parameter int WAYS       = 4,
    parameter int TRACKERS   = 4,
    parameter int WB_ENTRIES = 4,
    parameter int HISTORY    = 4   // issues kept, from P1 on
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE PORT AND THE TAG PIPELINE STATE THAT ITS RULES READ
    // The rules read only the line, class, opcode and way of an operation.
    input logic                     i_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t                 i_issue_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_init_done,
    input logic     [TAG_BANKS-1:0] i_tag_bank_stall,

    // ISSUE HISTORY, NEWEST FIRST
    output logic [HISTORY-1:0]                o_history_valid,
    output logic [HISTORY-1:0]                o_history_mt,
    output logic [HISTORY-1:0][   LINE_W-1:0] o_history_line,
    output logic [HISTORY-1:0][SET_IDX_W-1:0] o_history_set,

    // CHECKED STATE AND AXI WRITE CHANNELS
    input commit_t                  i_commit,
    input logic    [  TRACKERS-1:0] i_trk_free,
    input logic    [WB_ENTRIES-1:0] i_wb_free,
    input logic                     i_awvalid,
    input logic                     i_awready,
    input logic    [  AXI_ID_W-1:0] i_awid,
    input logic    [    ADDR_W-1:0] i_awaddr,
    input logic                     i_wvalid,
    input logic                     i_wready,
    input logic                     i_wlast,
    input logic                     i_bvalid,
    input logic                     i_bready,
    input logic    [  AXI_ID_W-1:0] i_bid
);

  localparam int SET_W = $clog2(SETS);
  localparam int STAGES = 4;  // P1 to P4, as the issue rule of the ingress counts them

  // RESET
  // One reset cycle, then none. The harnesses are read by the formal tools only.
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // ISSUE HISTORY
  logic                 issue_mt;
  logic [SET_IDX_W-1:0] issue_set;

  assign issue_mt  = (i_issue_op.cls == CLS_MT);
  assign issue_set = SET_IDX_W'(i_issue_op.line[SET_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_history_valid <= '0;
      o_history_mt    <= '0;
    end else begin
      o_history_valid <= {o_history_valid[HISTORY-2:0], i_issue_valid};
      o_history_mt    <= {o_history_mt[HISTORY-2:0], issue_mt};
    end
  end

  always_ff @(posedge i_clk) begin
    o_history_line <= {o_history_line[HISTORY-2:0], i_issue_op.line};
    o_history_set  <= {o_history_set[HISTORY-2:0], issue_set};
  end

  // ISSUE RULES OF THE INGRESS
  // The same rules are asserted by awl_ingress (p_issue_bank_open, p_one_op_per_line) and
  // awl_tagpipe (p_issue_after_init, p_way_in_range, p_issue_op_legal).
  logic [STAGES-1:0] line_clash;

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      line_clash[s] = o_history_valid[s] && !o_history_mt[s] &&
          (o_history_line[s] == i_issue_op.line);
    end
  end

  always_comb begin
    if (i_issue_valid) begin
      assume (i_init_done);
      assume (!i_tag_bank_stall[tag_bank_of(issue_set, SET_W)]);
      assume (issue_mt || (line_clash == '0));
      assume (issue_mt == (i_issue_op.op inside {OP_CLEAN, OP_INVALIDATE}));
      assume ((i_issue_op.cls == CLS_IN) == (i_issue_op.op == OP_FILL_ERR));
      assume (i_issue_op.op inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_CLEAN,
                                    OP_INVALIDATE, OP_FILL_ERR});
      if (i_issue_op.op inside {OP_CLEAN, OP_INVALIDATE, OP_FILL_ERR}) begin
        assume (32'(i_issue_op.way) < WAYS);
      end
    end
  end

  // CHECKER
  // The core and stash ports are not modelled by the unit harnesses.
  awl_formal_check #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TRACKERS  (TRACKERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_commit     (i_commit),
      .i_trk_free   (i_trk_free),
      .i_wb_free    (i_wb_free),
      .i_awvalid    (i_awvalid),
      .i_awready    (i_awready),
      .i_awid       (i_awid),
      .i_awaddr     (i_awaddr),
      .i_wvalid     (i_wvalid),
      .i_wready     (i_wready),
      .i_wlast      (i_wlast),
      .i_bvalid     (i_bvalid),
      .i_bready     (i_bready),
      .i_bid        (i_bid),
      .i_watch_core (1'b0),
      .i_watch_stash(1'b0),
      .i_creq_valid (1'b0),
      .i_creq_ready (1'b0),
      .i_creq_opcode('0),
      .i_creq_src   ('0),
      .i_creq_tag   ('0),
      .i_crsp_valid (1'b0),
      .i_crsp_ready (1'b0),
      .i_crsp_src   ('0),
      .i_crsp_tag   ('0),
      .i_crsp_last  (1'b0),
      .i_ccmp_valid (1'b0),
      .i_ccmp_ready (1'b0),
      .i_ccmp_src   ('0),
      .i_ccmp_tag   ('0),
      .i_sreq_valid (1'b0),
      .i_sreq_ready (1'b0),
      .i_sreq_src   ('0),
      .i_sreq_tag   ('0),
      .i_scmp_valid (1'b0),
      .i_scmp_ready (1'b0),
      .i_scmp_src   ('0),
      .i_scmp_tag   ('0)
  );

endmodule
