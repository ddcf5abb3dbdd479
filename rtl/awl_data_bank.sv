// One data bank: command queue, SRAM, read pipeline and read-modify-write merge.
module awl_data_bank
  import awl_pkg::*;
  import awl_data_pkg::*;
#(
    parameter int SETS = 2048,
    parameter int WAYS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMAND QUEUE
    input  logic                         i_push_first,
    input  bank_cmd_t                    i_cmd_first,
    input  logic                         i_push_second,
    input  bank_cmd_t                    i_cmd_second,
    output logic      [BANK_Q_CNT_W-1:0] o_free,
    output logic      [BANK_Q_CNT_W-1:0] o_count,
    output logic                         o_pop,
    output bank_cmd_t                    o_head,

    // ISSUE
    input  logic                  i_fill_wait,
    output logic                  o_fill_ok,
    input  logic                  i_fill_gnt,
    input  logic [     ROW_W-1:0] i_fill_row,
    input  logic [ LINE_BITS-1:0] i_fill_data,
    output logic                  o_slot_req,
    input  logic                  i_slot_gnt,
    input  logic [ LINE_BITS-1:0] i_slot_data,
    input  logic [LINE_BYTES-1:0] i_slot_be,
    output logic                  o_store_req,
    input  logic                  i_store_gnt,
    output logic                  o_fwd_req,
    input  logic                  i_fwd_gnt,

    // ERROR INJECTION
    output logic       o_wr_now,
    input  logic [1:0] i_inj_flip,

    // READ RESULTS
    output logic                 o_rsp_valid,
    output logic [LINE_BITS-1:0] o_rsp_data,
    output logic [    SRC_W-1:0] o_rsp_src,
    output logic [   RTAG_W-1:0] o_rsp_rtag,
    output logic                 o_rsp_poison,
    input  logic                 i_rsp_pop,
    output logic                 o_store_next,
    output logic                 o_store_valid,
    output logic [ WB_IDX_W-1:0] o_store_wb,
    output logic [LINE_BITS-1:0] o_store_data,
    output logic                 o_store_poison,

    // ECC EVENTS
    output logic              o_ecc_corr,
    output logic              o_ecc_uncorr,
    output logic [LINE_W-1:0] o_ecc_line
);

  localparam int WAY_BITS = $clog2(WAYS);
  localparam int RAM_DEPTH = (SETS / DATA_BANKS) << WAY_BITS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int Q_PTR_W = $clog2(BANK_Q_DEPTH);
  localparam int READ_STAGES = 3;  // access, macro register, output register
  localparam int LAST_STAGE = READ_STAGES - 1;
  localparam int RSP_W = 1 + SRC_W + RTAG_W + LINE_BITS;
  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam logic [BANK_Q_CNT_W-1:0] Q_DEPTH = BANK_Q_CNT_W'(BANK_Q_DEPTH);

  // COMMAND QUEUE
  bank_cmd_t [BANK_Q_DEPTH-1:0] queue_r;
  logic [Q_PTR_W-1:0] wr_ptr_r;
  logic [Q_PTR_W-1:0] wr_ptr_nxt;
  logic [Q_PTR_W-1:0] rd_ptr_r;
  logic [Q_PTR_W-1:0] rd_ptr_nxt;
  logic [BANK_Q_CNT_W-1:0] count_r;
  logic [BANK_Q_CNT_W-1:0] count_nxt;
  logic [BANK_Q_CNT_W-1:0] free_r;
  logic [BANK_Q_CNT_W-1:0] free_nxt;
  logic [BANK_Q_CNT_W-1:0] pushes;
  logic [Q_PTR_W-1:0] second_ptr;
  logic [Q_PTR_W-1:0] after_ptr;
  bank_cmd_t head;
  bank_cmd_t head_stay;
  bank_cmd_t head_after;
  logic head_valid;

  // BANK STATE
  logic gap_r;  // SRAM accessed in the cycle after this one
  logic merge_hold_r;  // read-modify-write owns the bank
  logic prefer_fill_r;
  logic idle;
  logic grant_ok;  // idle, or in the gap of an access with no merge pending
  logic head_write;
  logic head_ready;
  logic head_turn;
  logic issue_rsp;
  logic issue_head;
  logic issue_read;
  logic merge_now;

  // BUFFER WRITE LOAD
  // A write that takes its line from a buffer is granted one cycle before its SRAM request is
  // loaded, because the buffer RAM answers in the next cycle.
  logic load_r;
  logic load_nxt;
  logic load_fill_r;
  logic load_fill_nxt;
  bank_cmd_t load_cmd_r;
  bank_cmd_t load_cmd_nxt;
  logic [1:0] load_flip_r;  // injection taken at the grant
  logic load_read;
  bank_cmd_t stage_in;

  // SRAM PORT
  logic ram_en_r;
  logic ram_en_nxt;
  logic ram_we_r;
  logic ram_we_nxt;
  logic [RAM_ADDR_W-1:0] ram_addr_r;
  logic [RAM_ADDR_W-1:0] ram_addr_nxt;
  logic [LINE_BITS-1:0] ram_data_r;
  logic [LINE_BITS-1:0] ram_data_nxt;
  logic [LINE_BYTES-1:0] ram_be_r;  // partial write byte enables, parked until the merge
  logic [LINE_BYTES-1:0] ram_be_nxt;
  logic [WORDS-1:0] ram_poison_r;
  logic [WORDS-1:0] ram_poison_nxt;
  logic [1:0] ram_flip_r;
  logic [1:0] ram_flip_nxt;
  logic [CHECK_BITS-1:0] ram_check;
  logic [CHECK_BITS-1:0] poison_mask;
  logic [ROW_BITS-1:0] ram_wdata;
  logic [ROW_BITS-1:0] ram_rdata;

  // READ PIPELINE
  logic [READ_STAGES-1:0] stage_valid_r;
  bank_cmd_t [READ_STAGES-1:0] stage_cmd_r;
  logic [RSP_CNT_W-1:0] rsp_used_r;  // results queued or in the read pipeline
  logic [RSP_CNT_W-1:0] rsp_count;
  logic rsp_room;
  logic rsp_full;
  logic rsp_empty;
  logic rsp_push;
  logic [RSP_W-1:0] rsp_push_data;
  logic [RSP_W-1:0] rsp_head;
  logic [LINE_BITS-1:0] dec_data;
  logic [WORDS-1:0] dec_single;
  logic [WORDS-1:0] dec_double;
  bank_cmd_t last_cmd;
  logic last_valid;

  // MERGE
  logic [LINE_BITS-1:0] merge_data;
  logic [LINE_BYTES-1:0] merge_be;
  logic [LINE_BITS-1:0] merged_data;
  logic [WORDS-1:0] merged_poison;

  // ECC EVENTS
  logic ecc_corr_r;
  logic ecc_uncorr_r;
  logic [LINE_W-1:0] ecc_line_r;

  // QUEUE POINTERS
  assign head_valid = (count_r != '0);
  assign pushes = BANK_Q_CNT_W'(i_push_first) + BANK_Q_CNT_W'(i_push_second);
  assign second_ptr = i_push_first ? wr_ptr_r + 1'b1 : wr_ptr_r;
  assign after_ptr = rd_ptr_r + 1'b1;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r + Q_PTR_W'(pushes);
    rd_ptr_nxt = rd_ptr_r + Q_PTR_W'(o_pop);
    count_nxt  = count_r + pushes - BANK_Q_CNT_W'(o_pop);
    free_nxt   = free_r - pushes + BANK_Q_CNT_W'(o_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      free_r   <= Q_DEPTH;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      free_r   <= free_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_first) begin
      queue_r[wr_ptr_r] <= i_cmd_first;
    end
    if (i_push_second) begin
      queue_r[second_ptr] <= i_cmd_second;
    end
  end

  // HEAD REGISTER
  // The head is kept in flops, so the issue logic does not start behind the read pointer mux.
  // Both possible next heads are formed ahead of the pop, with a push bypass for an entry that
  // is written in this cycle.
  always_comb begin
    head_stay = queue_r[rd_ptr_r];
    if (i_push_second && second_ptr == rd_ptr_r) begin
      head_stay = i_cmd_second;
    end
    if (i_push_first && wr_ptr_r == rd_ptr_r) begin
      head_stay = i_cmd_first;
    end

    head_after = queue_r[after_ptr];
    if (i_push_second && second_ptr == after_ptr) begin
      head_after = i_cmd_second;
    end
    if (i_push_first && wr_ptr_r == after_ptr) begin
      head_after = i_cmd_first;
    end
  end

  always_ff @(posedge i_clk) begin
    head <= o_pop ? head_after : head_stay;
  end

  assign o_free  = free_r;
  assign o_count = count_r;
  assign o_head  = head;

  // ISSUE CHOICE
  // A fill write and the queue head take turns when both are ready. Forwards leave the queue
  // without touching the SRAM. The head waits on its fill turn whenever a fill for this bank is
  // waiting, even if the fill arbiter grants another bank, so the head never waits on that
  // arbiter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_used_r <= '0;
    end else begin
      rsp_used_r <= rsp_used_r + RSP_CNT_W'(issue_rsp) - RSP_CNT_W'(i_rsp_pop);
    end
  end

  // Reads issue only when the bank is idle. Buffer writes are also granted in the gap cycle of an
  // access, so that their load falls two cycles after it.
  assign rsp_room = rsp_used_r < RSP_CNT_W'(RSP_DEPTH);
  assign idle = !gap_r && !merge_hold_r && !load_r;
  assign grant_ok = !merge_hold_r && !load_r;
  assign head_write = head_valid && (head.kind == CMD_WR_FULL || head.kind == CMD_WR_PART);
  assign head_ready = head_write ||
      (idle && head_valid && (head.kind == CMD_RD_WB || (head.kind == CMD_RD_RSP && rsp_room)));
  assign o_fill_ok = grant_ok && (prefer_fill_r || !head_ready);
  assign head_turn = !(prefer_fill_r && i_fill_wait);

  assign o_slot_req = grant_ok && head_write && head_turn;
  assign o_store_req = idle && head_valid && (head.kind == CMD_RD_WB) && head_turn;
  assign o_fwd_req = head_valid && (head.kind == CMD_FWD);
  assign issue_rsp = idle && head_valid && (head.kind == CMD_RD_RSP) && rsp_room && head_turn;
  assign issue_head = issue_rsp || (o_slot_req && i_slot_gnt) || (o_store_req && i_store_gnt);
  assign o_pop = issue_head || (o_fwd_req && i_fwd_gnt);

  // LOAD REGISTER
  always_comb begin
    load_nxt = 1'b0;
    load_fill_nxt = 1'b0;
    load_cmd_nxt = head;
    if (i_fill_gnt) begin
      load_nxt = 1'b1;
      load_fill_nxt = 1'b1;
      load_cmd_nxt.row = i_fill_row;
    end else if (o_slot_req && i_slot_gnt) begin
      load_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
      load_fill_r <= 1'b0;
    end else begin
      load_r <= load_nxt;
      load_fill_r <= load_fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    load_cmd_r  <= load_cmd_nxt;
    load_flip_r <= i_inj_flip;
  end

  assign load_read = load_r && !load_fill_r && (load_cmd_r.kind == CMD_WR_PART);
  assign issue_read = issue_rsp || (o_store_req && i_store_gnt) || load_read;

  // A buffer write reports itself to the injection logic at its grant, one cycle before its SRAM
  // request is loaded, and the flip waits in the load register until then.
  assign last_valid = stage_valid_r[LAST_STAGE];
  assign last_cmd = stage_cmd_r[LAST_STAGE];
  assign merge_now = last_valid && (last_cmd.kind == CMD_WR_PART);
  assign o_wr_now   = merge_now || i_fill_gnt ||
      (o_slot_req && i_slot_gnt && head.kind == CMD_WR_FULL);

  // SRAM REQUEST
  // The write is registered as raw data, poison flags and the injection flip, and the check bits
  // are encoded after the register. This keeps the encoder off the slot, fill and merge paths,
  // which arrive late. A partial write parks its slot data and byte enables in the same register
  // until its merge, because the bank is held and nothing else writes it meanwhile.
  always_comb begin
    ram_en_nxt = 1'b0;
    ram_we_nxt = 1'b0;
    ram_addr_nxt = ram_addr_r;
    ram_data_nxt = ram_data_r;
    ram_be_nxt = ram_be_r;
    ram_poison_nxt = '0;
    ram_flip_nxt = '0;

    if (merge_now) begin
      ram_en_nxt = 1'b1;
      ram_we_nxt = 1'b1;
      ram_addr_nxt = RAM_ADDR_W'(last_cmd.row);
      ram_data_nxt = merged_data;
      ram_poison_nxt = merged_poison;
      ram_flip_nxt = i_inj_flip;
    end else if (load_r) begin
      ram_en_nxt   = 1'b1;
      ram_addr_nxt = RAM_ADDR_W'(load_cmd_r.row);
      if (load_fill_r) begin
        ram_we_nxt   = 1'b1;
        ram_data_nxt = i_fill_data;
        ram_flip_nxt = load_flip_r;
      end else if (load_cmd_r.kind == CMD_WR_FULL) begin
        ram_we_nxt   = 1'b1;
        ram_data_nxt = i_slot_data;
        ram_flip_nxt = load_flip_r;
      end else begin
        ram_data_nxt = i_slot_data;
        ram_be_nxt   = i_slot_be;
      end
    end else if (issue_read) begin
      ram_en_nxt   = 1'b1;
      ram_addr_nxt = RAM_ADDR_W'(head.row);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
      gap_r <= 1'b0;
      merge_hold_r <= 1'b0;
      prefer_fill_r <= 1'b0;
    end else begin
      ram_en_r <= ram_en_nxt;
      ram_we_r <= ram_we_nxt;
      gap_r <= ram_en_nxt;
      if (load_read) begin
        merge_hold_r <= 1'b1;
      end else if (merge_now) begin
        merge_hold_r <= 1'b0;
      end
      if (i_fill_gnt) begin
        prefer_fill_r <= 1'b0;
      end else if (issue_head) begin
        prefer_fill_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ram_addr_r   <= ram_addr_nxt;
    ram_data_r   <= ram_data_nxt;
    ram_be_r     <= ram_be_nxt;
    ram_poison_r <= ram_poison_nxt;
    ram_flip_r   <= ram_flip_nxt;
  end

  // WRITE ENCODE
  awl_data_ecc_enc u_enc (
      .i_data (ram_data_r),
      .o_check(ram_check)
  );

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      poison_mask[word*CHECK_W+:CHECK_W] = ram_poison_r[word] ? SECDED_POISON : '0;
    end
    ram_wdata = {ram_check ^ poison_mask, ram_data_r};
    ram_wdata[1:0] = ram_wdata[1:0] ^ ram_flip_r;
  end

  awl_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_we_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LAST_STAGE-1:0], issue_read};
    end
  end

  assign stage_in = load_r ? load_cmd_r : head;

  always_ff @(posedge i_clk) begin
    stage_cmd_r <= {stage_cmd_r[LAST_STAGE-1:0], stage_in};
  end

  awl_data_ecc_dec u_dec (
      .i_row   (ram_rdata),
      .o_data  (dec_data),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  // MERGE
  // A word that held a double-bit error keeps an uncorrectable check pattern unless the write
  // replaces all of its bytes, so the error is never hidden behind fresh check bits.
  assign merge_data = ram_data_r;
  assign merge_be   = ram_be_r;

  always_comb begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      merged_data[byte_idx*8+:8] = merge_be[byte_idx] ?
          merge_data[byte_idx*8+:8] : dec_data[byte_idx*8+:8];
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      merged_poison[word] = dec_double[word] && !(&merge_be[word*(WORD_W/8)+:(WORD_W/8)]);
    end
  end

  // RESULTS
  assign rsp_push = last_valid && (last_cmd.kind == CMD_RD_RSP);
  assign rsp_push_data = {|dec_double, last_cmd.src, last_cmd.rtag, dec_data};

  awl_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rsp_push),
      .i_data (rsp_push_data),
      .o_full (rsp_full),
      .i_pop  (i_rsp_pop),
      .o_data (rsp_head),
      .o_empty(rsp_empty),
      .o_count(rsp_count)
  );

  assign o_rsp_valid = !rsp_empty;
  assign {o_rsp_poison, o_rsp_src, o_rsp_rtag, o_rsp_data} = rsp_head;

  assign o_store_next = stage_valid_r[LAST_STAGE-1] && (stage_cmd_r[LAST_STAGE-1].kind == CMD_RD_WB);
  assign o_store_valid = last_valid && (last_cmd.kind == CMD_RD_WB);
  assign o_store_wb = last_cmd.wb;
  assign o_store_data = dec_data;
  assign o_store_poison = |dec_double;

  // ECC EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r   <= 1'b0;
      ecc_uncorr_r <= 1'b0;
    end else begin
      ecc_corr_r   <= last_valid && (dec_single != '0);
      ecc_uncorr_r <= last_valid && (dec_double != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    ecc_line_r <= last_cmd.line;
  end

  assign o_ecc_corr   = ecc_corr_r;
  assign o_ecc_uncorr = ecc_uncorr_r;
  assign o_ecc_line   = ecc_line_r;

  // UNUSED BITS
  // Rows are carried at the largest size, and the slot fields end at the SRAM request.
  logic unused_bank;
  assign unused_bank = ^{i_fill_row, last_cmd.cls, last_cmd.slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) pushes <= free_r;
  endproperty
  assert property (p_queue_no_overflow)
  else $error("awl_data_bank: command queue overflow");

  property p_queue_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) o_pop |-> head_valid;
  endproperty
  assert property (p_queue_no_underflow)
  else $error("awl_data_bank: pop from an empty queue");

  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n) (count_r + free_r) == Q_DEPTH;
  endproperty
  assert property (p_queue_count)
  else $error("awl_data_bank: queue count and free count disagree");

  property p_second_needs_first_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_push_first && i_push_second) |-> (i_cmd_first.kind == CMD_RD_WB);
  endproperty
  assert property (p_second_needs_first_order)
  else $error("awl_data_bank: two commands in one commit without a line store read first");

  property p_fill_gnt_allowed;
    @(posedge i_clk) disable iff (!i_rst_n) i_fill_gnt |-> o_fill_ok;
  endproperty
  assert property (p_fill_gnt_allowed)
  else $error("awl_data_bank: fill write granted to a busy bank");

  property p_one_sram_user;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {merge_now, load_r, issue_rsp, o_store_req && i_store_gnt}
    );
  endproperty
  assert property (p_one_sram_user)
  else $error("awl_data_bank: two SRAM requests in one cycle");

  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_fill_gnt && o_slot_req && i_slot_gnt);
  endproperty
  assert property (p_one_grant)
  else $error("awl_data_bank: fill and slot write granted in one cycle");

  property p_load_follows_grant;
    @(posedge i_clk) disable iff (!i_rst_n) (i_fill_gnt || (o_slot_req && i_slot_gnt)) |=> load_r;
  endproperty
  assert property (p_load_follows_grant)
  else $error("awl_data_bank: buffer read grant without its load");

  property p_load_has_grant;
    @(posedge i_clk) disable iff (!i_rst_n) load_r |-> $past(
        i_fill_gnt || (o_slot_req && i_slot_gnt)
    );
  endproperty
  assert property (p_load_has_grant)
  else $error("awl_data_bank: load without a buffer read grant");

  property p_sram_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) ram_en_r |-> !ram_en_nxt;
  endproperty
  assert property (p_sram_spacing)
  else $error("awl_data_bank: SRAM accessed in consecutive cycles");

  property p_rsp_used;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_used_r >= rsp_count;
  endproperty
  assert property (p_rsp_used)
  else $error("awl_data_bank: read result count below the FIFO count");

  property p_fill_wait;
    @(posedge i_clk) disable iff (!i_rst_n) i_fill_gnt |-> i_fill_wait;
  endproperty
  assert property (p_fill_wait)
  else $error("awl_data_bank: fill write granted without a waiting fill");

  property p_rsp_room;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> (!rsp_full || i_rsp_pop);
  endproperty
  assert property (p_rsp_room)
  else $error("awl_data_bank: read result without room");

  property p_rsp_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp_pop |-> o_rsp_valid;
  endproperty
  assert property (p_rsp_pop_valid)
  else $error("awl_data_bank: read result taken while empty");

  property p_merge_owns_bank;
    @(posedge i_clk) disable iff (!i_rst_n) merge_hold_r |-> !(issue_head || i_fill_gnt);
  endproperty
  assert property (p_merge_owns_bank)
  else $error("awl_data_bank: SRAM command issued during a read-modify-write");
`endif

endmodule
