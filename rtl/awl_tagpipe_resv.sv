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
  // The count is a tree of additions, because a chain of 64 increments is too deep for the
  // input delay of the free vector.
  function automatic logic [AVAIL_W-1:0] count_ones(input logic [MAX_TRACKERS-1:0] vector);
    logic [MAX_TRACKERS-1:0][AVAIL_W-1:0] sum;
    for (int i = 0; i < MAX_TRACKERS; i++) sum[i] = AVAIL_W'(vector[i]);
    for (int width = MAX_TRACKERS; width > 1; width = width >> 1) begin
      for (int i = 0; i < (width >> 1); i++) sum[i] = sum[2*i] + sum[2*i+1];
    end
    return sum[0];
  endfunction

  logic [AVAIL_W-1:0] trk_avail_r;  // free after the P4 take of the last cycle
  logic [AVAIL_W-1:0] wb_avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_avail_r <= '0;
      wb_avail_r  <= '0;
    end else begin
      trk_avail_r <= count_ones(MAX_TRACKERS'(i_trk_free)) - AVAIL_W'(i_p4_trk_take);
      wb_avail_r  <= count_ones(MAX_TRACKERS'(i_wb_free)) - AVAIL_W'(i_p4_wb_take);
    end
  end

  // RESERVATION CHECK
  // A holder needs more free members than there are older holders, any other operation more than
  // there are holders. The P4 operation counts once against both, by its take or, for a holder,
  // by an older holder that is still waiting. That count is taken off the registered free count,
  // so that the rank, which arrives late, goes straight into a compare.
  logic               trk_p4_count;
  logic               wb_p4_count;
  logic [AVAIL_W-1:0] trk_ahead;
  logic [AVAIL_W-1:0] wb_ahead;
  logic [AVAIL_W-1:0] trk_spare;  // free less the P4 count
  logic [AVAIL_W-1:0] wb_spare;

  assign trk_p4_count = i_p4_trk_take || (i_hold_trk && i_rank.trk_p4);
  assign wb_p4_count = i_p4_wb_take || (i_hold_wb && i_rank.wb_p4);
  assign trk_ahead = AVAIL_W'(i_hold_trk ? i_rank.trk : i_resv_trk_count);
  assign wb_ahead = AVAIL_W'(i_hold_wb ? i_rank.wb : i_resv_wb_count);
  assign trk_spare = trk_avail_r - AVAIL_W'(1);
  assign wb_spare = wb_avail_r - AVAIL_W'(1);

  assign o_trk_ok = trk_any && (trk_p4_count ? ((trk_avail_r != '0) && (trk_spare > trk_ahead)) :
      (trk_avail_r > trk_ahead));
  assign o_wb_ok = wb_any && (wb_p4_count ? ((wb_avail_r != '0) && (wb_spare > wb_ahead)) :
      (wb_avail_r > wb_ahead));

endmodule
