// Two-register buffer that registers both the outgoing payload and the incoming ready.
module awl_axi_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             out_free;
  logic             push;

  // HANDSHAKE
  assign o_ready  = !skid_valid_r;
  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;
  assign out_free = !out_valid_r || i_ready;
  assign push     = i_valid && !skid_valid_r;

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= skid_valid_r || push;
      skid_valid_r <= 1'b0;
    end else if (push) begin
      skid_valid_r <= 1'b1;
    end
  end

  // PAYLOAD
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (push && !out_free) begin
      skid_data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (out_valid_r && !i_ready) |=> (out_valid_r && $stable(
        out_data_r
    ));
  endproperty
  assert property (p_out_stable)
  else $error("awl_axi_skid: output changed while stalled");

  property p_skid_only_when_stalled;
    @(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r;
  endproperty
  assert property (p_skid_only_when_stalled)
  else $error("awl_axi_skid: skid register full with an empty output");
`endif

endmodule
