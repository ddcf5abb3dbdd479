// Round-robin arbiter with a rotating priority pointer.
module awl_rr_arb #(
    parameter int N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_gnt,
    // With N = 1 the index range is [-1:0], kept so that callers can size
    // their nets by the same expression. The index is then tied to zero.
    /* verilator lint_off ASCRANGE */
    output logic [$clog2(N)-1:0] o_gnt_idx,
    /* verilator lint_on ASCRANGE */
    output logic                 o_valid
);

  // The pointer is kept as a thermometer mask of the requesters at or after
  // it, so that the grant needs no comparison against an index.
  logic [N-1:0] priority_mask_r;
  logic [N-1:0] priority_mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // FIRST REQUESTER
  always_comb begin
    masked_req = i_req & priority_mask_r;
    masked_gnt = masked_req & ~(masked_req - 1'b1);
    plain_gnt  = i_req & ~(i_req - 1'b1);
  end

  assign o_gnt   = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign o_valid = (i_req != '0);

  // GRANT INDEX
  if (N > 1) begin : g_index
    always_comb begin
      o_gnt_idx = '0;
      for (int i = 0; i < N; i++) begin
        if (o_gnt[i]) begin
          o_gnt_idx = o_gnt_idx | i[$clog2(N)-1:0];
        end
      end
    end
  end else begin : g_single
    assign o_gnt_idx = '0;
  end

  // POINTER
  assign priority_mask_nxt = ~(o_gnt | (o_gnt - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
    end else if (i_advance && o_valid) begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_grant_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_gnt
    );
  endproperty
  assert property (p_grant_one_hot)
  else $error("awl_rr_arb: grant not one-hot");

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0;
  endproperty
  assert property (p_grant_requested)
  else $error("awl_rr_arb: grant without request");

  property p_valid_grant;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_gnt != '0);
  endproperty
  assert property (p_valid_grant)
  else $error("awl_rr_arb: valid without grant");
`endif

endmodule
