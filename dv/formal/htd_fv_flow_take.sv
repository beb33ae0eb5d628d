// -----------------------------------------------------------------------------
// htd_fv_flow_take.sv : queue head to ingest progress harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_flow_take
  import htd_pkg::*;
#(
  parameter int HOLD_MAX = htd_fv_flow_bounds::load_bound(htd_fv_flow_bounds::BEAT_GAP)
) (
  input logic i_clk,
  input logic i_rst_n,

  // posts from the register file
  input logic      i_post_req,
  input htd_desc_t i_post_desc,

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

  // picks the accepted post whose wait is followed
  input logic i_track
);

  localparam int LEVEL_W = 3;
  localparam int AHEAD_W = 2;

  // at most QUEUE_DEPTH - 1 jobs ahead, each taken in a free cycle
  localparam int TAKE_BOUND = QUEUE_DEPTH * (HOLD_MAX + 1);
  localparam int WAIT_W = $clog2(TAKE_BOUND + 2);
  localparam int HOLD_W = $clog2(HOLD_MAX + 2);

  // ===========================================================================
  // Job controller and ingest
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // outputs checked by other proofs
  logic                      post_invalid;
  logic                      post_full;
  logic                      abort_missed;
  logic                      abort_accept;
  logic     [     TAG_W-1:0] next_tag;
  logic                      llr_tready;
  logic     [     P_MAX-1:0] wr_en;
  logic     [LLR_ROW_AW-1:0] wr_row       [P_MAX];
  logic     [     ROW_W-1:0] wr_data      [P_MAX];
  logic                      ready_valid;
  htd_ctx_t                  ready_ctx;
  logic                      err_framing;
  logic                      err_discard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      post_accept;
  logic     [   LEVEL_W-1:0] queue_level;
  logic                      load_valid;
  htd_job_t                  load_job;
  logic                      load_ready;

  htd_job_ctrl u_job (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_post_req    (i_post_req),
    .i_post_desc   (i_post_desc),
    .o_post_accept (post_accept),
    .o_post_invalid(post_invalid),
    .o_post_full   (post_full),
    .i_abort_req   (1'b0),
    .i_abort_tag   ('0),
    .o_abort_missed(abort_missed),
    .o_abort       (abort_accept),
    .i_dec_active  (1'b0),
    .i_dec_tag     ('0),
    .o_next_tag    (next_tag),
    .o_queue_level (queue_level),
    .o_load_valid  (load_valid),
    .o_load_job    (load_job),
    .i_load_ready  (load_ready)
  );

  htd_ingest #(
    .EARLY_STOP_EN(1'b1)
  ) u_ingest (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_llr_tvalid   (i_llr_tvalid),
    .o_llr_tready   (llr_tready),
    .i_llr_tdata    (i_llr_tdata),
    .i_llr_tlast    (i_llr_tlast),
    .i_llr_tuser    (i_llr_tuser),
    .i_load_valid   (load_valid),
    .i_load_job     (load_job),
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

  logic              init_r = 1'b1;
  logic              holding;
  logic [HOLD_W-1:0] hold_r;

  // Ingest holds the job it took until it opens that job's block, and it
  // takes the next head only once that slot is empty.
  assign holding = u_ingest.next_valid_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !holding) begin
      hold_r <= '0;
    end else if (hold_r != '1) begin
      hold_r <= hold_r + HOLD_W'(1);
    end
  end

  // The register file posts only out of reset. Fairness: ingest holds a
  // taken job for at most HOLD_MAX cycles before it opens the job's block,
  // a wait that the load proof bounds. Stream and decode side stay free.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_post_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_post_req);
  u_hold_fair :
  assume property (@(posedge i_clk) !i_rst_n || !holding || (32'(hold_r) < HOLD_MAX));

  // ===========================================================================
  // One followed post
  // ===========================================================================

  // Cycles since the post, jobs still ahead in the queue, and cycles in
  // which the slot was free but the followed job not yet at the head
  logic               track_held_r;
  logic [  TAG_W-1:0] track_tag_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic [ WAIT_W-1:0] wait_r;
  logic [  AHEAD_W:0] free_r;
  logic               track_start;
  logic               taken;
  logic               free_slot;

  assign track_start = !track_held_r && post_accept && i_track;
  assign taken       = track_held_r && load_ready && (ahead_r == '0);
  assign free_slot   = i_rst_n && !holding;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_held_r <= 1'b0;
      ahead_r      <= '0;
      wait_r       <= '0;
      free_r       <= '0;
    end else if (track_start) begin
      track_held_r <= 1'b1;
      ahead_r      <= AHEAD_W'(queue_level - LEVEL_W'(load_ready));
      wait_r       <= WAIT_W'(1);
      free_r       <= '0;
    end else if (track_held_r) begin
      track_held_r <= !taken;
      if (load_ready) begin
        ahead_r <= ahead_r - AHEAD_W'(1);
      end
      if (wait_r != '1) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
      if (free_slot && (free_r != '1)) begin
        free_r <= free_r + (AHEAD_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_tag_r <= next_tag;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_help_queue"});
    htd_sva_tally::expect_property({scope, ".a_help_tags"});
    htd_sva_tally::expect_property({scope, ".a_help_wait"});
    htd_sva_tally::expect_property({scope, ".a_take_when_free"});
    htd_sva_tally::expect_property({scope, ".a_take_turn"});
    htd_sva_tally::expect_property({scope, ".a_take_tag"});
    htd_sva_tally::expect_property({scope, ".a_take_bound"});
    htd_sva_tally::expect_property({scope, ".s_take_when_free"});
    htd_sva_tally::expect_property({scope, ".s_take_turn"});
    htd_sva_tally::expect_property({scope, ".s_take_bound"});
    $display("%s: take bound %0d cycles after the post", scope, TAKE_BOUND);
  end
`endif

  // tag of queue entry j, counted from the head
  function automatic logic [TAG_W-1:0] queued_tag(input int j);
    logic     [AHEAD_W-1:0] index;
    htd_job_t               entry;
    index = u_job.u_queue.rd_ptr_r + AHEAD_W'(j);
    entry = htd_job_t'(u_job.u_queue.u_store.mem_r[index]);
    return entry.tag;
  endfunction

  // queued tags count up to the next tag, and the followed job is the one
  // after those ahead of it
  logic tags_ok;

  always_comb begin
    tags_ok = (32'(queue_level) <= QUEUE_DEPTH);
    tags_ok &= (u_job.u_queue.wr_ptr_r == u_job.u_queue.rd_ptr_r + AHEAD_W'(queue_level));
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (j < int'(queue_level)) begin
        tags_ok &= (queued_tag(j) == next_tag - TAG_W'(queue_level) + TAG_W'(j));
      end
    end
    if (track_held_r) begin
      tags_ok &= (queued_tag(int'(ahead_r)) == track_tag_r);
    end
  end

  // a free ingest takes the queue head in the same cycle
  a_take_when_free :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !(load_valid && free_slot) || load_ready)
    `HTD_FV_COUNT(".a_take_when_free");

  // Helper invariants: the followed job stays queued behind the jobs ahead
  // of it, and the wait so far is at most the free cycles seen, each after
  // a full hold, and the hold now under way.
  a_help_queue :
  assert property (@(posedge i_clk)
    init_r || !track_held_r
    || ((32'(free_r) + 32'(ahead_r) < QUEUE_DEPTH) && (LEVEL_W'(ahead_r) < queue_level)))
    `HTD_FV_COUNT(".a_help_queue");
  a_help_tags :
  assert property (@(posedge i_clk) init_r || !i_rst_n || tags_ok) `HTD_FV_COUNT(".a_help_tags");
  a_help_wait :
  assert property (@(posedge i_clk)
    init_r || !track_held_r
    || (32'(wait_r) <= 32'(free_r) * (HOLD_MAX + 1) + 32'(hold_r) + 1))
    `HTD_FV_COUNT(".a_help_wait");

  // the followed job waits out at most one free cycle for each job ahead
  a_take_turn :
  assert property (@(posedge i_clk) init_r || !track_held_r || (32'(free_r) < QUEUE_DEPTH))
    `HTD_FV_COUNT(".a_take_turn");
  a_take_tag :
  assert property (@(posedge i_clk) init_r || !taken || (load_job.tag == track_tag_r))
    `HTD_FV_COUNT(".a_take_tag");

  // With the fairness above every free cycle comes within HOLD_MAX + 1
  // cycles of the one before, so the followed job is taken within
  // TAKE_BOUND cycles of its post.
  a_take_bound :
  assert property (@(posedge i_clk) init_r || !track_held_r || (32'(wait_r) <= TAKE_BOUND))
    `HTD_FV_COUNT(".a_take_bound");

  // The assumptions leave a post behind a full queue possible.
  c_take_behind :
  cover property (@(posedge i_clk) !init_r && i_rst_n && taken && (32'(free_r) == QUEUE_DEPTH - 1));

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_take_when_free :
  assert property (load_valid && !holding |-> load_ready)
  else htd_sva_tally::fail({scope, ".s_take_when_free"});
  c_take_when_free :
  cover property (load_valid && !holding) htd_sva_tally::hit({scope, ".s_take_when_free"});

  s_take_turn :
  assert property (track_held_r && !holding && (ahead_r == '0) |-> load_ready
                   && (load_job.tag == track_tag_r))
  else htd_sva_tally::fail({scope, ".s_take_turn"});
  c_take_turn :
  cover property (track_held_r && !holding && (ahead_r == '0))
    htd_sva_tally::hit({scope, ".s_take_turn"});

  s_take_bound :
  assert property (track_start |=> ##[0:TAKE_BOUND-1] taken)
  else htd_sva_tally::fail({scope, ".s_take_bound"});
  c_take_bound :
  cover property (track_start) htd_sva_tally::hit({scope, ".s_take_bound"});
`endif

endmodule
