// -----------------------------------------------------------------------------
// htd_out_pack.sv : hard-decision output packer and status word
// -----------------------------------------------------------------------------

module htd_out_pack
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // drain records
  input  logic       i_drain_valid,
  input  htd_drain_t i_drain,
  output logic       o_drain_ready,

  // hard-decision buffer
  output logic                 o_hd_rd_en,
  output logic [   BANK_W-1:0] o_hd_rd_bank,
  output logic [HD_LINE_W-1:0] o_hd_rd_line,
  input  logic [   WORD_W-1:0] i_hd_rd_data,
  output logic                 o_hd_free,
  output logic [  HD_LINE_W:0] o_hd_free_lines,

  // output stream
  output logic              o_hd_tvalid,
  input  logic              i_hd_tready,
  output logic [WORD_W-1:0] o_hd_tdata,
  output logic              o_hd_tlast,
  output logic              o_hd_tuser,

  // status to the register file
  output logic        o_status_valid,
  output htd_status_t o_status
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = WORD_W + 2;
  localparam int OUT_LVL_W = $clog2(OUT_DEPTH + 1);
  localparam int CHUNK_W = $clog2(WORD_W) + 1;
  localparam int FILL_W = $clog2(WORD_W);
  localparam int TOTAL_W = CHUNK_W + 1;
  localparam int WORDS_W = K_W - FILL_W + 1;

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_LINES  = 3'd1,
    SEQ_FLUSH  = 3'd2,
    SEQ_STATUS = 3'd3,
    SEQ_WAIT   = 3'd4
  } seq_state_e;

  typedef enum logic [1:0] {
    SLOT_LINE   = 2'd0,
    SLOT_FLUSH  = 2'd1,
    SLOT_STATUS = 2'd2
  } slot_kind_e;

  // ===========================================================================
  // Output queue
  // ===========================================================================

  logic                 out_push;
  logic [    OUT_W-1:0] out_data_in;
  logic                 out_full;
  logic                 out_pop;
  logic [    OUT_W-1:0] out_head;
  logic                 out_empty;
  logic [OUT_LVL_W-1:0] out_level;
  logic                 status_sent;

  htd_fifo #(
    .WIDTH(OUT_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (out_push),
    .i_data (out_data_in),
    .o_full (out_full),
    .i_pop  (out_pop),
    .o_data (out_head),
    .o_empty(out_empty),
    .o_level(out_level)
  );

  assign o_hd_tvalid = i_rst_n && !out_empty;
  assign o_hd_tuser  = !out_empty && out_head[WORD_W+1];
  assign o_hd_tlast  = !out_empty && out_head[WORD_W];
  assign o_hd_tdata  = out_head[WORD_W-1:0];
  assign out_pop     = o_hd_tvalid && i_hd_tready;
  assign status_sent = out_pop && o_hd_tuser;

  // ===========================================================================
  // Block parameters
  // ===========================================================================

  seq_state_e                  state_r;
  seq_state_e                  state_nxt;
  logic        [HD_LINE_W-1:0] base_r;
  logic        [   NWIN_W-1:0] last_win_r;
  logic        [   BANK_W-1:0] last_bank_r;
  logic        [  CHUNK_W-1:0] last_chunk_r;
  logic                        need_flush_r;
  logic                        checked_r;
  htd_status_t                 status_r;
  htd_status_t                 status_nxt;

  // head of the drain queue, as used when a block starts
  logic        [   NWIN_W-1:0] head_last_win;
  logic        [   BANK_W-1:0] head_last_bank;
  logic        [  CHUNK_W-1:0] head_last_chunk;
  logic        [   FILL_W-1:0] head_fill_before;
  logic        [  TOTAL_W-1:0] head_total;
  logic                        head_need_flush;
  logic                        head_checked;
  logic                        crc_ready;
  logic                        crc_ready_table;
  logic                        start;

  always_comb begin
    head_last_win    = i_drain.job.nwin - NWIN_W'(1);
    head_last_bank   = BANK_W'((1 << i_drain.job.p_log2) - 1);
    head_last_chunk  = CHUNK_W'({i_drain.job.last_pairs, 1'b0});
    head_checked     = EARLY_STOP_EN && i_drain.job.desc.es_en;

    // Bits left over before the last line are (K - last chunk) mod 32. A
    // second word is needed only when that line completes a word and spills.
    head_fill_before = FILL_W'(i_drain.job.desc.k) - FILL_W'(head_last_chunk);
    head_total       = TOTAL_W'(head_fill_before) + TOTAL_W'(head_last_chunk);
    head_need_flush  = (head_total > TOTAL_W'(WORD_W));
  end

  always_comb begin
    status_nxt             = '0;
    status_nxt.k           = i_drain.job.desc.k;
    status_nxt.framing_err = i_drain.framing_err;
    status_nxt.crc_checked = head_checked;
    status_nxt.cause       = i_drain.cause;
    status_nxt.halves      = i_drain.halves;
    status_nxt.tag         = i_drain.job.tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r       <= '0;
      last_win_r   <= '0;
      last_bank_r  <= '0;
      last_chunk_r <= '0;
      need_flush_r <= 1'b0;
      checked_r    <= 1'b0;
      status_r     <= '0;
    end else if (start) begin
      base_r       <= i_drain.hd_base;
      last_win_r   <= head_last_win;
      last_bank_r  <= head_last_bank;
      last_chunk_r <= head_last_chunk;
      need_flush_r <= head_need_flush;
      checked_r    <= head_checked;
      status_r     <= status_nxt;
    end
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  // Every slot yields at most one word, so a slot is issued only while the
  // output queue has room for all words in flight.
  logic                       slot_valid_r;
  slot_kind_e                 slot_kind_r;
  logic       [  CHUNK_W-1:0] slot_chunk_r;
  logic                       slot_last_r;
  logic                       credit;

  logic       [   BANK_W-1:0] bank_r;
  logic       [   BANK_W-1:0] bank_nxt;
  logic       [   NWIN_W-1:0] win_r;
  logic       [   NWIN_W-1:0] win_nxt;
  logic       [HD_LINE_W-1:0] line_r;
  logic       [HD_LINE_W-1:0] line_nxt;

  logic       [   BANK_W-1:0] cur_bank;
  logic       [   NWIN_W-1:0] cur_win;
  logic       [HD_LINE_W-1:0] cur_line;
  logic       [HD_LINE_W-1:0] cur_base;
  logic       [   NWIN_W-1:0] cur_last_win;
  logic       [   BANK_W-1:0] cur_last_bank;
  logic       [  CHUNK_W-1:0] cur_last_chunk;
  logic                       cur_need_flush;
  logic                       cur_bank_end;
  logic                       cur_block_end;

  logic                       issue;
  slot_kind_e                 issue_kind;
  logic       [  CHUNK_W-1:0] issue_chunk;

  assign credit = (32'(out_level) + 32'(slot_valid_r)) < OUT_DEPTH;

  always_comb begin
    if (state_r == SEQ_IDLE) begin
      cur_bank       = '0;
      cur_win        = '0;
      cur_line       = i_drain.hd_base;
      cur_base       = i_drain.hd_base;
      cur_last_win   = head_last_win;
      cur_last_bank  = head_last_bank;
      cur_last_chunk = head_last_chunk;
      cur_need_flush = head_need_flush;
    end else begin
      cur_bank       = bank_r;
      cur_win        = win_r;
      cur_line       = line_r;
      cur_base       = base_r;
      cur_last_win   = last_win_r;
      cur_last_bank  = last_bank_r;
      cur_last_chunk = last_chunk_r;
      cur_need_flush = need_flush_r;
    end
    cur_bank_end  = (cur_win == cur_last_win);
    cur_block_end = cur_bank_end && (cur_bank == cur_last_bank);
  end

  assign crc_ready = !head_checked || crc_ready_table;
  assign start     = (state_r == SEQ_IDLE) && i_drain_valid && crc_ready && credit;

  always_comb begin
    state_nxt   = state_r;
    bank_nxt    = bank_r;
    win_nxt     = win_r;
    line_nxt    = line_r;
    issue       = 1'b0;
    issue_kind  = SLOT_LINE;
    issue_chunk = cur_bank_end ? cur_last_chunk : CHUNK_W'(WORD_W);

    case (state_r)
      SEQ_IDLE, SEQ_LINES: begin
        if (start || (state_r == SEQ_LINES && credit)) begin
          issue = 1'b1;
          if (cur_block_end) begin
            state_nxt = cur_need_flush ? SEQ_FLUSH : SEQ_STATUS;
          end else begin
            state_nxt = SEQ_LINES;
          end
          if (cur_bank_end) begin
            bank_nxt = cur_bank + BANK_W'(1);
            win_nxt  = '0;
            line_nxt = cur_base;
          end else begin
            bank_nxt = cur_bank;
            win_nxt  = cur_win + NWIN_W'(1);
            line_nxt = (cur_line == HD_LINE_W'(HD_LINES - 1)) ? '0 : cur_line + HD_LINE_W'(1);
          end
        end
      end
      SEQ_FLUSH: begin
        if (credit) begin
          issue      = 1'b1;
          issue_kind = SLOT_FLUSH;
          state_nxt  = SEQ_STATUS;
        end
      end
      SEQ_STATUS: begin
        if (credit) begin
          issue      = 1'b1;
          issue_kind = SLOT_STATUS;
          state_nxt  = SEQ_WAIT;
        end
      end
      SEQ_WAIT: begin
        if (status_sent) begin
          state_nxt = SEQ_IDLE;
        end
      end
      default: state_nxt = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SEQ_IDLE;
      bank_r       <= '0;
      win_r        <= '0;
      line_r       <= '0;
      slot_valid_r <= 1'b0;
      slot_kind_r  <= SLOT_LINE;
      slot_chunk_r <= '0;
      slot_last_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      bank_r       <= bank_nxt;
      win_r        <= win_nxt;
      line_r       <= line_nxt;
      slot_valid_r <= issue;
      slot_kind_r  <= issue_kind;
      slot_chunk_r <= issue_chunk;
      slot_last_r  <= cur_block_end;
    end
  end

  assign o_hd_rd_en   = issue && (issue_kind == SLOT_LINE);
  assign o_hd_rd_bank = cur_bank;
  assign o_hd_rd_line = cur_line;

  // ===========================================================================
  // Word alignment
  // ===========================================================================

  logic        [  FILL_W-1:0] fill_r;
  logic        [  FILL_W-1:0] fill_nxt;
  logic        [  WORD_W-2:0] carry_r;
  logic        [  WORD_W-2:0] carry_nxt;
  logic        [  WORD_W-1:0] chunk_mask;
  logic        [2*WORD_W-2:0] merged;
  logic        [ TOTAL_W-1:0] total;
  logic                       word_full;
  logic                       data_push;
  logic        [  WORD_W-1:0] data_word;
  logic                       status_push;
  htd_status_t                status_word;
  logic                       crc_pass;

  always_comb begin
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      chunk_mask[bit_index] = (CHUNK_W'(bit_index) < slot_chunk_r);
    end
    merged = ((2 * WORD_W - 1)'(i_hd_rd_data & chunk_mask) << fill_r) | (2 * WORD_W - 1)'(carry_r);
    total = TOTAL_W'(fill_r) + TOTAL_W'(slot_chunk_r);
    word_full = (total >= TOTAL_W'(WORD_W));
  end

  always_comb begin
    data_push   = 1'b0;
    data_word   = merged[WORD_W-1:0];
    status_push = 1'b0;
    fill_nxt    = fill_r;
    carry_nxt   = carry_r;
    if (slot_valid_r) begin
      case (slot_kind_r)
        SLOT_LINE: begin
          data_push = word_full || slot_last_r;
          if (word_full) begin
            fill_nxt  = FILL_W'(total);
            carry_nxt = merged[2*WORD_W-2:WORD_W];
          end else if (slot_last_r) begin
            fill_nxt  = '0;
            carry_nxt = '0;
          end else begin
            fill_nxt  = FILL_W'(total);
            carry_nxt = merged[WORD_W-2:0];
          end
        end
        SLOT_FLUSH: begin
          data_push = 1'b1;
          data_word = WORD_W'(carry_r);
          fill_nxt  = '0;
          carry_nxt = '0;
        end
        default: begin
          status_push = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= '0;
      carry_r <= '0;
    end else begin
      fill_r  <= fill_nxt;
      carry_r <= carry_nxt;
    end
  end

  always_comb begin
    status_word          = status_r;
    status_word.crc_pass = checked_r && crc_pass;
  end

  assign out_push    = data_push || status_push;
  assign out_data_in = status_push ? {2'b11, WORD_W'(status_word)} : {2'b00, data_word};

  // ===========================================================================
  // CRC of the delivered bits
  // ===========================================================================

  if (EARLY_STOP_EN) begin : g_crc
    htd_out_crc u_crc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_poly   (i_drain.job.desc.crc_poly),
      .i_prepare((state_r == SEQ_IDLE) && i_drain_valid && head_checked),
      .o_ready  (crc_ready_table),
      .i_start  (start),
      .i_valid  (data_push && checked_r),
      .i_word   (data_word),
      .o_pass   (crc_pass)
    );
  end else begin : g_no_crc
    assign crc_ready_table = 1'b1;
    assign crc_pass        = 1'b0;
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status <= '0;
    end else if (status_push) begin
      o_status <= status_word;
    end
  end

  assign o_status_valid  = status_sent;
  assign o_drain_ready   = status_sent;
  assign o_hd_free       = status_sent;
  assign o_hd_free_lines = (HD_LINE_W + 1)'(last_win_r) + (HD_LINE_W + 1)'(1);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WORDS_W-1:0] words_r;
  logic [WORDS_W-1:0] words_expected;
  logic [  TAG_W-1:0] tag_expected_r;

  assign words_expected = WORDS_W'((32'(status_r.k) + WORD_W - 1) >> FILL_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r        <= '0;
      tag_expected_r <= '0;
    end else begin
      if (start) begin
        words_r <= '0;
      end else if (out_pop && !o_hd_tuser) begin
        words_r <= words_r + WORDS_W'(1);
      end
      if (status_sent) begin
        tag_expected_r <= tag_expected_r + TAG_W'(1);
      end
    end
  end

  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_tvalid && !i_hd_tready |=> o_hd_tvalid && $stable(
      o_hd_tdata
  ) && $stable(
      o_hd_tlast
  ) && $stable(
      o_hd_tuser
  ))
  else $error("htd_out_pack: output word changed under backpressure");

  a_tlast_is_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_tvalid |-> (o_hd_tlast == o_hd_tuser));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || out_pop);

  a_status_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent |-> i_drain_valid && (state_r == SEQ_WAIT))
  else $error("htd_out_pack: status word without a drain record");

  a_words_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent |-> (words_r == words_expected))
  else $error("htd_out_pack: %0d words for K = %0d", words_r, status_r.k);

  a_status_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent |-> (o_status.tag == tag_expected_r))
  else $error("htd_out_pack: status tag %0d out of order", o_status.tag);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != SEQ_IDLE) |-> i_drain_valid && (i_drain.hd_base == base_r))
  else $error("htd_out_pack: drain record left before its status");

  a_flush_has_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r && (slot_kind_r == SLOT_FLUSH) |-> (fill_r != '0));

  a_status_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r && (slot_kind_r == SLOT_STATUS) |-> (fill_r == '0) && (carry_r == '0));

  a_last_line_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r && (slot_kind_r == SLOT_LINE) && slot_last_r && !need_flush_r |->
        (total <= TOTAL_W'(WORD_W)));

  a_read_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_rd_en |-> (32'(o_hd_rd_line) < HD_LINES) && (32'(o_hd_rd_bank) < P_MAX));
`endif

endmodule
