// -----------------------------------------------------------------------------
// htd_fv_queue.sv : job queue order and occupancy proof harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_queue
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // posts and aborts from the register file
  input logic                  i_post_req,
  input htd_desc_t             i_post_desc,
  input logic                  i_abort_req,
  input logic      [TAG_W-1:0] i_abort_tag,

  // decode and ingest side
  input logic             i_dec_active,
  input logic [TAG_W-1:0] i_dec_tag,
  input logic             i_load_ready,

  // picks the accepted post whose way through the queue is followed
  input logic i_track
);

  localparam int LEVEL_W = 3;
  localparam int AHEAD_W = 2;

  // ===========================================================================
  // Job controller
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // abort matching is checked with the register file
  logic                   abort_missed;
  logic                   abort_accept;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   post_accept;
  logic                   post_invalid;
  logic                   post_full;
  logic     [  TAG_W-1:0] next_tag;
  logic     [LEVEL_W-1:0] queue_level;
  logic                   load_valid;
  htd_job_t               load_job;

  htd_job_ctrl u_job (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_post_req    (i_post_req),
    .i_post_desc   (i_post_desc),
    .o_post_accept (post_accept),
    .o_post_invalid(post_invalid),
    .o_post_full   (post_full),
    .i_abort_req   (i_abort_req),
    .i_abort_tag   (i_abort_tag),
    .o_abort_missed(abort_missed),
    .o_abort       (abort_accept),
    .i_dec_active  (i_dec_active),
    .i_dec_tag     (i_dec_tag),
    .o_next_tag    (next_tag),
    .o_queue_level (queue_level),
    .o_load_valid  (load_valid),
    .o_load_job    (load_job),
    .i_load_ready  (i_load_ready)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // The register file only posts in an access cycle, never out of reset.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_post_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_post_req);

  // ===========================================================================
  // Queue bookkeeping and one followed entry
  // ===========================================================================

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  logic                   post_ok;
  logic                   push_shape_ok;
  logic                   pop;
  logic     [  TAG_W-1:0] accepted_r;
  logic     [  TAG_W-1:0] popped_r;
  logic     [LEVEL_W-1:0] held_r;
  track_e                 track_r;
  htd_job_t               track_job_r;
  logic     [AHEAD_W-1:0] ahead_r;
  logic                   track_start;
  logic                   track_leaves;
  logic                   hold_r;
  htd_job_t               head_r;

  // The register file clears ESEN in a build without early stop, so the
  // controller checks the CRC rule in every build.
  assign post_ok       = htd_fv_rules::desc_valid(i_post_desc, 1'b1);
  assign push_shape_ok = htd_fv_rules::job_shape_ok(u_job.job_in);
  assign pop           = i_load_ready && load_valid;
  assign track_start   = (track_r == TRACK_IDLE) && post_accept && i_track;
  assign track_leaves  = (track_r == TRACK_HELD) && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      popped_r   <= '0;
      held_r     <= '0;
      track_r    <= TRACK_IDLE;
      ahead_r    <= '0;
      hold_r     <= 1'b0;
    end else begin
      accepted_r <= accepted_r + TAG_W'(post_accept);
      popped_r   <= popped_r + TAG_W'(pop);
      held_r     <= held_r + LEVEL_W'(post_accept) - LEVEL_W'(pop);
      hold_r     <= load_valid && !pop;
      if (track_start) begin
        track_r <= TRACK_HELD;
        ahead_r <= AHEAD_W'(held_r - LEVEL_W'(pop));
      end else if (track_leaves) begin
        track_r <= TRACK_DONE;
      end else if ((track_r == TRACK_HELD) && pop) begin
        ahead_r <= ahead_r - AHEAD_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_job_r <= u_job.job_in;
    end
    head_r <= load_job;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_post_invalid"});
    htd_sva_tally::expect_property({scope, ".a_post_full"});
    htd_sva_tally::expect_property({scope, ".a_post_accept"});
    htd_sva_tally::expect_property({scope, ".a_push_word"});
    htd_sva_tally::expect_property({scope, ".a_level"});
    htd_sva_tally::expect_property({scope, ".a_load_valid"});
    htd_sva_tally::expect_property({scope, ".a_next_tag"});
    htd_sva_tally::expect_property({scope, ".a_pop_order"});
    htd_sva_tally::expect_property({scope, ".a_head_stable"});
    htd_sva_tally::expect_property({scope, ".a_entry_kept"});
    htd_sva_tally::expect_property({scope, ".a_entry_exact"});
    htd_sva_tally::expect_property({scope, ".s_post_refused_full"});
    htd_sva_tally::expect_property({scope, ".s_post_refused_invalid"});
    htd_sva_tally::expect_property({scope, ".s_push_word"});
    htd_sva_tally::expect_property({scope, ".s_level_up"});
    htd_sva_tally::expect_property({scope, ".s_level_down"});
    htd_sva_tally::expect_property({scope, ".s_level_bound"});
    htd_sva_tally::expect_property({scope, ".s_tag_step"});
    htd_sva_tally::expect_property({scope, ".s_tag_order"});
    htd_sva_tally::expect_property({scope, ".s_head_stable"});
    htd_sva_tally::expect_property({scope, ".s_in_order"});
  end
`endif

  // one outcome per post, set by the descriptor rules and the level alone
  a_post_invalid :
  assert property (@(posedge i_clk) init_r || (post_invalid == (i_post_req && !post_ok)))
    `HTD_FV_COUNT(".a_post_invalid");
  a_post_full :
  assert property (@(posedge i_clk)
    init_r || (post_full == (i_post_req && post_ok && (held_r == LEVEL_W'(QUEUE_DEPTH)))))
    `HTD_FV_COUNT(".a_post_full");
  a_post_accept :
  assert property (@(posedge i_clk)
    init_r || (post_accept == (i_post_req && post_ok && (held_r < LEVEL_W'(QUEUE_DEPTH)))))
    `HTD_FV_COUNT(".a_post_accept");

  // an accepted post queues its descriptor, its tag and the derived shape
  a_push_word :
  assert property (@(posedge i_clk)
    init_r || ((u_job.push == post_accept)
               && (!post_accept || ((u_job.job_in.desc == i_post_desc)
                                    && (u_job.job_in.tag == accepted_r)
                                    && push_shape_ok))))
    `HTD_FV_COUNT(".a_push_word");

  // level, tags and order
  a_level :
  assert property (@(posedge i_clk)
    init_r || ((queue_level == held_r) && (held_r <= LEVEL_W'(QUEUE_DEPTH))))
    `HTD_FV_COUNT(".a_level");
  a_load_valid :
  assert property (@(posedge i_clk) init_r || (load_valid == (held_r != '0)))
    `HTD_FV_COUNT(".a_load_valid");
  a_next_tag :
  assert property (@(posedge i_clk) init_r || (next_tag == accepted_r))
    `HTD_FV_COUNT(".a_next_tag");
  a_pop_order :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !pop || (load_job.tag == popped_r))
    `HTD_FV_COUNT(".a_pop_order");
  a_head_stable :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !hold_r || (load_valid && (load_job == head_r)))
    `HTD_FV_COUNT(".a_head_stable");

  // the followed entry stays queued and leaves at its turn, unchanged
  a_entry_kept :
  assert property (@(posedge i_clk)
    init_r || (track_r != TRACK_HELD) || (LEVEL_W'(ahead_r) < held_r))
    `HTD_FV_COUNT(".a_entry_kept");
  a_entry_exact :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !track_leaves || (load_job == track_job_r))
    `HTD_FV_COUNT(".a_entry_exact");

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  htd_job_t model_q    [$];
  htd_job_t model_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (pop && (model_q.size() != 0)) begin
        void'(model_q.pop_front());
      end
      if (post_accept) begin
        model_q.push_back(u_job.job_in);
      end
    end
  end

  assign model_head = (model_q.size() != 0) ? model_q[0] : '0;

  s_post_refused_full :
  assert property (i_post_req && post_ok && (queue_level == LEVEL_W'(QUEUE_DEPTH)) |-> post_full && !post_accept)
  else htd_sva_tally::fail({scope, ".s_post_refused_full"});
  c_post_refused_full :
  cover property (i_post_req && post_ok && (queue_level == LEVEL_W'(QUEUE_DEPTH)))
    htd_sva_tally::hit({scope, ".s_post_refused_full"});

  s_post_refused_invalid :
  assert property (i_post_req && !post_ok |-> post_invalid && !post_accept && !post_full)
  else htd_sva_tally::fail({scope, ".s_post_refused_invalid"});
  c_post_refused_invalid :
  cover property (i_post_req && !post_ok) htd_sva_tally::hit({scope, ".s_post_refused_invalid"});

  s_push_word :
  assert property (post_accept |-> u_job.push && (u_job.job_in.desc == i_post_desc)
                    && (u_job.job_in.tag == next_tag) && push_shape_ok)
  else htd_sva_tally::fail({scope, ".s_push_word"});
  c_push_word :
  cover property (post_accept) htd_sva_tally::hit({scope, ".s_push_word"});

  s_level_up :
  assert property (post_accept && !pop |=> queue_level == $past(queue_level) + LEVEL_W'(1))
  else htd_sva_tally::fail({scope, ".s_level_up"});
  c_level_up :
  cover property (post_accept && !pop) htd_sva_tally::hit({scope, ".s_level_up"});

  s_level_down :
  assert property (pop && !post_accept |=> queue_level == $past(queue_level) - LEVEL_W'(1))
  else htd_sva_tally::fail({scope, ".s_level_down"});
  c_level_down :
  cover property (pop && !post_accept) htd_sva_tally::hit({scope, ".s_level_down"});

  s_level_bound :
  assert property (queue_level <= LEVEL_W'(QUEUE_DEPTH))
    htd_sva_tally::hit({scope, ".s_level_bound"});
  else htd_sva_tally::fail({scope, ".s_level_bound"});

  s_tag_step :
  assert property (post_accept |=> next_tag == $past(next_tag) + TAG_W'(1))
  else htd_sva_tally::fail({scope, ".s_tag_step"});
  c_tag_step :
  cover property (post_accept) htd_sva_tally::hit({scope, ".s_tag_step"});

  s_tag_order :
  assert property (pop |-> load_job.tag == popped_r)
  else htd_sva_tally::fail({scope, ".s_tag_order"});
  c_tag_order :
  cover property (pop) htd_sva_tally::hit({scope, ".s_tag_order"});

  s_head_stable :
  assert property (load_valid && !pop |=> load_valid && $stable(load_job))
  else htd_sva_tally::fail({scope, ".s_head_stable"});
  c_head_stable :
  cover property (load_valid && !pop) htd_sva_tally::hit({scope, ".s_head_stable"});

  s_in_order :
  assert property (pop |-> load_job == model_head)
  else htd_sva_tally::fail({scope, ".s_in_order"});
  c_in_order :
  cover property (pop) htd_sva_tally::hit({scope, ".s_in_order"});
`endif

endmodule
