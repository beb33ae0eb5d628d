// -----------------------------------------------------------------------------
// htd_fv_flow_load.sv : taken job to loaded context progress harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_flow_load
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1,
  parameter int BEAT_GAP      = htd_fv_flow_bounds::BEAT_GAP
) (
  input logic i_clk,
  input logic i_rst_n,

  // job queue head
  input logic     i_load_valid,
  input htd_job_t i_load_job,

  // LLR input stream
  input logic              i_llr_tvalid,
  input logic [BEAT_W-1:0] i_llr_tdata,
  input logic              i_llr_tlast,
  input logic              i_llr_tuser,

  // decode side of ingest
  input logic                i_rd_busy,
  input logic                i_ready_pop,
  input logic                i_llr_free,
  input logic [LLR_ROW_AW:0] i_llr_free_rows,

  // picks the taken job whose loading is followed
  input logic i_track
);

  // beat queue address and beat counter widths of ingest
  localparam int LANE_AW = 2;
  localparam int INDEX_W = K_W - $clog2(LANES) + 3;
  localparam int GAP_W = $clog2(BEAT_GAP + 2);

  // costs of the measure below and its bound, which the take proof reuses
  localparam int SEED_MAX = htd_fv_flow_bounds::SEED_MAX;
  localparam int BEAT_COST = htd_fv_flow_bounds::beat_cost(BEAT_GAP);
  localparam int TAIL_COST = htd_fv_flow_bounds::TAIL_COST;
  localparam int FIN_COST = htd_fv_flow_bounds::FIN_COST;
  localparam int LOAD_BOUND = htd_fv_flow_bounds::load_bound(BEAT_GAP);
  localparam int WAIT_W = $clog2(LOAD_BOUND + 2);

  // ===========================================================================
  // Ingest
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // data outputs checked by the tests
  logic     [     P_MAX-1:0] wr_en;
  logic     [LLR_ROW_AW-1:0] wr_row      [P_MAX];
  logic     [     ROW_W-1:0] wr_data     [P_MAX];
  htd_ctx_t                  ready_ctx;
  logic                      err_framing;
  logic                      err_discard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      llr_tready;
  logic                      load_ready;
  logic                      ready_valid;

  htd_ingest #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_ingest (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_llr_tvalid   (i_llr_tvalid),
    .o_llr_tready   (llr_tready),
    .i_llr_tdata    (i_llr_tdata),
    .i_llr_tlast    (i_llr_tlast),
    .i_llr_tuser    (i_llr_tuser),
    .i_load_valid   (i_load_valid),
    .i_load_job     (i_load_job),
    .o_load_ready   (load_ready),
    .o_wr_en        (wr_en),
    .o_wr_row       (wr_row),
    .o_wr_data      (wr_data),
    .i_rd_busy      (i_rd_busy),
    .o_ready_valid  (ready_valid),
    .o_ready_ctx    (ready_ctx),
    .i_ready_pop    (i_ready_pop),
    .i_llr_free     (i_llr_free),
    .i_llr_free_rows(i_llr_free_rows),
    .o_err_framing  (err_framing),
    .o_err_discard  (err_discard)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic             init_r = 1'b1;
  logic             desc_ok;
  logic             shape_ok;
  logic             accept;
  logic [GAP_W-1:0] idle_r;
  logic [      1:0] busy_r;
  logic [      2:0] spacing_r;

  assign desc_ok  = htd_fv_rules::desc_valid(i_load_job.desc, EARLY_STOP_EN);
  assign shape_ok = htd_fv_rules::job_shape_ok(i_load_job);
  assign accept   = i_llr_tvalid && llr_tready;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // TVALID low cycles in a row, read cycles in a row and free cycles since
  // the last read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_llr_tvalid) begin
      idle_r <= '0;
    end else if (idle_r != '1) begin
      idle_r <= idle_r + GAP_W'(1);
    end
    if (!i_rst_n || !i_rd_busy) begin
      busy_r <= '0;
    end else if (busy_r != '1) begin
      busy_r <= busy_r + 2'd1;
    end
    if (!i_rst_n || i_rd_busy) begin
      spacing_r <= '0;
    end else if (spacing_r != '1) begin
      spacing_r <= spacing_r + 3'd1;
    end
  end

  // The queue offers jobs that passed the post checks. Decode pops only a
  // loaded context and frees only rows it holds. It reads the LLR buffer
  // in pairs of cycles at least six cycles apart, as the LLR feed does.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_valid_job :
  assume property (@(posedge i_clk) !i_load_valid || (desc_ok && shape_ok));
  u_pop_loaded :
  assume property (@(posedge i_clk) !i_ready_pop || ready_valid);
  u_free_held :
  assume property (@(posedge i_clk)
    !i_llr_free || (32'(u_ingest.ring_free_r) + 32'(i_llr_free_rows) <= LLR_ROWS));
  u_reads_paired :
  assume property (@(posedge i_clk)
    !i_rst_n || !i_rd_busy || ((busy_r == 2'd0) ? (spacing_r >= 3'd6) : (busy_r == 2'd1)));

  // Fairness: TVALID is high at least once in every BEAT_GAP cycles. The
  // source frames every block as its descriptor says, with TUSER on the
  // first beat only and TLAST on the last counted beat only.
  u_beats_fair :
  assume property (@(posedge i_clk) !i_rst_n || i_llr_tvalid || (32'(idle_r) < BEAT_GAP - 1));
  u_well_framed :
  assume property (@(posedge i_clk)
    !accept || ((i_llr_tuser == !u_ingest.started_r)
                && (i_llr_tlast == (u_ingest.started_r && u_ingest.counted_end))));

  // ===========================================================================
  // One followed job
  // ===========================================================================

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_SLOT,
    TRACK_OPENED,
    TRACK_ROWS,
    TRACK_FIN
  } track_e;

  track_e              track_r;
  logic   [WAIT_W-1:0] wait_r;
  logic   [WAIT_W-1:0] gap_r;
  logic   [WAIT_W-1:0] fin_age_r;
  logic                track_start;
  logic                room;
  logic                excused;
  logic                emit;
  logic                loaded;

  assign track_start = (track_r == TRACK_IDLE) && load_ready && i_track;
  assign room        = u_ingest.ring_room && u_ingest.loaded_room;
  assign emit        = u_ingest.u_rows.emit;
  assign loaded      = (track_r == TRACK_FIN) && u_ingest.push;

  // Cycles in which only room in the LLR ring or the loaded queue holds
  // back the open of the followed job are not counted.
  always_comb begin
    excused = (track_r == TRACK_SLOT) && u_ingest.next_ready_r
                && (!u_ingest.open_r || u_ingest.end_now) && !u_ingest.cut_now
                && !u_ingest.job_full && !room;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_IDLE;
    end else begin
      unique case (track_r)
        TRACK_IDLE: begin
          if (track_start) begin
            track_r <= TRACK_SLOT;
          end
        end
        TRACK_SLOT: begin
          if (u_ingest.open_now) begin
            track_r <= TRACK_OPENED;
          end
        end
        TRACK_OPENED: begin
          if (u_ingest.job_pop) begin
            track_r <= TRACK_ROWS;
          end
        end
        TRACK_ROWS: begin
          if (u_ingest.block_end) begin
            track_r <= TRACK_FIN;
          end
        end
        default: begin
          if (u_ingest.push) begin
            track_r <= TRACK_IDLE;
          end
        end
      endcase
    end
  end

  // Counted cycles since the take, since the last row emit or the take,
  // and since the block in the finisher ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r    <= '0;
      gap_r     <= '0;
      fin_age_r <= '0;
    end else begin
      if (track_start) begin
        wait_r <= WAIT_W'(1);
      end else if ((track_r != TRACK_IDLE) && !excused && (wait_r != '1)) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
      if (track_start || emit) begin
        gap_r <= '0;
      end else if (!excused && (gap_r != '1)) begin
        gap_r <= gap_r + WAIT_W'(1);
      end
      if (u_ingest.block_end) begin
        fin_age_r <= '0;
      end else if (!excused && (fin_age_r != '1)) begin
        fin_age_r <= fin_age_r + WAIT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Loading progress measure
  // ===========================================================================

  function automatic int section_beats(input logic [K_W-1:0] k);
    return (int'(k) + LANES - 1) / LANES;
  endfunction

  // row emits of a whole block less its tail
  function automatic int body_beats(input logic [K_W-1:0] k);
    return 3 * section_beats(k);
  endfunction

  htd_job_t rows_job;
  htd_job_t next_job;
  htd_job_t opened_job;
  int       next_body;
  int       opened_body;
  int       rows_positions;
  int       rows_body_left;
  int       rows_left;
  int       frame_left;
  int       seed_left;
  int       body_left;
  int       tails_left;
  int       measure;
  logic     tail_next;

  assign rows_job    = u_ingest.u_rows.job_r;
  assign next_job    = u_ingest.next_job_r;
  assign opened_job  = u_ingest.open_head.job;
  assign next_body   = body_beats(next_job.desc.k);
  assign opened_body = body_beats(opened_job.desc.k);

  // Row emits left in the block in assembly, from the position of lane 0
  // of its next beat in its section. Each emit moves that position by one
  // beat, and the tail follows the three sections.
  always_comb begin
    rows_positions = ((1 << rows_job.p_log2) - 1 - int'(u_ingest.u_rows.segment_r)) * int'(rows_job.l);
    rows_positions += int'(u_ingest.u_rows.remain_r);
    rows_body_left = 0;
    if (u_ingest.u_rows.active_r && (u_ingest.u_rows.section_r != 2'd3)) begin
      rows_body_left = (2 - int'(u_ingest.u_rows.section_r)) * section_beats(rows_job.desc.k);
      rows_body_left += (rows_positions + LANES - 1) / LANES;
    end
    rows_left  = rows_body_left + int'(u_ingest.u_rows.active_r);
    tail_next  = u_ingest.u_rows.active_r && (u_ingest.u_rows.section_r == 2'd3);
    frame_left = 0;
    if (u_ingest.open_r) begin
      frame_left = int'(u_ingest.last_index_r) + 1 - int'(u_ingest.count_r);
    end
    seed_left = 0;
    if (u_ingest.g_seed.u_seed.busy_r) begin
      seed_left = (int'(u_ingest.g_seed.u_seed.remain_r) + 7) / 8;
      seed_left += int'(u_ingest.g_seed.u_seed.segment_r) * ((int'(u_ingest.g_seed.u_seed.l_r) + 7) / 8);
    end
  end

  // Emits left up to and including the followed block, split into body
  // beats and tails. A tail may wait for the block before it to leave the
  // finisher, so it weighs TAIL_COST and a body beat BEAT_COST.
  always_comb begin
    body_left  = 0;
    tails_left = 0;
    if ((track_r == TRACK_SLOT) || (track_r == TRACK_OPENED) || (track_r == TRACK_ROWS)) begin
      body_left  = rows_body_left;
      tails_left = int'(u_ingest.u_rows.active_r);
    end
    if (track_r == TRACK_SLOT) begin
      body_left += int'(u_ingest.job_level) * opened_body + next_body;
      tails_left += int'(u_ingest.job_level) + 1;
    end else if (track_r == TRACK_OPENED) begin
      body_left += opened_body;
      tails_left += 1;
    end
    if (track_r == TRACK_FIN) begin
      measure = FIN_COST - int'(fin_age_r);
    end else begin
      measure = BEAT_COST * body_left + TAIL_COST * tails_left + FIN_COST - int'(gap_r);
    end
  end

  // ===========================================================================
  // Helper terms
  // ===========================================================================

  logic [LANE_AW:0] beats_queued;
  logic             next_ok;
  logic             opened_ok;
  logic             jobs_ok;
  logic             rows_ok;
  logic             frame_ok;
  logic             beat_flags_ok;
  logic             seed_ok;
  logic             fin_ok;

  assign beats_queued = u_ingest.in_level;
  assign next_ok      = htd_fv_rules::desc_valid(next_job.desc, EARLY_STOP_EN);
  assign opened_ok    = htd_fv_rules::desc_valid(opened_job.desc, EARLY_STOP_EN);

  // every job held in ingest is valid, and queue pointers match levels
  always_comb begin
    jobs_ok = !u_ingest.next_valid_r || (next_ok && htd_fv_rules::job_shape_ok(next_job));
    jobs_ok &= !u_ingest.next_ready_r || (int'(u_ingest.next_last_index_r) == next_body);
    jobs_ok &= (u_ingest.job_level <= 1);
    jobs_ok &= (u_ingest.job_level == 0) || (opened_ok && htd_fv_rules::job_shape_ok(opened_job));
    jobs_ok &= (u_ingest.u_opened.wr_ptr_r == u_ingest.u_opened.rd_ptr_r + 1'(u_ingest.job_level));
    jobs_ok &= (u_ingest.u_beats.wr_ptr_r == u_ingest.u_beats.rd_ptr_r + LANE_AW'(beats_queued));
    jobs_ok &= (beats_queued <= 4);
  end

  // the block in assembly sits inside its own sections and segments
  always_comb begin
    rows_ok = htd_fv_rules::desc_valid(rows_job.desc, EARLY_STOP_EN);
    rows_ok &= htd_fv_rules::job_shape_ok(rows_job);
    rows_ok &= !u_ingest.u_rows.zero_fill_r;
    rows_ok &= (32'(u_ingest.u_rows.last_segment_r) == (1 << rows_job.p_log2) - 1);
    rows_ok &= (u_ingest.u_rows.segment_r <= u_ingest.u_rows.last_segment_r);
    rows_ok &= (u_ingest.u_rows.remain_r != '0) && (u_ingest.u_rows.remain_r <= rows_job.l);
  end

  // Framing and assembly count the same beats. The beats of the block in
  // assembly still to come are queued or still to be accepted. A block
  // framed ahead of assembly has its accepted beats queued behind them.
  always_comb begin
    frame_ok = !u_ingest.carry_first_r;
    frame_ok &= (u_ingest.tready_r == (u_ingest.open_r && (beats_queued < 4)));
    if (u_ingest.open_r) begin
      frame_ok &= (u_ingest.count_r <= u_ingest.last_index_r);
      frame_ok &= (u_ingest.started_r == (u_ingest.count_r != '0));
    end
    if (u_ingest.job_level != 0) begin
      frame_ok &= u_ingest.open_r && (u_ingest.count_r <= INDEX_W'(beats_queued));
      frame_ok &= (int'(u_ingest.last_index_r) == opened_body);
      frame_ok &= (rows_left == int'(beats_queued) - int'(u_ingest.count_r));
    end else if (u_ingest.u_rows.active_r) begin
      frame_ok &= (rows_left == int'(beats_queued) + frame_left);
      frame_ok &= !u_ingest.open_r || (32'(u_ingest.last_index_r) == body_beats(rows_job.desc.k));
    end else begin
      frame_ok &= !u_ingest.open_r && (beats_queued == 0);
    end
  end

  // Queued beats carry no cut and no framing error, and only the tail beat
  // of the block in assembly is marked last. Beat flags are cut, last and
  // framing error from the top.
  function automatic logic [2:0] beat_flags(input int j);
    logic [LANE_AW-1:0] index;
    index = u_ingest.u_beats.rd_ptr_r + LANE_AW'(j);
    return u_ingest.u_beats.u_store.mem_r[index][2:0];
  endfunction

  always_comb begin
    logic last_beat;
    beat_flags_ok = 1'b1;
    last_beat     = 1'b0;
    for (int j = 0; j < 4; j++) begin
      if (j < int'(beats_queued)) begin
        last_beat = u_ingest.u_rows.active_r && (j == rows_left - 1);
        beat_flags_ok &= (beat_flags(j) == {1'b0, last_beat, 1'b0});
      end
    end
  end

  // The seed unit serves the block in the finisher, or the block in
  // assembly once the finisher is empty.
  always_comb begin
    seed_ok = !u_ingest.fin_valid_r || u_ingest.seed_owned_r;
    seed_ok &= !u_ingest.seed_req_r || u_ingest.u_rows.active_r;
    seed_ok &= !u_ingest.seed_owned_r || u_ingest.fin_valid_r || u_ingest.u_rows.active_r;
    seed_ok &= !u_ingest.u_rows.active_r
        || (u_ingest.seed_req_r != (u_ingest.seed_owned_r && !u_ingest.fin_valid_r));
    seed_ok &= !u_ingest.seed_owned_r || u_ingest.g_seed.u_seed.busy_r || u_ingest.g_seed.u_seed.done_r;
    if (u_ingest.g_seed.u_seed.busy_r) begin
      seed_ok &= u_ingest.seed_owned_r && !u_ingest.g_seed.u_seed.done_r;
      seed_ok &= (u_ingest.g_seed.u_seed.remain_r <= u_ingest.g_seed.u_seed.l_r);
      seed_ok &= (32'(u_ingest.g_seed.u_seed.l_r) <= L_MAX);
    end
  end

  // A block leaves the finisher once its seed is done, its tail beat is
  // written and its tail vectors are formed.
  always_comb begin
    fin_ok = (int'(fin_age_r) + seed_left <= SEED_MAX + 1) && (int'(fin_age_r) < FIN_COST);
    fin_ok &= (gap_r <= fin_age_r);
    fin_ok &= u_ingest.fin_written_r || (u_ingest.u_rows.s1_valid_r && u_ingest.u_rows.s1_tail_r);
    fin_ok &= !u_ingest.fin_tail_r || u_ingest.fin_written_r;
    fin_ok &= u_ingest.fin_tail_r || !u_ingest.fin_written_r || u_ingest.u_tail.valid_r;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_help_jobs"});
    htd_sva_tally::expect_property({scope, ".a_help_track"});
    htd_sva_tally::expect_property({scope, ".a_help_rows"});
    htd_sva_tally::expect_property({scope, ".a_help_frame"});
    htd_sva_tally::expect_property({scope, ".a_help_beats"});
    htd_sva_tally::expect_property({scope, ".a_help_seed"});
    htd_sva_tally::expect_property({scope, ".a_help_fin"});
    htd_sva_tally::expect_property({scope, ".a_help_gap"});
    htd_sva_tally::expect_property({scope, ".a_help_measure"});
    htd_sva_tally::expect_property({scope, ".a_load_bound"});
    htd_sva_tally::expect_property({scope, ".s_load_bound"});
    $display("%s: load bound %0d counted cycles after the take", scope, LOAD_BOUND);
  end
`endif

  // Helper invariants on the jobs, the framing, the assembly, the seed
  // unit and the finisher, as described above
  a_help_jobs :
  assert property (@(posedge i_clk) init_r || !i_rst_n || jobs_ok) `HTD_FV_COUNT(".a_help_jobs");
  a_help_track :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n
    || ((track_r <= TRACK_FIN) && ((track_r != TRACK_SLOT) || u_ingest.next_valid_r)
        && ((track_r != TRACK_OPENED) || (u_ingest.job_level != 0))
        && ((track_r != TRACK_ROWS) || u_ingest.u_rows.active_r)
        && ((track_r != TRACK_FIN) || u_ingest.fin_valid_r)))
    `HTD_FV_COUNT(".a_help_track");
  a_help_rows :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !u_ingest.u_rows.active_r || rows_ok)
    `HTD_FV_COUNT(".a_help_rows");
  a_help_frame :
  assert property (@(posedge i_clk) init_r || !i_rst_n || frame_ok) `HTD_FV_COUNT(".a_help_frame");
  a_help_beats :
  assert property (@(posedge i_clk) init_r || !i_rst_n || beat_flags_ok)
    `HTD_FV_COUNT(".a_help_beats");
  a_help_seed :
  assert property (@(posedge i_clk) init_r || !i_rst_n || seed_ok) `HTD_FV_COUNT(".a_help_seed");
  a_help_fin :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !u_ingest.fin_valid_r || fin_ok)
    `HTD_FV_COUNT(".a_help_fin");

  // Assembly emits within BEAT_COST counted cycles, or TAIL_COST at a tail,
  // and sooner while it waits for the followed job to open.
  a_help_gap :
  assert property (@(posedge i_clk)
    init_r || (track_r == TRACK_IDLE) || (track_r == TRACK_FIN)
    || ((int'(gap_r) < (tail_next ? TAIL_COST : BEAT_COST))
        && (u_ingest.u_rows.active_r || (gap_r <= (excused ? WAIT_W'(1) : WAIT_W'(3))))))
    `HTD_FV_COUNT(".a_help_gap");

  // the measure falls by one in every counted cycle
  a_help_measure :
  assert property (@(posedge i_clk)
    init_r || (track_r == TRACK_IDLE)
    || ((measure >= 1) && (wait_r != '0) && (int'(wait_r) + measure <= LOAD_BOUND)))
    `HTD_FV_COUNT(".a_help_measure");

  // a taken job is loaded within LOAD_BOUND counted cycles
  a_load_bound :
  assert property (@(posedge i_clk)
    init_r || (track_r == TRACK_IDLE) || (32'(wait_r) <= LOAD_BOUND))
    `HTD_FV_COUNT(".a_load_bound");

  // The assumptions leave a whole load possible.
  c_load :
  cover property (@(posedge i_clk) !init_r && i_rst_n && loaded);

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Cycles left out of the count are left out of the clock here too.
  s_load_bound :
  assert property (@(posedge i_clk iff !excused) track_start |=> ##[0:LOAD_BOUND-1] loaded)
  else htd_sva_tally::fail({scope, ".s_load_bound"});
  c_load_bound :
  cover property (track_start) htd_sva_tally::hit({scope, ".s_load_bound"});
`endif

endmodule
