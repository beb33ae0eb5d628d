// -----------------------------------------------------------------------------
// htd_ingest.sv : LLR stream framing, row ring and loaded contexts
// -----------------------------------------------------------------------------

module htd_ingest
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // LLR input stream
  input  logic              i_llr_tvalid,
  output logic              o_llr_tready,
  input  logic [BEAT_W-1:0] i_llr_tdata,
  input  logic              i_llr_tlast,
  input  logic              i_llr_tuser,

  // job queue head
  input  logic     i_load_valid,
  input  htd_job_t i_load_job,
  output logic     o_load_ready,

  // LLR buffer write port
  output logic [     P_MAX-1:0] o_wr_en,
  output logic [LLR_ROW_AW-1:0] o_wr_row [P_MAX],
  output logic [     ROW_W-1:0] o_wr_data[P_MAX],
  input  logic                  i_rd_busy,

  // loaded blocks
  output logic     o_ready_valid,
  output htd_ctx_t o_ready_ctx,
  input  logic     i_ready_pop,

  // rows released at decode end
  input logic                i_llr_free,
  input logic [LLR_ROW_AW:0] i_llr_free_rows,

  output logic o_err_framing,
  output logic o_err_discard
);

  localparam int LANE_W = $clog2(LANES);
  localparam int BEATS_W = K_W - LANE_W + 1;
  localparam int INDEX_W = BEATS_W + 2;
  localparam int RING_W = LLR_ROW_AW + 1;
  localparam int IN_DEPTH = 4;
  localparam int IN_LVL_W = $clog2(IN_DEPTH + 1);
  localparam int JOB_DEPTH = 2;
  localparam int RESV_W = $clog2(LOADED_DEPTH + 1);

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              first;
    logic              cut;
    logic              last;
    logic              ferr;
  } entry_t;

  typedef struct packed {
    htd_job_t              job;
    logic [LLR_ROW_AW-1:0] base;
    logic [LLR_ROW_AW:0]   rows;
    logic [LLR_ROW_AW-1:0] section_rows;
  } open_t;

  // ===========================================================================
  // Next job
  // ===========================================================================

  // The job after the loading one is popped early and its sizes registered,
  // so the next block opens in the cycle the current one ends.
  logic                      next_valid_r;
  logic                      next_ready_r;
  htd_job_t                  next_job_r;
  logic     [   INDEX_W-1:0] next_last_index_r;
  logic     [  LLR_ROW_AW:0] next_rows_r;
  logic     [LLR_ROW_AW-1:0] next_section_rows_r;
  logic                      open_now;

  logic     [   BEATS_W-1:0] section_beats;
  logic     [LLR_ROW_AW-1:0] section_rows;

  assign o_load_ready  = i_load_valid && !next_valid_r && i_rst_n;
  assign section_beats = BEATS_W'(({1'b0, next_job_r.desc.k} + (K_W + 1)'(LANES - 1)) >> LANE_W);
  assign section_rows  = LLR_ROW_AW'(({1'b0, next_job_r.l} + (L_W + 1)'(LANES - 1)) >> LANE_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_ready_r <= 1'b0;
    end else begin
      next_valid_r <= o_load_ready || (next_valid_r && !open_now);
      next_ready_r <= next_valid_r && !open_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_load_ready) begin
      next_job_r <= i_load_job;
    end
    if (next_valid_r && !next_ready_r) begin
      next_last_index_r   <= INDEX_W'(section_beats) + (INDEX_W'(section_beats) << 1);
      next_rows_r         <= RING_W'(section_rows) + (RING_W'(section_rows) << 1);
      next_section_rows_r <= section_rows;
    end
  end

  // ===========================================================================
  // Row ring
  // ===========================================================================

  logic [LLR_ROW_AW-1:0] ring_head_r;
  logic [    RING_W-1:0] ring_free_r;
  logic [    RING_W-1:0] ring_freed;
  logic [    RESV_W-1:0] loaded_resv_r;
  logic                  ring_room;
  logic                  loaded_room;
  logic                  job_full;

  // The ring counts free rows and sums both outcomes of an open ahead of
  // time, so the late open_now only selects.
  assign ring_room   = (next_rows_r <= ring_free_r);
  assign ring_freed  = ring_free_r + (i_llr_free ? i_llr_free_rows : '0);
  assign loaded_room = (loaded_resv_r < RESV_W'(LOADED_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_head_r   <= '0;
      ring_free_r   <= RING_W'(LLR_ROWS);
      loaded_resv_r <= '0;
    end else begin
      if (open_now) begin
        ring_head_r <= ring_head_r + LLR_ROW_AW'(next_rows_r);
      end
      ring_free_r   <= open_now ? (ring_freed - next_rows_r) : ring_freed;
      loaded_resv_r <= loaded_resv_r + RESV_W'(open_now) - RESV_W'(i_ready_pop);
    end
  end

  // ===========================================================================
  // Framing
  // ===========================================================================

  logic               open_r;
  logic               started_r;
  logic [INDEX_W-1:0] count_r;
  logic [INDEX_W-1:0] last_index_r;
  logic               carry_first_r;
  logic               carry_last_r;
  logic               tready_r;
  logic               err_framing_r;
  logic               err_discard_r;

  logic               accept;
  logic               first_beat;
  logic               discard;
  logic               cut_now;
  logic               plain;
  logic               counted_end;
  logic               end_now;
  logic               beat_ferr;
  logic               carry_closed;

  assign accept       = i_llr_tvalid && o_llr_tready;
  assign first_beat   = accept && !started_r && i_llr_tuser;
  assign discard      = accept && !started_r && !i_llr_tuser;
  assign cut_now      = accept && started_r && i_llr_tuser;
  assign plain        = accept && started_r && !i_llr_tuser;
  assign counted_end  = (count_r == last_index_r);
  assign end_now      = (first_beat && i_llr_tlast) || (plain && (counted_end || i_llr_tlast));
  assign carry_closed = carry_first_r && carry_last_r;

  // A first beat ends its block only through TLAST, and so does a carried
  // one. A later beat ends it on TLAST or at the counted length.
  always_comb begin
    if (i_llr_tuser) begin
      beat_ferr = i_llr_tlast;
    end else begin
      beat_ferr = counted_end ? !i_llr_tlast : i_llr_tlast;
    end
  end

  assign open_now = next_ready_r && (!open_r || end_now) && !cut_now && ring_room && loaded_room
                 && !job_full;

  logic               open_nxt;
  logic               started_nxt;
  logic [INDEX_W-1:0] count_nxt;

  always_comb begin
    open_nxt    = open_r && !end_now && !cut_now;
    started_nxt = started_r || first_beat;
    count_nxt   = count_r;
    if (first_beat) begin
      count_nxt = INDEX_W'(1);
    end else if (plain) begin
      count_nxt = count_r + INDEX_W'(1);
    end
    if (open_now) begin
      open_nxt    = !carry_closed;
      started_nxt = carry_first_r;
      count_nxt   = INDEX_W'(carry_first_r);
    end
  end

  logic                  in_push;
  logic                  in_pop;
  logic                  in_empty;
  logic                  in_full;
  logic   [IN_LVL_W-1:0] in_level;
  logic   [IN_LVL_W-1:0] in_level_nxt;
  entry_t                in_entry;
  entry_t                in_head;

  assign in_push      = accept && (i_llr_tuser || started_r);
  assign in_level_nxt = in_level + IN_LVL_W'(in_push) - IN_LVL_W'(in_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      started_r     <= 1'b0;
      count_r       <= '0;
      last_index_r  <= '0;
      carry_first_r <= 1'b0;
      carry_last_r  <= 1'b0;
      tready_r      <= 1'b0;
      err_framing_r <= 1'b0;
      err_discard_r <= 1'b0;
    end else begin
      open_r    <= open_nxt;
      started_r <= started_nxt;
      count_r   <= count_nxt;
      if (open_now) begin
        last_index_r  <= next_last_index_r;
        carry_first_r <= 1'b0;
      end else if (cut_now) begin
        carry_first_r <= 1'b1;
        carry_last_r  <= i_llr_tlast;
      end
      tready_r      <= open_nxt && (in_level_nxt < IN_LVL_W'(IN_DEPTH));
      err_framing_r <= cut_now || (end_now && beat_ferr) || (open_now && carry_closed);
      err_discard_r <= discard;
    end
  end

  // Reset gates ready directly, because the flop only clears on the edge
  // that ends the first reset cycle.
  assign o_llr_tready  = tready_r && i_rst_n;
  assign o_err_framing = err_framing_r;
  assign o_err_discard = err_discard_r;

  // ===========================================================================
  // Beat and job queues
  // ===========================================================================

  always_comb begin
    in_entry.data  = i_llr_tdata;
    in_entry.first = i_llr_tuser;
    in_entry.cut   = i_llr_tuser && started_r;
    in_entry.last  = i_llr_tuser ? i_llr_tlast : (counted_end || i_llr_tlast);
    in_entry.ferr  = beat_ferr;
  end

  htd_fifo #(
    .WIDTH($bits(entry_t)),
    .DEPTH(IN_DEPTH)
  ) u_beats (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (in_push),
    .i_data (in_entry),
    .o_full (in_full),
    .i_pop  (in_pop),
    .o_data (in_head),
    .o_empty(in_empty),
    .o_level(in_level)
  );

  open_t                             open_entry;
  open_t                             open_head;
  logic                              job_empty;
  logic                              job_pop;
  logic  [$clog2(JOB_DEPTH + 1)-1:0] job_level;

  always_comb begin
    open_entry.job          = next_job_r;
    open_entry.base         = ring_head_r;
    open_entry.rows         = next_rows_r;
    open_entry.section_rows = next_section_rows_r;
  end

  htd_fifo #(
    .WIDTH($bits(open_t)),
    .DEPTH(JOB_DEPTH)
  ) u_opened (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (open_now),
    .i_data (open_entry),
    .o_full (job_full),
    .i_pop  (job_pop),
    .o_data (open_head),
    .o_empty(job_empty),
    .o_level(job_level)
  );

  // ===========================================================================
  // Row assembly
  // ===========================================================================

  logic                      end_ok;
  logic                      block_start;
  logic                      block_end;
  htd_job_t                  block_job;
  logic     [LLR_ROW_AW-1:0] block_base;
  logic     [  LLR_ROW_AW:0] block_rows;
  logic                      block_ferr;
  logic                      tail_valid;
  logic     [    BEAT_W-1:0] tail_beat;

  htd_ingest_rows u_rows (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_beat_valid      (!in_empty),
    .i_beat_data       (in_head.data),
    .i_beat_first      (in_head.first),
    .i_beat_cut        (in_head.cut),
    .i_beat_end        (in_head.last),
    .i_beat_ferr       (in_head.ferr),
    .o_beat_pop        (in_pop),
    .i_job_valid       (!job_empty),
    .i_job             (open_head.job),
    .i_job_base        (open_head.base),
    .i_job_rows        (open_head.rows),
    .i_job_section_rows(open_head.section_rows),
    .o_job_pop         (job_pop),
    .i_end_ok          (end_ok),
    .o_block_start     (block_start),
    .o_block_end       (block_end),
    .o_block_job       (block_job),
    .o_block_base      (block_base),
    .o_block_rows      (block_rows),
    .o_block_ferr      (block_ferr),
    .o_tail_valid      (tail_valid),
    .o_tail_beat       (tail_beat),
    .i_rd_busy         (i_rd_busy),
    .o_wr_en           (o_wr_en),
    .o_wr_row          (o_wr_row),
    .o_wr_data         (o_wr_data)
  );

  logic                             tail_done;
  logic [1:0][NSTATE-1:0][SM_W-1:0] tail_vectors;

  htd_tail_metric u_tail (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(tail_valid),
    .i_beat (tail_beat),
    .o_valid(tail_done),
    .o_tail (tail_vectors)
  );

  // ===========================================================================
  // CRC seeds
  // ===========================================================================

  // The seed unit serves one block at a time in load order. A block owns it
  // from its start until its context is pushed.
  logic                        seed_req_r;
  logic                        seed_owned_r;
  logic                        seed_start;
  logic                        seed_done;
  logic [P_MAX-1:0][CRC_W-1:0] seeds;
  logic                        push;

  assign seed_start = seed_req_r && !seed_owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_req_r   <= 1'b0;
      seed_owned_r <= 1'b0;
    end else begin
      seed_req_r   <= block_start || (seed_req_r && !seed_start);
      seed_owned_r <= seed_start || (seed_owned_r && !push);
    end
  end

  if (EARLY_STOP_EN) begin : g_seed
    htd_crc_seed u_seed (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (seed_start),
      .i_enable(block_job.desc.es_en),
      .i_poly  (block_job.desc.crc_poly),
      .i_l     (block_job.l),
      .i_p_log2(block_job.p_log2),
      .o_done  (seed_done),
      .o_seed  (seeds)
    );
  end else begin : g_no_seed
    assign seed_done = 1'b1;
    assign seeds     = '0;
  end

  // ===========================================================================
  // Loaded contexts
  // ===========================================================================

  logic                      fin_valid_r;
  logic                      fin_written_r;
  logic                      fin_tail_r;
  htd_job_t                  fin_job_r;
  logic     [LLR_ROW_AW-1:0] fin_base_r;
  logic     [  LLR_ROW_AW:0] fin_rows_r;
  logic                      fin_ferr_r;

  assign end_ok = !fin_valid_r && !seed_req_r;
  assign push   = fin_valid_r && fin_written_r && fin_tail_r && seed_owned_r && seed_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r   <= 1'b0;
      fin_written_r <= 1'b0;
      fin_tail_r    <= 1'b0;
    end else if (block_end) begin
      fin_valid_r   <= 1'b1;
      fin_written_r <= 1'b0;
      fin_tail_r    <= 1'b0;
    end else begin
      fin_valid_r   <= fin_valid_r && !push;
      fin_written_r <= (fin_written_r || tail_valid) && !push;
      fin_tail_r    <= (fin_tail_r || tail_done) && !push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      fin_job_r  <= block_job;
      fin_base_r <= block_base;
      fin_rows_r <= block_rows;
      fin_ferr_r <= block_ferr;
    end
  end

  htd_ctx_t                              loaded_ctx;
  logic                                  loaded_full;
  logic                                  loaded_empty;
  logic     [$clog2(LOADED_DEPTH+1)-1:0] loaded_level;

  always_comb begin
    loaded_ctx.job         = fin_job_r;
    loaded_ctx.llr_base    = fin_base_r;
    loaded_ctx.llr_rows    = fin_rows_r;
    loaded_ctx.framing_err = fin_ferr_r;
    loaded_ctx.tail        = tail_vectors;
    loaded_ctx.crc_seed    = seeds;
  end

  htd_fifo #(
    .WIDTH($bits(htd_ctx_t)),
    .DEPTH(LOADED_DEPTH)
  ) u_loaded (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (push),
    .i_data (loaded_ctx),
    .o_full (loaded_full),
    .i_pop  (i_ready_pop),
    .o_data (o_ready_ctx),
    .o_empty(loaded_empty),
    .o_level(loaded_level)
  );

  assign o_ready_valid = !loaded_empty;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_free_r <= RING_W'(LLR_ROWS))
  else $error("htd_ingest: %0d free rows in a ring of %0d", ring_free_r, LLR_ROWS);

  a_free_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_free |-> ((32'(ring_free_r) + 32'(i_llr_free_rows)) <= LLR_ROWS))
  else $error("htd_ingest: %0d rows freed with %0d free", i_llr_free_rows, ring_free_r);

  a_accept_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> open_r)
  else $error("htd_ingest: beat accepted with no open block");

  a_beat_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_push |-> !in_full)
  else $error("htd_ingest: beat queue overflow");

  a_loaded_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(loaded_level) <= 32'(loaded_resv_r))
  else $error("htd_ingest: loaded queue beyond its reservations");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !loaded_full)
  else $error("htd_ingest: loaded queue overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready_pop |-> o_ready_valid)
  else $error("htd_ingest: loaded queue popped while empty");

  a_job_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_level) <= 32'(loaded_resv_r))
  else $error("htd_ingest: more blocks opened than reserved");

  a_finisher_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_end |-> !fin_valid_r)
  else $error("htd_ingest: block ended over an unpushed one");

  // Rows must come back in allocation order and in whole blocks.
  logic [RING_W-1:0] allocated_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_q.delete();
    end else begin
      if (i_llr_free) begin
        a_free_in_order :
        assert ((allocated_q.size() != 0) && (allocated_q[0] == i_llr_free_rows))
        else $error("htd_ingest: free of %0d rows out of allocation order", i_llr_free_rows);
        if (allocated_q.size() != 0) begin
          void'(allocated_q.pop_front());
        end
      end
      if (open_now) begin
        allocated_q.push_back(next_rows_r);
      end
    end
  end

  int allocated_rows;

  always_comb begin
    allocated_rows = 0;
    foreach (allocated_q[index]) allocated_rows += int'(allocated_q[index]);
  end

  a_ring_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (LLR_ROWS - int'(ring_free_r)) == allocated_rows)
  else $error("htd_ingest: %0d rows free, %0d allocated", ring_free_r, allocated_rows);
`endif

endmodule
