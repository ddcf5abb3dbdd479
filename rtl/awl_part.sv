// Partition table, occupancy counters and the registered quota flags.
module awl_part
  import awl_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic        [PID_W-1:0] i_pid,
    output part_entry_t             o_entry,
    output logic        [PARTS-1:0] o_over_max,
    output logic        [PARTS-1:0] o_above_min,
    output logic        [PARTS-1:0] o_at_max,
    // Each unit reads only its own fields of the shared commit record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t                 i_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_tbl_wr,
    input  logic        [PID_W-1:0] i_tbl_wr_idx,
    input  part_entry_t             i_tbl_wr_entry,
    input  logic        [PID_W-1:0] i_rd_idx,
    output part_entry_t             o_rd_entry,
    output logic        [OCC_W-1:0] o_rd_occ
);

  localparam int LINES = SETS * WAYS;

  typedef struct packed {
    logic over_max;
    logic at_max;
    logic above_min;
  } flags_t;

  part_entry_t [PARTS-1:0]            table_r;
  logic        [PARTS-1:0][OCC_W-1:0] occ_r;
  logic        [PARTS-1:0][OCC_W-1:0] occ_nxt;
  flags_t      [PARTS-1:0]            flags_r;
  flags_t      [PARTS-1:0]            flags_nxt;

  logic                               live;
  logic                               inc_en;
  logic                               dec_en;
  logic                               same_pid;
  logic        [PID_W-1:0]            inc_pid;
  logic        [PID_W-1:0]            dec_pid;
  logic        [OCC_W-1:0]            inc_value;
  logic        [OCC_W-1:0]            dec_value;

  // TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r <= {PARTS{PART_ENTRY_RESET}};
    end else if (i_tbl_wr) begin
      table_r[i_tbl_wr_idx] <= i_tbl_wr_entry;
    end
  end

  assign o_entry    = table_r[i_pid];
  assign o_rd_entry = table_r[i_rd_idx];
  assign o_rd_occ   = occ_r[i_rd_idx];

  // OCCUPANCY
  // One shared incrementer and decrementer serve all counters, since a commit moves at most
  // one line in and one line out. A gain and a loss in the same partition cancel.
  assign live       = i_commit.valid && (!i_commit.ret || i_commit.par_repair);
  assign inc_pid    = i_commit.op.pid;
  assign dec_pid    = i_commit.occ_dec_pid;
  assign same_pid   = (inc_pid == dec_pid);
  assign inc_en     = live && i_commit.occ_inc && !(i_commit.occ_dec && same_pid);
  assign dec_en     = live && i_commit.occ_dec && !(i_commit.occ_inc && same_pid);
  assign inc_value  = occ_r[inc_pid] + 1'b1;
  assign dec_value  = occ_r[dec_pid] - 1'b1;

  // A decrement of an empty counter is dropped rather than wrapped, because a counter left near
  // 65535 would mark its partition over quota until the next reset. The assertion below flags it.
  always_comb begin
    occ_nxt = occ_r;
    if (inc_en) begin
      occ_nxt[inc_pid] = inc_value;
    end
    if (dec_en && (occ_r[dec_pid] != '0)) begin
      occ_nxt[dec_pid] = dec_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_nxt;
    end
  end

  // FLAGS
  for (genvar p = 0; p < PARTS; p++) begin : g_compare
    assign flags_nxt[p].over_max  = (occ_r[p] > table_r[p].max_lines);
    assign flags_nxt[p].at_max    = (occ_r[p] >= table_r[p].max_lines);
    assign flags_nxt[p].above_min = (occ_r[p] > table_r[p].min_lines);
  end

  // Reset flags match the reset entry and an empty counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= flags_nxt;
    end
  end

  for (genvar p = 0; p < PARTS; p++) begin : g_flags
    assign o_over_max[p]  = flags_r[p].over_max;
    assign o_at_max[p]    = flags_r[p].at_max;
    assign o_above_min[p] = flags_r[p].above_min;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int unsigned occ_total(input logic [PARTS-1:0][OCC_W-1:0] occ);
    int unsigned sum = 0;
    for (int p = 0; p < PARTS; p++) sum += 32'(occ[p]);
    return sum;
  endfunction

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) dec_en |-> (occ_r[dec_pid] != '0);
  endproperty
  assert property (p_no_underflow)
  else $error("awl_part: occupancy of partition %0d below zero", dec_pid);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) inc_en |-> (32'(occ_r[inc_pid]) < LINES);
  endproperty
  assert property (p_no_overflow)
  else $error("awl_part: occupancy of partition %0d above the slice size", inc_pid);

  property p_total_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) occ_total(
        occ_r
    ) <= LINES;
  endproperty
  assert property (p_total_bounded)
  else $error("awl_part: total occupancy above the slice size");
`endif

endmodule
