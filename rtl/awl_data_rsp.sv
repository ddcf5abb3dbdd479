// Response scheduler: one line at a time onto the response port, two beats back to back.
module awl_data_rsp
  import awl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BANK RESULTS
    input  logic [DATA_BANKS-1:0]                i_bank_valid,
    input  logic [DATA_BANKS-1:0][LINE_BITS-1:0] i_bank_data,
    input  logic [DATA_BANKS-1:0][    SRC_W-1:0] i_bank_src,
    input  logic [DATA_BANKS-1:0][   RTAG_W-1:0] i_bank_rtag,
    input  logic [DATA_BANKS-1:0]                i_bank_poison,
    output logic [DATA_BANKS-1:0]                o_bank_take,

    // FILL READERS
    input  logic                 i_fill_valid,
    input  logic [LINE_BITS-1:0] i_fill_data,
    input  logic [    SRC_W-1:0] i_fill_src,
    input  logic [   RTAG_W-1:0] i_fill_rtag,
    input  logic                 i_fill_err,
    output logic                 o_fill_take,

    // FORWARDS
    input  logic                 i_fwd_valid,
    input  logic [LINE_BITS-1:0] i_fwd_data,
    input  logic [    SRC_W-1:0] i_fwd_src,
    input  logic [   RTAG_W-1:0] i_fwd_rtag,
    input  logic                 i_fwd_poison,
    output logic                 o_fwd_take,

    // ERROR RESPONSES
    input  logic              i_err_valid,
    input  logic [ SRC_W-1:0] i_err_src,
    input  logic [RTAG_W-1:0] i_err_rtag,
    output logic              o_err_take,

    // RESPONSE PORT
    output logic              o_rsp_valid,
    input  logic              i_rsp_ready,
    output logic [BEAT_W-1:0] o_rsp_data,
    output logic [ SRC_W-1:0] o_rsp_src,
    output logic [RTAG_W-1:0] o_rsp_tag,
    output logic [       1:0] o_rsp_status,
    output logic              o_rsp_last
);

  localparam int SOURCES = DATA_BANKS + 3;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int SRC_FILL = DATA_BANKS;
  localparam int SRC_FWD = DATA_BANKS + 1;
  localparam int SRC_ERR = DATA_BANKS + 2;

  logic [SOURCES-1:0] req;
  logic [SOURCES-1:0] gnt;
  logic [SOURCE_W-1:0] gnt_idx;
  logic gnt_valid;
  logic take;
  logic load;

  logic [LINE_BITS-1:0] next_data;
  logic [SRC_W-1:0] next_src;
  logic [RTAG_W-1:0] next_rtag;
  status_e next_status;

  // OUTPUT LINE
  logic line_valid_r;
  logic beat_r;
  logic [LINE_BITS-1:0] line_data_r;
  logic [SRC_W-1:0] line_src_r;
  logic [RTAG_W-1:0] line_rtag_r;
  status_e line_status_r;

  // ARBITRATION
  // A new line is taken when the port is empty or its second beat leaves, so that back-to-back
  // lines keep the port busy every cycle.
  assign req  = {i_err_valid, i_fwd_valid, i_fill_valid, i_bank_valid};
  assign take = i_rst_n && (!line_valid_r || (i_rsp_ready && beat_r));
  assign load = take && gnt_valid;

  awl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_advance(take),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_valid  (gnt_valid)
  );

  assign o_bank_take = take ? gnt[DATA_BANKS-1:0] : '0;
  assign o_fill_take = take && gnt[SRC_FILL];
  assign o_fwd_take  = take && gnt[SRC_FWD];
  assign o_err_take  = take && gnt[SRC_ERR];

  // SOURCE SELECT
  always_comb begin
    next_data = '0;
    next_src = '0;
    next_rtag = '0;
    next_status = STATUS_OK;

    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      if (gnt[bank]) begin
        next_data = next_data | i_bank_data[bank];
        next_src  = next_src | i_bank_src[bank];
        next_rtag = next_rtag | i_bank_rtag[bank];
        if (i_bank_poison[bank]) begin
          next_status = STATUS_POISON;
        end
      end
    end

    if (gnt[SRC_FILL]) begin
      next_data = next_data | i_fill_data;
      next_src  = next_src | i_fill_src;
      next_rtag = next_rtag | i_fill_rtag;
      if (i_fill_err) begin
        next_status = STATUS_ERR;
      end
    end

    if (gnt[SRC_FWD]) begin
      next_data = next_data | i_fwd_data;
      next_src  = next_src | i_fwd_src;
      next_rtag = next_rtag | i_fwd_rtag;
      if (i_fwd_poison) begin
        next_status = STATUS_POISON;
      end
    end

    if (gnt[SRC_ERR]) begin
      next_src = next_src | i_err_src;
      next_rtag = next_rtag | i_err_rtag;
      next_status = STATUS_ERR;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      beat_r <= 1'b0;
    end else if (take) begin
      line_valid_r <= gnt_valid;
      beat_r <= 1'b0;
    end else if (i_rsp_ready) begin
      beat_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      line_data_r <= next_data;
      line_src_r <= next_src;
      line_rtag_r <= next_rtag;
      line_status_r <= next_status;
    end
  end

  assign o_rsp_valid = line_valid_r;
  assign o_rsp_data = beat_r ? line_data_r[BEAT_W+:BEAT_W] : line_data_r[0+:BEAT_W];
  assign o_rsp_src = line_src_r;
  assign o_rsp_tag = line_rtag_r;
  assign o_rsp_status = line_status_r;
  assign o_rsp_last = beat_r;

  // UNUSED
  logic unused_rsp;
  assign unused_rsp = ^gnt_idx;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_hold_while_stalled;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && $stable(
        o_rsp_data
    ) && $stable(
        o_rsp_src
    ) && $stable(
        o_rsp_tag
    ) && $stable(
        o_rsp_status
    ) && $stable(
        o_rsp_last
    ));
  endproperty
  assert property (p_hold_while_stalled)
  else $error("awl_data_rsp: response changed while stalled");

  property p_beats_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_rsp_valid && i_rsp_ready && !o_rsp_last) |=> (o_rsp_valid && o_rsp_last && $stable(
        o_rsp_src
    ) && $stable(
        o_rsp_tag
    ) && $stable(
        o_rsp_status
    ));
  endproperty
  assert property (p_beats_contiguous)
  else $error("awl_data_rsp: beat 1 does not follow beat 0");

  property p_one_take;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_err_take, o_fwd_take, o_fill_take, o_bank_take}
    );
  endproperty
  assert property (p_one_take)
  else $error("awl_data_rsp: two sources taken in one cycle");

  property p_err_data_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_rsp_valid && (o_rsp_status == STATUS_ERR)) |-> (o_rsp_data == '0);
  endproperty
  assert property (p_err_data_zero)
  else $error("awl_data_rsp: ERR response with data");

  property p_status_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> (o_rsp_status inside {STATUS_OK, STATUS_ERR, STATUS_POISON});
  endproperty
  assert property (p_status_legal)
  else $error("awl_data_rsp: response status %0d", o_rsp_status);
`endif

endmodule
