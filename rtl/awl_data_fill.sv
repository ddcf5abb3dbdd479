// Fill buffers, one per AXI read ID, with their readers and bank writes.
module awl_data_fill
  import awl_pkg::*;
  import awl_data_pkg::*;
#(
    parameter int WAYS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // R BEATS
    input  logic                 i_r_valid,
    input  logic [ AXI_ID_W-1:0] i_r_id,
    input  logic                 i_r_beat,
    input  logic [   BEAT_W-1:0] i_r_data,
    output logic [FILL_BUFS-1:0] o_busy,

    // FILL COMMANDS
    input  logic                      i_fill_valid,
    output logic                      o_fill_ready,
    input  fill_cmd_t                 i_fill,
    output logic                      o_closed_valid,
    output logic      [TRK_IDX_W-1:0] o_closed_trk,

    // BANK WRITES
    input  logic [ DATA_BANKS-1:0][BANK_Q_CNT_W-1:0] i_bank_count,
    input  logic [ DATA_BANKS-1:0]                   i_bank_pop,
    output logic [ DATA_BANKS-1:0]                   o_bank_wait,
    input  logic [ DATA_BANKS-1:0]                   i_bank_fill_ok,
    output logic                                     o_wr_valid,
    output logic [DATA_BANK_W-1:0]                   o_wr_bank,
    output logic [      ROW_W-1:0]                   o_wr_row,
    output logic [  LINE_BITS-1:0]                   o_wr_data,

    // READERS
    output logic                 o_rd_valid,
    output logic [LINE_BITS-1:0] o_rd_data,
    output logic [    SRC_W-1:0] o_rd_src,
    output logic [   RTAG_W-1:0] o_rd_rtag,
    output logic                 o_rd_err,
    input  logic                 i_rd_take
);

  localparam int WAY_BITS = $clog2(WAYS);
  localparam int BUF_W = $clog2(FILL_BUFS);
  localparam int READER_W = $clog2(MAX_READERS);

  // BUFFER STATE
  logic [FILL_BUFS-1:0] busy_r;
  logic [FILL_BUFS-1:0] half_r;  // beat 0 in, beat 1 awaited
  logic [FILL_BUFS-1:0] cmd_valid_r;
  logic [FILL_BUFS-1:0] err_r;
  logic [FILL_BUFS-1:0] wr_pend_r;
  reader_t [FILL_BUFS-1:0][MAX_READERS-1:0] reader_r;
  logic [FILL_BUFS-1:0][RDR_CNT_W-1:0] left_r;  // readers still to answer
  logic [FILL_BUFS-1:0][READER_W-1:0] next_r;  // next reader to answer
  logic [FILL_BUFS-1:0][DATA_BANK_W-1:0] bank_r;
  logic [FILL_BUFS-1:0][ROW_W-1:0] row_r;
  logic [FILL_BUFS-1:0][TRK_IDX_W-1:0] trk_r;
  logic [FILL_BUFS-1:0][BANK_Q_CNT_W-1:0] older_r;  // queued commands ahead of the write
  logic [FILL_BUFS-1:0] drained;

  // COMMAND ACCEPT
  logic accept;
  logic accept_close;
  logic [DATA_BANK_W-1:0] accept_bank;

  // BANK WRITE ARBITRATION
  logic [FILL_BUFS-1:0] ready_r;  // bank write due, nothing queued ahead
  logic [FILL_BUFS-1:0] ready_nxt;
  logic [DATA_BANKS-1:0] wait_r;
  logic [DATA_BANKS-1:0] wait_nxt;
  logic [FILL_BUFS-1:0] wr_cand;
  logic [FILL_BUFS-1:0] wr_gnt;
  logic [BUF_W-1:0] wr_idx;

  // READER PICK
  logic pick_valid_r;
  logic [BUF_W-1:0] pick_buf_r;
  logic [FILL_BUFS-1:0] rd_pend;
  logic [FILL_BUFS-1:0] rd_gnt;
  logic [BUF_W-1:0] rd_idx;
  logic rd_any;
  logic [FILL_BUFS-1:0] rd_take;

  // LINE COPIES
  logic [LINE_BITS-1:0] reader_line;
  logic pick_read;

  // CLOSE REPORT
  logic closed_valid_r;
  logic [TRK_IDX_W-1:0] closed_trk_r;

  // ACCEPT
  // A fill without a bank write reports its close when accepted, so it waits for a cycle in which
  // no bank write reports one.
  assign accept_close = i_fill.err || !i_fill.has_way;
  assign accept_bank = i_fill.set[DATA_BANK_W-1:0];
  assign o_fill_ready = i_rst_n && !cmd_valid_r[i_fill.buf_id] && !(accept_close && o_wr_valid);
  assign accept = i_fill_valid && o_fill_ready;

  // BANK WRITE
  // The ready and waiting flags are registered from the next buffer state, one cycle ahead.
  // Each bank holds its head on its waiting flag, and the age compare in front of it would
  // otherwise sit on the slot read path into awl_ingress.
  always_comb begin
    wait_nxt = '0;
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      if (accept && i_fill.buf_id == BUF_W'(buffer)) begin
        ready_nxt[buffer] = !accept_close &&
            (i_bank_count[accept_bank] == BANK_Q_CNT_W'(i_bank_pop[accept_bank]));
        if (ready_nxt[buffer]) begin
          wait_nxt[accept_bank] = 1'b1;
        end
      end else begin
        ready_nxt[buffer] = cmd_valid_r[buffer] && wr_pend_r[buffer] && !wr_gnt[buffer] &&
            ((older_r[buffer] == '0) ||
             (older_r[buffer] == BANK_Q_CNT_W'(1) && i_bank_pop[bank_r[buffer]]));
        if (ready_nxt[buffer]) begin
          wait_nxt[bank_r[buffer]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      wait_r  <= '0;
    end else begin
      ready_r <= ready_nxt;
      wait_r  <= wait_nxt;
    end
  end

  assign o_bank_wait = wait_r;

  always_comb begin
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      wr_cand[buffer] = ready_r[buffer] && i_bank_fill_ok[bank_r[buffer]];
    end
  end

  awl_rr_arb #(
      .N(FILL_BUFS)
  ) u_wr_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (wr_cand),
      .i_advance(1'b1),
      .o_gnt    (wr_gnt),
      .o_gnt_idx(wr_idx),
      .o_valid  (o_wr_valid)
  );

  assign o_wr_bank = bank_r[wr_idx];
  assign o_wr_row  = row_r[wr_idx];

  // LINE COPIES
  // Copy R serves the reader pick and copy B the bank writes, so each has its own read port and
  // copy R keeps the picked line on its output until the reader is taken. Each copy is one RAM per
  // beat, written by its beat's enable, because a per-bit write mask of the beat number would put
  // the R beat flop on a net of a thousand pins.
  assign pick_read = !pick_valid_r && rd_any;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    logic beat_wr;

    assign beat_wr = i_r_valid && (i_r_beat == 1'(beat));

    awl_ram_2p #(
        .DEPTH(FILL_BUFS),
        .WIDTH(BEAT_W),
        .ALWAYS_MACROS(1'b1)
    ) u_copy_reader (
        .i_clk    (i_clk),
        .i_rd_en  (pick_read),
        .i_rd_addr(rd_idx),
        .o_rd_data(reader_line[beat*BEAT_W+:BEAT_W]),
        .i_wr_en  (beat_wr),
        .i_wr_addr(i_r_id),
        .i_wr_data(i_r_data),
        .i_wr_mask('1)
    );

    awl_ram_2p #(
        .DEPTH(FILL_BUFS),
        .WIDTH(BEAT_W),
        .ALWAYS_MACROS(1'b1)
    ) u_copy_bank (
        .i_clk    (i_clk),
        .i_rd_en  (o_wr_valid),
        .i_rd_addr(wr_idx),
        .o_rd_data(o_wr_data[beat*BEAT_W+:BEAT_W]),
        .i_wr_en  (beat_wr),
        .i_wr_addr(i_r_id),
        .i_wr_data(i_r_data),
        .i_wr_mask('1)
    );
  end

  // READERS
  always_comb begin
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      rd_pend[buffer] = !pick_valid_r && cmd_valid_r[buffer] && (left_r[buffer] != '0);
    end
  end

  awl_rr_arb #(
      .N(FILL_BUFS)
  ) u_rd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_pend),
      .i_advance(1'b1),
      .o_gnt    (rd_gnt),
      .o_gnt_idx(rd_idx),
      .o_valid  (rd_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (pick_valid_r) begin
      pick_valid_r <= !i_rd_take;
    end else begin
      pick_valid_r <= rd_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!pick_valid_r) begin
      pick_buf_r <= rd_idx;
    end
  end

  always_comb begin
    rd_take = '0;
    rd_take[pick_buf_r] = pick_valid_r && i_rd_take;
  end

  assign o_rd_valid = pick_valid_r;
  assign o_rd_data  = err_r[pick_buf_r] ? '0 : reader_line;
  assign o_rd_src   = reader_r[pick_buf_r][next_r[pick_buf_r]].src;
  assign o_rd_rtag  = reader_r[pick_buf_r][next_r[pick_buf_r]].rtag;
  assign o_rd_err   = err_r[pick_buf_r];

  // BUFFER CONTROL
  always_comb begin
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      drained[buffer] = cmd_valid_r[buffer] &&
          (left_r[buffer] == RDR_CNT_W'(rd_take[buffer])) &&
          (!wr_pend_r[buffer] || wr_gnt[buffer]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      half_r <= '0;
      cmd_valid_r <= '0;
      wr_pend_r <= '0;
    end else begin
      for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
        if (wr_gnt[buffer]) begin
          wr_pend_r[buffer] <= 1'b0;
        end

        if (drained[buffer]) begin
          cmd_valid_r[buffer] <= 1'b0;
          busy_r[buffer] <= 1'b0;
        end

        if (i_r_valid && i_r_id == BUF_W'(buffer)) begin
          busy_r[buffer] <= 1'b1;
          half_r[buffer] <= !i_r_beat;
        end

        if (accept && i_fill.buf_id == BUF_W'(buffer)) begin
          cmd_valid_r[buffer] <= 1'b1;
          wr_pend_r[buffer]   <= !accept_close;
        end
      end
    end
  end

  // BUFFER FIELDS
  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      if (accept && i_fill.buf_id == BUF_W'(buffer)) begin
        reader_r[buffer] <= i_fill.reader;
        left_r[buffer] <= i_fill.readers;
        next_r[buffer] <= '0;
        err_r[buffer] <= i_fill.err;
        bank_r[buffer] <= accept_bank;
        row_r[buffer] <= row_of(i_fill.set, i_fill.way, WAY_BITS);
        trk_r[buffer] <= i_fill.trk;
        older_r[buffer] <= i_bank_count[accept_bank] - BANK_Q_CNT_W'(i_bank_pop[accept_bank]);
      end else begin
        if (rd_take[buffer]) begin
          left_r[buffer] <= left_r[buffer] - 1'b1;
          next_r[buffer] <= next_r[buffer] + 1'b1;
        end
        if (older_r[buffer] != '0 && i_bank_pop[bank_r[buffer]]) begin
          older_r[buffer] <= older_r[buffer] - 1'b1;
        end
      end
    end
  end

  assign o_busy = busy_r;

  // CLOSE REPORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_valid_r <= 1'b0;
    end else begin
      closed_valid_r <= o_wr_valid || (accept && accept_close);
    end
  end

  always_ff @(posedge i_clk) begin
    closed_trk_r <= o_wr_valid ? trk_r[wr_idx] : i_fill.trk;
  end

  assign o_closed_valid = closed_valid_r;
  assign o_closed_trk   = closed_trk_r;

  // UNUSED
  logic unused_fill;
  assign unused_fill = ^{i_fill.line, rd_gnt};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_first_beat_free;
    @(posedge i_clk) disable iff (!i_rst_n) (i_r_valid && !i_r_beat) |-> !busy_r[i_r_id];
  endproperty
  assert property (p_first_beat_free)
  else $error("awl_data_fill: first beat into a busy buffer");

  property p_second_beat_order;
    @(posedge i_clk) disable iff (!i_rst_n) (i_r_valid && i_r_beat) |-> half_r[i_r_id];
  endproperty
  assert property (p_second_beat_order)
  else $error("awl_data_fill: second beat without a first");

  property p_fill_after_data;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> ((busy_r[i_fill.buf_id] && !half_r[i_fill.buf_id]) ||
                (i_r_valid && i_r_beat && i_r_id == i_fill.buf_id));
  endproperty
  assert property (p_fill_after_data)
  else $error("awl_data_fill: fill command before its data");

  property p_readers_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_fill.readers != '0 && i_fill.readers <= RDR_CNT_W'(MAX_READERS));
  endproperty
  assert property (p_readers_in_range)
  else $error("awl_data_fill: fill with %0d readers", i_fill.readers);

  property p_no_data_while_draining;
    @(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> !cmd_valid_r[i_r_id];
  endproperty
  assert property (p_no_data_while_draining)
  else $error("awl_data_fill: R beat into a buffer that is still draining");

  // The fill command can come in the cycle of beat 1, and it gates every read of the buffer, so
  // no copy is read at the row that an R beat writes.
  property p_reader_copy_not_written;
    @(posedge i_clk) disable iff (!i_rst_n) (pick_read && i_r_valid) |-> (rd_idx != i_r_id);
  endproperty
  assert property (p_reader_copy_not_written)
  else $error("awl_data_fill: reader copy read at the row being written");

  property p_bank_copy_not_written;
    @(posedge i_clk) disable iff (!i_rst_n) (o_wr_valid && i_r_valid) |-> (wr_idx != i_r_id);
  endproperty
  assert property (p_bank_copy_not_written)
  else $error("awl_data_fill: bank copy read at the row being written");

  // The registered flags must equal the ones formed from the current buffer state.
  logic [ FILL_BUFS-1:0] ready_check;
  logic [DATA_BANKS-1:0] wait_check;

  always_comb begin
    wait_check = '0;
    for (int buffer = 0; buffer < FILL_BUFS; buffer++) begin
      ready_check[buffer] = cmd_valid_r[buffer] && wr_pend_r[buffer] && (older_r[buffer] == '0);
      if (ready_check[buffer]) begin
        wait_check[bank_r[buffer]] = 1'b1;
      end
    end
  end

  property p_ready_registered;
    @(posedge i_clk) disable iff (!i_rst_n) (ready_r == ready_check) && (wait_r == wait_check);
  endproperty
  assert property (p_ready_registered)
  else $error("awl_data_fill: registered write flags differ from the buffer state");

  property p_pick_after_accept;
    @(posedge i_clk) disable iff (!i_rst_n) pick_read |-> cmd_valid_r[rd_idx];
  endproperty
  assert property (p_pick_after_accept)
  else $error("awl_data_fill: reader picked before its fill command was registered");

  property p_command_holds_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) (cmd_valid_r & ~busy_r) == '0;
  endproperty
  assert property (p_command_holds_buffer)
  else $error("awl_data_fill: fill command on a buffer that is not busy");
`endif

endmodule
