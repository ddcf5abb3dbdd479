// Two-level round-robin pick over up to 64 requesters, in groups of eight.
module awl_mshr_pick #(
    parameter int N = 64
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic                 o_valid,
    output logic [$clog2(N)-1:0] o_idx
);

  localparam int GROUP = 8;
  localparam int GROUP_W = 3;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int PADDED = GROUPS * GROUP;
  localparam int PADDED_W = $clog2(PADDED);

  logic [  PADDED-1:0]              req_padded;
  logic [  GROUPS-1:0]              group_req;
  logic [  GROUPS-1:0]              group_gnt;
  logic [  GROUPS-1:0][GROUP_W-1:0] member_idx;
  logic [  GROUPS-1:0][  GROUP-1:0] member_gnt;
  logic [  GROUPS-1:0]              member_valid;
  logic [PADDED_W-1:0]              idx_padded;

  assign req_padded = PADDED'(i_req);

  // MEMBERS
  // A group's pointer moves only when that group wins, so every requester is reached within
  // GROUPS * GROUP picks.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_req[g] = |req_padded[g*GROUP+:GROUP];

    awl_rr_arb #(
        .N(GROUP)
    ) u_member_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (req_padded[g*GROUP+:GROUP]),
        .i_advance(i_advance && group_gnt[g]),
        .o_gnt    (member_gnt[g]),
        .o_gnt_idx(member_idx[g]),
        .o_valid  (member_valid[g])
    );
  end

  // GROUPS
  if (GROUPS > 1) begin : g_groups
    localparam int GROUP_SEL_W = $clog2(GROUPS);
    logic [GROUP_SEL_W-1:0] group_idx;
    logic                   group_valid;

    awl_rr_arb #(
        .N(GROUPS)
    ) u_group_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (group_req),
        .i_advance(i_advance),
        .o_gnt    (group_gnt),
        .o_gnt_idx(group_idx),
        .o_valid  (group_valid)
    );

    assign idx_padded = PADDED_W'({group_idx, member_idx[group_idx]});
    assign o_valid    = group_valid;
  end else begin : g_one_group
    assign group_gnt  = 1'b1;
    assign idx_padded = member_idx[0];
    assign o_valid    = group_req[0];
  end

  assign o_idx = idx_padded[$clog2(N)-1:0];

  // UNUSED
  logic unused_pick;
  assign unused_pick = ^{member_gnt, member_valid, idx_padded};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_pick_requested;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_req[o_idx];
  endproperty
  assert property (p_pick_requested)
  else $error("awl_mshr_pick: picked %0d without a request", o_idx);

  property p_valid_matches;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == (i_req != '0);
  endproperty
  assert property (p_valid_matches)
  else $error("awl_mshr_pick: valid disagrees with the requests");

  property p_idx_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (32'(idx_padded) < N);
  endproperty
  assert property (p_idx_in_range)
  else $error("awl_mshr_pick: picked padding requester %0d", idx_padded);
`endif

endmodule
