// Request ports: decode, misroute check, entry allocation and the same-line predecessor.
module awl_ingress_accept
  import awl_pkg::*;
  import awl_ingress_pkg::*;
#(
    parameter int ENTRIES = 40,
    parameter int REQUESTS = 32,
    parameter int BASE_WB = 16,
    parameter int BASE_ST = 24,
    parameter int BASE_MT = 32,
    parameter int BASE_IN = 36,
    parameter logic [ENTRIES-1:0] MASK_RD = '0,
    parameter logic [ENTRIES-1:0] MASK_WB = '0,
    parameter logic [ENTRIES-1:0] MASK_ST = '0,
    parameter logic [ENTRIES-1:0] MASK_MT = '0,
    parameter logic [ENTRIES-1:0] MASK_IN = '0
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_run,
    input logic        [SLICE_ID_W-1:0] i_slice_id,
    input logic                         i_misroute_en,
    input stash_mode_e                  i_stash_mode,

    // CORE REQUEST
    input  logic              i_creq_valid,
    output logic              o_creq_ready,
    input  logic [ADDR_W-1:0] i_creq_addr,
    input  logic [       1:0] i_creq_opcode,
    input  logic [ PID_W-1:0] i_creq_pid,
    input  logic [ SRC_W-1:0] i_creq_src,
    input  logic [RTAG_W-1:0] i_creq_tag,

    // STASH REQUEST
    input  logic              i_sreq_valid,
    output logic              o_sreq_ready,
    input  logic [ADDR_W-1:0] i_sreq_addr,
    input  logic [       1:0] i_sreq_opcode,
    input  logic [ PID_W-1:0] i_sreq_pid,
    input  logic [ SRC_W-1:0] i_sreq_src,
    input  logic [RTAG_W-1:0] i_sreq_tag,
    input  logic              i_sreq_hint,
    input  logic [CORE_W-1:0] i_sreq_core,

    // MAINTENANCE AND INTERNAL OPERATIONS
    input  logic     i_mt_valid,
    output logic     o_mt_ready,
    input  pipe_op_t i_mt_op,
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  pipe_op_t i_in_op,

    // ENTRIES
    input logic [ ENTRIES-1:0]             i_free,
    input logic [ ENTRIES-1:0]             i_open,
    input logic [ ENTRIES-1:0]             i_tail,
    input logic [REQUESTS-1:0]             i_port_same,
    input logic [IN_DEPTH-1:0][LINE_W-1:0] i_in_entry_line,

    // ACCEPT
    output logic     [        ENTRIES-1:0] o_acc_core,
    output logic     [        ENTRIES-1:0] o_acc_stash,
    output logic     [        ENTRIES-1:0] o_acc_mt,
    output logic     [        ENTRIES-1:0] o_acc_in,
    output logic     [        ENTRIES-1:0] o_tail_taken,
    output logic                           o_core_err,
    output logic                           o_core_misroute,
    output logic     [         LINE_W-1:0] o_core_line,
    output logic                           o_core_pred_valid,
    output logic     [$clog2(ENTRIES)-1:0] o_core_pred,
    output logic     [         SLOT_W-1:0] o_core_slot,
    output logic                           o_core_push,
    output pipe_op_t                       o_core_op,
    output logic                           o_stash_legal,
    output logic                           o_stash_err,
    output logic                           o_stash_misroute,
    output logic     [         LINE_W-1:0] o_stash_line,
    output logic                           o_stash_pred_valid,
    output logic     [$clog2(ENTRIES)-1:0] o_stash_pred,
    output logic     [         SLOT_W-1:0] o_stash_slot,
    output logic                           o_stash_push,
    output pipe_op_t                       o_stash_op,
    output logic                           o_in_pred_valid,
    output logic     [$clog2(ENTRIES)-1:0] o_in_pred
);

  localparam int ENTRY_W = $clog2(ENTRIES);

  // CORE PORT
  logic                   core_fire;
  logic                   core_write;
  logic                   core_misroute;
  logic                   core_err;
  logic     [ LINE_W-1:0] core_line;
  logic     [ENTRIES-1:0] core_class;
  logic     [ENTRIES-1:0] rd_first;
  logic     [ENTRIES-1:0] wb_first;
  logic     [ENTRIES-1:0] core_alloc;
  logic     [ENTRIES-1:0] core_same;
  logic     [ENTRIES-1:0] core_pred_cand;
  logic                   core_pred_valid;
  logic     [ENTRY_W-1:0] core_pred;
  pipe_op_t               core_op;

  assign o_creq_ready = i_run;
  assign core_fire = i_creq_valid && i_run;
  assign core_line = i_creq_addr[ADDR_W-1:OFFSET_W];
  assign core_write = (i_creq_opcode == OPC_WRITE_FULL) || (i_creq_opcode == OPC_WRITE_PART);
  assign core_misroute = i_misroute_en && (slice_of(core_line) != i_slice_id);
  assign core_err = core_misroute || (i_creq_opcode == OPC_RESERVED);
  assign core_class = core_write ? MASK_WB : MASK_RD;

  // The lowest free entry of each class is found from entry state alone, and the opcode only
  // chooses between the two, so that the opcode decode stays off the priority chain.
  assign rd_first = entry_vector#(ENTRIES)::lowest(i_free & MASK_RD);
  assign wb_first = entry_vector#(ENTRIES)::lowest(i_free & MASK_WB);
  assign core_alloc = core_write ? wb_first : rd_first;
  assign o_acc_core = core_fire ? core_alloc : '0;
  assign core_pred_cand = i_open & i_tail & core_same & core_class;
  assign core_pred_valid = (core_pred_cand != '0) && !core_err;
  assign core_pred = entry_vector#(ENTRIES)::index_of(core_pred_cand);

  always_comb begin
    core_op = '0;
    unique case (i_creq_opcode)
      OPC_WRITE_FULL: core_op.op = OP_WRITE_FULL;
      OPC_WRITE_PART: core_op.op = OP_WRITE_PART;
      default:        core_op.op = OP_READ;
    endcase
    core_op.line = core_line;
    core_op.pid  = i_creq_pid;
    core_op.src  = i_creq_src;
    core_op.rtag = i_creq_tag;
  end

  // STASH PORT
  logic                   stash_fire;
  logic                   stash_legal;
  logic                   stash_misroute;
  logic                   stash_err;
  logic                   stash_hint_mode;
  logic     [ LINE_W-1:0] stash_line;
  logic     [ENTRIES-1:0] stash_alloc;
  logic     [ENTRIES-1:0] stash_same;
  logic     [ENTRIES-1:0] stash_pred_cand;
  logic                   stash_pred_valid;
  logic     [ENTRY_W-1:0] stash_pred;
  pipe_op_t               stash_op;

  assign o_sreq_ready = i_run;
  assign stash_fire = i_sreq_valid && i_run;
  assign stash_line = i_sreq_addr[ADDR_W-1:OFFSET_W];
  assign stash_legal = (i_sreq_opcode == OPC_WRITE_FULL) || (i_sreq_opcode == OPC_WRITE_PART);
  assign stash_misroute = i_misroute_en && (slice_of(stash_line) != i_slice_id);
  assign stash_err = stash_misroute || !stash_legal;
  assign stash_alloc = entry_vector#(ENTRIES)::lowest(i_free & MASK_ST);
  assign o_acc_stash = stash_fire ? stash_alloc : '0;
  assign stash_pred_cand = i_open & i_tail & stash_same & MASK_ST;
  assign stash_pred_valid = (stash_pred_cand != '0) && !stash_err;
  assign stash_pred = entry_vector#(ENTRIES)::index_of(stash_pred_cand);

  // The reserved mode value 3 behaves as LLC plus hint.
  assign stash_hint_mode = (i_stash_mode != STASH_OFF) && (i_stash_mode != STASH_LLC);

  always_comb begin
    stash_op = '0;
    stash_op.op = (i_sreq_opcode == OPC_WRITE_FULL) ? OP_WRITE_FULL : OP_WRITE_PART;
    stash_op.line = stash_line;
    stash_op.pid = i_sreq_pid;
    stash_op.src = i_sreq_src;
    stash_op.rtag = i_sreq_tag;
    stash_op.stash = (i_stash_mode != STASH_OFF);
    stash_op.hint = stash_hint_mode && i_sreq_hint;
    stash_op.core = i_sreq_core;
  end

  // MAINTENANCE AND INTERNAL PORTS
  logic [ENTRIES-1:0] mt_alloc;
  logic [ENTRIES-1:0] in_alloc;
  logic [ENTRIES-1:0] in_same;
  logic [ENTRIES-1:0] in_pred_cand;
  logic               in_pred_valid;
  logic [ENTRY_W-1:0] in_pred;

  assign mt_alloc = entry_vector#(ENTRIES)::lowest(i_free & MASK_MT);
  assign o_mt_ready = i_run && (mt_alloc != '0);
  assign o_acc_mt = (i_mt_valid && o_mt_ready) ? mt_alloc : '0;

  assign in_alloc = entry_vector#(ENTRIES)::lowest(i_free & MASK_IN);
  assign o_in_ready = i_run && (in_alloc != '0);
  assign o_acc_in = (i_in_valid && o_in_ready) ? in_alloc : '0;
  assign in_pred_cand = i_open & i_tail & in_same & MASK_IN;
  assign in_pred_valid = (in_pred_cand != '0);
  assign in_pred = entry_vector#(ENTRIES)::index_of(in_pred_cand);

  assign o_tail_taken = ((core_fire && core_pred_valid) ? core_pred_cand : '0) |
                      ((stash_fire && stash_pred_valid) ? stash_pred_cand : '0) |
                      ((i_in_valid && o_in_ready) ? in_pred_cand : '0);

  for (genvar j = 0; j < ENTRIES; j++) begin : g_same
    if (j < BASE_ST) begin : g_core
      assign core_same[j]  = i_port_same[j];
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = 1'b0;
    end else if (j < BASE_MT) begin : g_stash
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = i_port_same[j];
      assign in_same[j]    = 1'b0;
    end else if (j < BASE_IN) begin : g_maint
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = 1'b0;
    end else begin : g_internal
      assign core_same[j]  = 1'b0;
      assign stash_same[j] = 1'b0;
      assign in_same[j]    = (i_in_entry_line[j-BASE_IN] == i_in_op.line);
    end
  end


  // OUTPUTS
  assign o_core_err = core_err;
  assign o_core_misroute = core_misroute;
  assign o_core_line = core_line;
  assign o_core_pred_valid = core_pred_valid;
  assign o_core_pred = core_pred;
  assign o_core_slot = SLOT_W'(int'(entry_vector#(ENTRIES)::index_of(wb_first)) - BASE_WB);
  assign o_core_push = core_fire && core_write;
  assign o_core_op = core_op;
  assign o_stash_legal = stash_legal;
  assign o_stash_err = stash_err;
  assign o_stash_misroute = stash_misroute;
  assign o_stash_line = stash_line;
  assign o_stash_pred_valid = stash_pred_valid;
  assign o_stash_pred = stash_pred;
  assign o_stash_slot = SLOT_W'(int'(entry_vector#(ENTRIES)::index_of(stash_alloc)) - BASE_ST);
  assign o_stash_push = stash_fire && stash_legal;
  assign o_stash_op = stash_op;
  assign o_in_pred_valid = in_pred_valid;
  assign o_in_pred = in_pred;

  // UNUSED INPUTS
  // The byte offset of a request address has no use here.
  logic unused_offsets;
  assign unused_offsets = ^{i_creq_addr[OFFSET_W-1:0], i_sreq_addr[OFFSET_W-1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_core_has_entry;
    @(posedge i_clk) disable iff (!i_rst_n) core_fire |-> (core_alloc != '0);
  endproperty
  assert property (p_core_has_entry)
  else $error("awl_ingress_accept: core request without a free header entry");

  property p_stash_has_entry;
    @(posedge i_clk) disable iff (!i_rst_n) stash_fire |-> (stash_alloc != '0);
  endproperty
  assert property (p_stash_has_entry)
  else $error("awl_ingress_accept: stash request without a free header entry");

  property p_mt_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mt_valid && !o_mt_ready) |=> (i_mt_valid && $stable(
        i_mt_op
    ));
  endproperty
  assert property (p_mt_held)
  else $error("awl_ingress_accept: maintenance op withdrawn before it was taken");

  property p_in_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
        i_in_op
    ));
  endproperty
  assert property (p_in_held)
  else $error("awl_ingress_accept: internal op withdrawn before it was taken");

`endif

endmodule
