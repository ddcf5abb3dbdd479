// P3 choice of a free tracker and write-back entry, and the reservation check on each pool.
module awl_tagpipe_resv
  import awl_pkg::*;
#(
    parameter int TRACKERS   = 64,
    parameter int WB_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // POOLS AND THE COMMIT IN P4
    input logic [          TRACKERS-1:0] i_trk_free,
    input logic [        WB_ENTRIES-1:0] i_wb_free,
    input logic                          i_p4_trk_take,
    input logic [  $clog2(TRACKERS)-1:0] i_p4_trk,
    input logic                          i_p4_wb_take,
    input logic [$clog2(WB_ENTRIES)-1:0] i_p4_wb,

    // RESERVATIONS
    input logic       [RESV_CNT_W-1:0] i_resv_trk_count,
    input logic       [RESV_CNT_W-1:0] i_resv_wb_count,
    input logic                        i_hold_trk,
    input logic                        i_hold_wb,
    input resv_rank_t                  i_rank,

    // CHOICE
    output logic                          o_trk_ok,
    output logic [  $clog2(TRACKERS)-1:0] o_trk_new,
    output logic                          o_wb_ok,
    output logic [$clog2(WB_ENTRIES)-1:0] o_wb_new
);

  localparam int TRK_CNT_W = $clog2(TRACKERS + 1);
  localparam int WB_CNT_W = $clog2(WB_ENTRIES + 1);
  localparam int AVAIL_W = RESV_CNT_W + 2;

  // LOWEST FREE MEMBER
  logic [  TRACKERS-1:0] trk_pool;
  logic [WB_ENTRIES-1:0] wb_pool;
  logic                  trk_any;
  logic                  wb_any;

  always_comb begin
    trk_pool = i_trk_free;
    wb_pool  = i_wb_free;
    if (i_p4_trk_take) begin
      trk_pool[i_p4_trk] = 1'b0;
    end
    if (i_p4_wb_take) begin
      wb_pool[i_p4_wb] = 1'b0;
    end
  end

  // The two-or-more flags are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  awl_tagpipe_first #(
      .N(TRACKERS)
  ) u_trk_first (
      .i_vector(trk_pool),
      .o_any   (trk_any),
      .o_two   (),
      .o_index (o_trk_new)
  );

  awl_tagpipe_first #(
      .N(WB_ENTRIES)
  ) u_wb_first (
      .i_vector(wb_pool),
      .o_any   (wb_any),
      .o_two   (),
      .o_index (o_wb_new)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FREE COUNTS, ONE CYCLE EARLY
  // The counts are registered to keep the population count out of P3. The frees of the last cycle
  // are missed, which only delays an operation, and the entry that such a free wakes replays.
  function automatic logic [AVAIL_W-1:0] count_trk(input logic [TRACKERS-1:0] vector);
    logic [TRK_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < TRACKERS; i++) count += TRK_CNT_W'(vector[i]);
    return AVAIL_W'(count);
  endfunction

  function automatic logic [AVAIL_W-1:0] count_wb(input logic [WB_ENTRIES-1:0] vector);
    logic [WB_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < WB_ENTRIES; i++) count += WB_CNT_W'(vector[i]);
    return AVAIL_W'(count);
  endfunction

  logic [AVAIL_W-1:0] trk_avail_r;  // free after the P4 take of the last cycle
  logic [AVAIL_W-1:0] wb_avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_avail_r <= '0;
      wb_avail_r  <= '0;
    end else begin
      trk_avail_r <= count_trk(i_trk_free) - AVAIL_W'(i_p4_trk_take);
      wb_avail_r  <= count_wb(i_wb_free) - AVAIL_W'(i_p4_wb_take);
    end
  end

  // RESERVATION CHECK
  // A holder needs more free members than there are older holders, any other operation more than
  // there are holders. The P4 operation counts once against both, by its take or, for a holder,
  // by an older holder that is still waiting.
  logic               trk_p4_count;
  logic               wb_p4_count;
  logic [AVAIL_W-1:0] trk_need;
  logic [AVAIL_W-1:0] wb_need;

  assign trk_p4_count = i_p4_trk_take || (i_hold_trk && i_rank.trk_p4);
  assign wb_p4_count = i_p4_wb_take || (i_hold_wb && i_rank.wb_p4);
  assign trk_need = AVAIL_W'(i_hold_trk ? i_rank.trk : i_resv_trk_count) + AVAIL_W'(trk_p4_count);
  assign wb_need = AVAIL_W'(i_hold_wb ? i_rank.wb : i_resv_wb_count) + AVAIL_W'(wb_p4_count);

  assign o_trk_ok = trk_any && (trk_avail_r > trk_need);
  assign o_wb_ok = wb_any && (wb_avail_r > wb_need);

endmodule
