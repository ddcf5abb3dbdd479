// Error responses of RD entries, completions of WB and ST entries, and the misroute log.
module awl_ingress_answer
  import awl_pkg::*;
  import awl_ingress_pkg::*;
#(
    parameter int ENTRIES = 40,
    parameter logic [ENTRIES-1:0] MASK_RD = '0,
    parameter logic [ENTRIES-1:0] MASK_WB = '0,
    parameter logic [ENTRIES-1:0] MASK_ST = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input  logic [ENTRIES-1:0]             i_ans_owed,
    input  logic [ENTRIES-1:0]             i_log_owed,
    input  logic [ENTRIES-1:0][ SRC_W-1:0] i_src,
    input  logic [ENTRIES-1:0][RTAG_W-1:0] i_rtag,
    input  logic [ENTRIES-1:0][LINE_W-1:0] i_line,
    input  logic [ENTRIES-1:0][       1:0] i_status,
    output logic [ENTRIES-1:0]             o_ans_load,
    output logic [ENTRIES-1:0]             o_ans_ack,
    output logic [ENTRIES-1:0]             o_log_load,

    // ERROR RESPONSES AND COMPLETIONS
    output logic              o_err_rsp_valid,
    input  logic              i_err_rsp_ready,
    output logic [ SRC_W-1:0] o_err_rsp_src,
    output logic [RTAG_W-1:0] o_err_rsp_tag,
    output logic              o_ccmp_valid,
    input  logic              i_ccmp_ready,
    output logic [ SRC_W-1:0] o_ccmp_src,
    output logic [RTAG_W-1:0] o_ccmp_tag,
    output logic [       1:0] o_ccmp_status,
    output logic              o_scmp_valid,
    input  logic              i_scmp_ready,
    output logic [ SRC_W-1:0] o_scmp_src,
    output logic [RTAG_W-1:0] o_scmp_tag,
    output logic [       1:0] o_scmp_status,

    // MISROUTE LOG
    output logic              o_misroute,
    output logic [LINE_W-1:0] o_misroute_line
);

  localparam int ENTRY_W = $clog2(ENTRIES);

  // ANSWER REGISTERS
  localparam int ANSWERS = 3;

  logic [ANSWERS-1:0]              ans_valid_r;
  logic [ANSWERS-1:0][ENTRY_W-1:0] ans_idx_r;
  logic [ANSWERS-1:0]              ans_ready;
  logic [ANSWERS-1:0][ENTRIES-1:0] ans_next;
  logic [ANSWERS-1:0]              ans_reload;

  assign ans_ready   = {i_scmp_ready, i_ccmp_ready, i_err_rsp_ready};
  assign ans_next[0] = entry_vector#(ENTRIES)::lowest(i_ans_owed & MASK_RD);
  assign ans_next[1] = entry_vector#(ENTRIES)::lowest(i_ans_owed & MASK_WB);
  assign ans_next[2] = entry_vector#(ENTRIES)::lowest(i_ans_owed & MASK_ST);

  always_comb begin
    o_ans_load = '0;
    o_ans_ack  = '0;
    for (int a = 0; a < ANSWERS; a++) begin
      ans_reload[a] = !ans_valid_r[a] || ans_ready[a];
      if (ans_reload[a]) o_ans_load |= ans_next[a];
      if (ans_valid_r[a] && ans_ready[a]) o_ans_ack |= ENTRIES'(1) << ans_idx_r[a];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r <= '0;
      ans_idx_r   <= '0;
    end else begin
      for (int a = 0; a < ANSWERS; a++) begin
        if (ans_reload[a]) begin
          ans_valid_r[a] <= (ans_next[a] != '0);
          ans_idx_r[a]   <= entry_vector#(ENTRIES)::index_of(ans_next[a]);
        end
      end
    end
  end

  assign o_err_rsp_valid = ans_valid_r[0];
  assign o_err_rsp_src   = i_src[ans_idx_r[0]];
  assign o_err_rsp_tag   = i_rtag[ans_idx_r[0]];
  assign o_ccmp_valid    = ans_valid_r[1];
  assign o_ccmp_src      = i_src[ans_idx_r[1]];
  assign o_ccmp_tag      = i_rtag[ans_idx_r[1]];
  assign o_ccmp_status   = i_status[ans_idx_r[1]];
  assign o_scmp_valid    = ans_valid_r[2];
  assign o_scmp_src      = i_src[ans_idx_r[2]];
  assign o_scmp_tag      = i_rtag[ans_idx_r[2]];
  assign o_scmp_status   = i_status[ans_idx_r[2]];

  // MISROUTE LOG
  logic              misroute_r;
  logic [LINE_W-1:0] misroute_line_r;
  logic [LINE_W-1:0] log_line;

  assign o_log_load = entry_vector#(ENTRIES)::lowest(i_log_owed);

  always_comb begin
    log_line = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (o_log_load[i]) log_line |= i_line[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misroute_r <= 1'b0;
    end else begin
      misroute_r <= (o_log_load != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    misroute_line_r <= log_line;
  end

  assign o_misroute = misroute_r;
  assign o_misroute_line = misroute_line_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_err_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_err_rsp_valid && !i_err_rsp_ready) |=>
        (o_err_rsp_valid && $stable(
        o_err_rsp_src
    ) && $stable(
        o_err_rsp_tag
    ));
  endproperty
  assert property (p_err_rsp_stable)
  else $error("awl_ingress_answer: error response changed before it was taken");

  property p_ccmp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_ccmp_valid && !i_ccmp_ready) |=>
        (o_ccmp_valid && $stable(
        {o_ccmp_src, o_ccmp_tag, o_ccmp_status}
    ));
  endproperty
  assert property (p_ccmp_stable)
  else $error("awl_ingress_answer: core completion changed before it was taken");

  property p_scmp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_scmp_valid && !i_scmp_ready) |=>
        (o_scmp_valid && $stable(
        {o_scmp_src, o_scmp_tag, o_scmp_status}
    ));
  endproperty
  assert property (p_scmp_stable)
  else $error("awl_ingress_answer: stash completion changed before it was taken");

`endif

endmodule
