// Line and set match between request entries, and the hold behind older returned entries.
module awl_ingress_order
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int BASE_ST = 24,  // first stash entry, core entries below
    parameter int ENTRIES = 32  // RD, WB and ST entries
) (
    input logic i_clk,
    input logic i_rst_n,

    // ACCEPT
    input  logic [ENTRIES-1:0]             i_accept,
    input  logic [ LINE_W-1:0]             i_core_line,
    input  logic [ LINE_W-1:0]             i_stash_line,
    input  logic [ENTRIES-1:0][LINE_W-1:0] i_entry_line,
    output logic [ENTRIES-1:0]             o_port_same,   // line equal to that of its own port

    // WAITING ENTRIES
    input  logic [ENTRIES-1:0][ENTRIES-1:0] i_older,      // [i][j] set when j is older than i
    input  logic [ENTRIES-1:0]              i_line_wait,
    input  logic [ENTRIES-1:0]              i_set_wait,
    input  logic [ENTRIES-1:0]              i_may_alloc,
    output logic [ENTRIES-1:0]              o_held
);

  localparam int SET_W = $clog2(SETS);

  // PORT COMPARES
  logic [ENTRIES-1:0] core_same;
  logic [ENTRIES-1:0] stash_same;
  logic [ENTRIES-1:0] core_set_same;
  logic [ENTRIES-1:0] stash_set_same;
  logic               cross_same;
  logic               cross_set_same;

  for (genvar k = 0; k < ENTRIES; k++) begin : g_compare
    assign core_set_same[k] = (i_core_line[SET_W-1:0] == i_entry_line[k][SET_W-1:0]);
    assign stash_set_same[k] = (i_stash_line[SET_W-1:0] == i_entry_line[k][SET_W-1:0]);
    assign core_same[k] = core_set_same[k] &&
        (i_core_line[LINE_W-1:SET_W] == i_entry_line[k][LINE_W-1:SET_W]);
    assign stash_same[k] = stash_set_same[k] &&
        (i_stash_line[LINE_W-1:SET_W] == i_entry_line[k][LINE_W-1:SET_W]);
  end

  for (genvar k = 0; k < ENTRIES; k++) begin : g_port
    assign o_port_same[k] = (k < BASE_ST) ? core_same[k] : stash_same[k];
  end

  assign cross_set_same = (i_core_line[SET_W-1:0] == i_stash_line[SET_W-1:0]);
  assign cross_same = cross_set_same &&
      (i_core_line[LINE_W-1:SET_W] == i_stash_line[LINE_W-1:SET_W]);

  // PAIR MATCH MATRICES
  // Lines do not change between accept and free, so one bit per pair is written when either
  // entry is accepted and holds until the next accept of either.
  logic [ENTRIES-1:0][ENTRIES-1:0] line_same;
  logic [ENTRIES-1:0][ENTRIES-1:0] set_same;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_pair_row
    assign line_same[i][i] = 1'b0;
    assign set_same[i][i]  = 1'b0;
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair_col
      localparam bit I_CORE = (i < BASE_ST);
      localparam bit J_CORE = (j < BASE_ST);

      logic line_r;
      logic set_r;
      logic line_nxt;
      logic set_nxt;

      // Both entries can only be accepted together from different ports.
      always_comb begin
        if (i_accept[i] && i_accept[j]) begin
          line_nxt = cross_same;
          set_nxt  = cross_set_same;
        end else if (i_accept[j]) begin
          line_nxt = J_CORE ? core_same[i] : stash_same[i];
          set_nxt  = J_CORE ? core_set_same[i] : stash_set_same[i];
        end else begin
          line_nxt = I_CORE ? core_same[j] : stash_same[j];
          set_nxt  = I_CORE ? core_set_same[j] : stash_set_same[j];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          line_r <= 1'b0;
          set_r  <= 1'b0;
        end else if (i_accept[i] || i_accept[j]) begin
          line_r <= line_nxt;
          set_r  <= set_nxt;
        end
      end

      assign line_same[i][j] = line_r;
      assign line_same[j][i] = line_r;
      assign set_same[i][j]  = set_r;
      assign set_same[j][i]  = set_r;
    end
  end

  // HOLD
  // An entry waits behind an older entry returned for its line, and an entry that may allocate
  // waits behind an older entry returned for a full set of its own set.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_hold
    logic line_block;
    logic set_block;

    assign line_block = ((i_older[i] & line_same[i] & i_line_wait) != '0);
    assign set_block  = ((i_older[i] & set_same[i] & i_set_wait) != '0);
    assign o_held[i]  = line_block || (i_may_alloc[i] && set_block);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_core_accept;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_accept[BASE_ST-1:0]
    );
  endproperty
  assert property (p_one_core_accept)
  else $error("awl_ingress_order: two core entries accepted in one cycle");

  property p_one_stash_accept;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_accept[ENTRIES-1:BASE_ST]
    );
  endproperty
  assert property (p_one_stash_accept)
  else $error("awl_ingress_order: two stash entries accepted in one cycle");
`endif

endmodule
