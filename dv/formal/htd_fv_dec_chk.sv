// -----------------------------------------------------------------------------
// htd_fv_dec_chk.sv : decode progress and hand-over checks
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_dec_chk
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // job start and the tag and limit of the started job
  input logic              i_start,
  input logic [ TAG_W-1:0] i_start_tag,
  input logic [ITER_W-1:0] i_start_iter,

  // running job
  input logic             i_half_start,
  input logic             i_abort,
  input logic             i_dec_active,
  input logic [TAG_W-1:0] i_dec_tag,

  // stop decision and drain record
  input logic       i_decide,
  input htd_drain_t i_drain_rec,
  input logic       i_drain_full,

  // forward slots at the SISO inputs and hard-decision writes
  input logic             i_fwd_slot,
  input logic [P_MAX-1:0] i_hd_wr_even,
  input logic [P_MAX-1:0] i_hd_wr_odd,

  // phase of the iteration controller and shape of the decoding job, for
  // the helper invariants of the progress proof
  input logic [         1:0] i_phase,
  input logic [         1:0] i_phase_prologue,
  input logic [PERIOD_W-1:0] i_phase_period,
  input logic [ CYCLE_W-1:0] i_phase_cycle,
  input logic [         4:0] i_phase_gap,
  input logic [  HALF_W-1:0] i_phase_half,
  input logic [  NWIN_W-1:0] i_job_nwin,
  input logic [ PAIRS_W-1:0] i_job_last_pairs,
  input logic [  ITER_W-1:0] i_job_iter,
  input logic [         2:0] i_drain_used,
  input logic [         2:0] i_drain_level
);

  // ===========================================================================
  // Bound
  // ===========================================================================

  // A half-iteration takes the prologue, at most NWIN_MAX full windows and a
  // last period of up to WIN_PAIRS cycles, and then waits DECIDE_GAP cycles
  // for its last write and the CRC sum: five schedule stages, the SISO
  // latency, the crossbar and the write. JOB_BOUND is 16 x 73 = 1168 cycles
  // at L_MAX = 64 and 16 x 233 = 3728 cycles at L_MAX = 384.
  localparam int DECIDE_GAP = 5 + SISO_FWD_LAT + 2;
  localparam int HALF_BOUND = PROLOGUE + WIN_PAIRS * (NWIN_MAX + 1) + DECIDE_GAP;
  localparam int JOB_BOUND = 2 * ITER_MAX * HALF_BOUND;
  localparam int SINCE_W = $clog2(JOB_BOUND + 2);
  localparam int SPAN_W = $clog2(HALF_BOUND + 2);
  localparam int WRITE_LAT = SISO_FWD_LAT + 1;

  // ===========================================================================
  // Job bookkeeping
  // ===========================================================================

  // Cycles since the start split into the half-iterations before the current
  // one (base) and the current one (span), so each part is bounded on its own.
  // The first half-iteration also holds the start cycle.
  logic                 init_r = 1'b1;
  logic                 in_decode_r;
  logic                 first_pending_r;
  logic [   HALF_W-1:0] halves_r;
  logic [  SINCE_W-1:0] base_r;
  logic [   SPAN_W-1:0] span_r;
  logic [  SINCE_W-1:0] since;
  logic                 boundary;
  logic [    TAG_W-1:0] tag_r;
  logic [   ITER_W-1:0] iter_r;
  logic                 abort_seen_r;
  logic [WRITE_LAT-1:0] slot_history_r;
  logic                 write_now;
  logic [   HALF_W-1:0] limit_halves;
  logic [  SINCE_W-1:0] base_limit;
  logic [   SPAN_W-1:0] span_limit;
  logic [  SINCE_W-1:0] since_limit;

  assign since        = base_r + SINCE_W'(span_r);
  assign boundary     = i_half_start && !first_pending_r && !i_start;
  assign write_now    = (|i_hd_wr_even) || (|i_hd_wr_odd);
  assign limit_halves = {iter_r, 1'b0};
  assign base_limit   = SINCE_W'((32'(halves_r) - 1) * HALF_BOUND + 1);
  assign span_limit   = SPAN_W'((halves_r == HALF_W'(1)) ? HALF_BOUND + 1 : HALF_BOUND);
  assign since_limit  = SINCE_W'(32'(limit_halves) * HALF_BOUND);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_decode_r     <= 1'b0;
      first_pending_r <= 1'b0;
      halves_r        <= '0;
      base_r          <= '0;
      span_r          <= '0;
      abort_seen_r    <= 1'b0;
      slot_history_r  <= '0;
    end else begin
      if (i_start) begin
        in_decode_r     <= 1'b1;
        first_pending_r <= 1'b1;
        halves_r        <= HALF_W'(1);
        base_r          <= '0;
        span_r          <= SPAN_W'(1);
        abort_seen_r    <= 1'b0;
      end else begin
        if (i_decide) begin
          in_decode_r <= 1'b0;
        end
        if (i_half_start) begin
          first_pending_r <= 1'b0;
        end
        if (boundary) begin
          halves_r <= halves_r + HALF_W'(1);
          base_r   <= since;
          span_r   <= SPAN_W'(1);
        end else if (span_r != '1) begin
          span_r <= span_r + SPAN_W'(1);
        end
        abort_seen_r <= abort_seen_r || i_abort;
      end
      slot_history_r <= {slot_history_r[WRITE_LAT-2:0], i_fwd_slot};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tag_r  <= i_start_tag;
      iter_r <= i_start_iter;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles since the half-iteration start, from the controller phase
  // ---------------------------------------------------------------------------

  // Controller states in declaration order (idle, prologue, run, gap). A
  // change of the controller timing shows up in a_help_phase first.
  localparam logic [1:0] PHASE_PROLOGUE = 2'd1;
  localparam logic [1:0] PHASE_RUN = 2'd2;
  localparam logic [1:0] PHASE_GAP = 2'd3;

  logic [SPAN_W-1:0] run_length;
  logic [SPAN_W-1:0] phase_offset;

  assign run_length = SPAN_W'(WIN_PAIRS * 32'(i_job_nwin) + 32'(i_job_last_pairs));

  always_comb begin
    unique case (i_phase)
      PHASE_PROLOGUE: phase_offset = SPAN_W'(i_phase_prologue);
      PHASE_RUN: begin
        phase_offset = SPAN_W'(PROLOGUE + WIN_PAIRS * 32'(i_phase_period) + 32'(i_phase_cycle));
      end
      PHASE_GAP: begin
        phase_offset = SPAN_W'(PROLOGUE) + run_length + SPAN_W'(DECIDE_GAP) - SPAN_W'(i_phase_gap);
      end
      default:        phase_offset = '0;
    endcase
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_progress"});
    htd_sva_tally::expect_property({scope, ".a_help_shape"});
    htd_sva_tally::expect_property({scope, ".a_help_drain"});
    htd_sva_tally::expect_property({scope, ".a_help_half"});
    htd_sva_tally::expect_property({scope, ".a_help_phase"});
    htd_sva_tally::expect_property({scope, ".a_half_count"});
    htd_sva_tally::expect_property({scope, ".a_half_span"});
    htd_sva_tally::expect_property({scope, ".a_half_base"});
    htd_sva_tally::expect_property({scope, ".a_decide_in_decode"});
    htd_sva_tally::expect_property({scope, ".a_one_job"});
    htd_sva_tally::expect_property({scope, ".a_dec_tag"});
    htd_sva_tally::expect_property({scope, ".a_drain_record"});
    htd_sva_tally::expect_property({scope, ".a_drain_room"});
    htd_sva_tally::expect_property({scope, ".a_abort_no_half"});
    htd_sva_tally::expect_property({scope, ".a_abort_cause"});
    htd_sva_tally::expect_property({scope, ".a_write_has_slot"});
    htd_sva_tally::expect_property({scope, ".a_handover_after_writes"});
    htd_sva_tally::expect_property({scope, ".s_progress"});
    htd_sva_tally::expect_property({scope, ".s_one_job"});
    htd_sva_tally::expect_property({scope, ".s_dec_tag"});
    htd_sva_tally::expect_property({scope, ".s_drain_record"});
    htd_sva_tally::expect_property({scope, ".s_drain_room"});
    htd_sva_tally::expect_property({scope, ".s_abort_no_half"});
    htd_sva_tally::expect_property({scope, ".s_abort_cause"});
    htd_sva_tally::expect_property({scope, ".s_slot_writes"});
    htd_sva_tally::expect_property({scope, ".s_write_has_slot"});
    htd_sva_tally::expect_property({scope, ".s_handover_after_writes"});
    $display("%s: decision bound %0d cycles after the job start", scope, JOB_BOUND);
  end
`endif

  // Helper invariants: the job shape stays valid, and the counters follow
  // the controller phase.
  a_help_shape :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r || i_start
    || ((i_job_iter == iter_r) && (iter_r != '0) && (32'(iter_r) <= ITER_MAX)
        && (i_job_nwin != '0) && (32'(i_job_nwin) <= NWIN_MAX) && (i_job_last_pairs != '0)
        && (32'(i_job_last_pairs) <= WIN_PAIRS)))
    `HTD_FV_COUNT(".a_help_shape");
  a_help_drain :
  assert property (@(posedge i_clk) init_r || (i_drain_used == i_drain_level + 3'(in_decode_r)))
    `HTD_FV_COUNT(".a_help_drain");
  a_help_half :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r || i_start || (i_phase_half == halves_r + HALF_W'(boundary)))
    `HTD_FV_COUNT(".a_help_half");
  a_help_phase :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r || i_start || boundary
    || ((i_phase != 2'd0) && (span_r == phase_offset + SPAN_W'(halves_r == HALF_W'(1)))))
    `HTD_FV_COUNT(".a_help_phase");

  // every started job is decided within JOB_BOUND cycles, exactly once
  a_progress :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r || ((since <= since_limit) && (since <= SINCE_W'(JOB_BOUND))))
    `HTD_FV_COUNT(".a_progress");
  a_half_count :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r || ((halves_r != '0) && (halves_r <= limit_halves)))
    `HTD_FV_COUNT(".a_half_count");
  a_half_span :
  assert property (@(posedge i_clk)
    init_r || !in_decode_r
    || ((span_r <= span_limit)
        && ((halves_r != limit_halves) || (span_r < SPAN_W'(HALF_BOUND)))))
    `HTD_FV_COUNT(".a_half_span");
  a_half_base :
  assert property (@(posedge i_clk) init_r || !in_decode_r || (base_r <= base_limit))
    `HTD_FV_COUNT(".a_half_base");
  a_decide_in_decode :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !i_decide || in_decode_r)
    `HTD_FV_COUNT(".a_decide_in_decode");
  a_one_job :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !i_start || !in_decode_r || i_decide)
    `HTD_FV_COUNT(".a_one_job");
  a_dec_tag :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !i_dec_active || (in_decode_r && (i_dec_tag == tag_r)))
    `HTD_FV_COUNT(".a_dec_tag");

  // the record names the job, its half-iterations and why it ended
  a_drain_record :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !i_decide
    || ((i_drain_rec.job.tag == tag_r) && (i_drain_rec.halves != '0)
        && (i_drain_rec.halves <= limit_halves)
        && ((i_drain_rec.cause != CAUSE_LIMIT) || (i_drain_rec.halves == limit_halves))))
    `HTD_FV_COUNT(".a_drain_record");
  a_drain_room :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !i_decide || !i_drain_full)
    `HTD_FV_COUNT(".a_drain_room");

  // an accepted abort starts no further half-iteration and ends the job
  a_abort_no_half :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !abort_seen_r || !i_half_start)
    `HTD_FV_COUNT(".a_abort_no_half");
  a_abort_cause :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !i_decide || !(abort_seen_r || i_abort)
    || (i_drain_rec.cause != CAUSE_LIMIT))
    `HTD_FV_COUNT(".a_abort_cause");

  // every forward slot writes once, WRITE_LAT cycles later, and all writes
  // land before the hand-over
  a_write_has_slot :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || (write_now == slot_history_r[WRITE_LAT-1]))
    `HTD_FV_COUNT(".a_write_has_slot");
  a_handover_after_writes :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !i_decide || ((slot_history_r == '0) && !i_fwd_slot))
    `HTD_FV_COUNT(".a_handover_after_writes");

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_progress :
  assert property (i_start |-> ##[1:JOB_BOUND] i_decide)
  else htd_sva_tally::fail({scope, ".s_progress"});
  c_progress :
  cover property (i_start) htd_sva_tally::hit({scope, ".s_progress"});

  s_one_job :
  assert property (i_start |-> !in_decode_r || i_decide)
  else htd_sva_tally::fail({scope, ".s_one_job"});
  c_one_job :
  cover property (i_start) htd_sva_tally::hit({scope, ".s_one_job"});

  s_dec_tag :
  assert property (i_dec_active |-> in_decode_r && (i_dec_tag == tag_r))
  else htd_sva_tally::fail({scope, ".s_dec_tag"});
  c_dec_tag :
  cover property (i_dec_active) htd_sva_tally::hit({scope, ".s_dec_tag"});

  s_drain_record :
  assert property (i_decide |-> (i_drain_rec.job.tag == tag_r) && (i_drain_rec.halves != '0)
                 && (i_drain_rec.halves <= limit_halves)
                 && ((i_drain_rec.cause != CAUSE_LIMIT) || (i_drain_rec.halves == limit_halves)))
  else htd_sva_tally::fail({scope, ".s_drain_record"});
  c_drain_record :
  cover property (i_decide) htd_sva_tally::hit({scope, ".s_drain_record"});

  s_drain_room :
  assert property (i_decide |-> !i_drain_full)
  else htd_sva_tally::fail({scope, ".s_drain_room"});
  c_drain_room :
  cover property (i_decide) htd_sva_tally::hit({scope, ".s_drain_room"});

  s_abort_no_half :
  assert property (abort_seen_r |-> !i_half_start)
  else htd_sva_tally::fail({scope, ".s_abort_no_half"});
  c_abort_no_half :
  cover property (abort_seen_r) htd_sva_tally::hit({scope, ".s_abort_no_half"});

  s_abort_cause :
  assert property (i_decide && (abort_seen_r || i_abort) |-> i_drain_rec.cause != CAUSE_LIMIT)
  else htd_sva_tally::fail({scope, ".s_abort_cause"});
  c_abort_cause :
  cover property (i_decide && (abort_seen_r || i_abort))
    htd_sva_tally::hit({scope, ".s_abort_cause"});

  s_slot_writes :
  assert property (i_fwd_slot |-> ##WRITE_LAT write_now)
  else htd_sva_tally::fail({scope, ".s_slot_writes"});
  c_slot_writes :
  cover property (i_fwd_slot) htd_sva_tally::hit({scope, ".s_slot_writes"});

  s_write_has_slot :
  assert property (!i_fwd_slot |-> ##WRITE_LAT !write_now)
  else htd_sva_tally::fail({scope, ".s_write_has_slot"});
  c_write_has_slot :
  cover property (!i_fwd_slot) htd_sva_tally::hit({scope, ".s_write_has_slot"});

  s_handover_after_writes :
  assert property (i_fwd_slot |-> !i_decide [* WRITE_LAT + 1])
  else htd_sva_tally::fail({scope, ".s_handover_after_writes"});
  c_handover_after_writes :
  cover property (i_fwd_slot) htd_sva_tally::hit({scope, ".s_handover_after_writes"});
`endif

endmodule

bind htd_dec_core htd_fv_dec_chk u_fv_dec_chk (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_start         (o_ready_pop),
  .i_start_tag     (i_ready_ctx.job.tag),
  .i_start_iter    (i_ready_ctx.job.desc.iter_limit),
  .i_half_start    (half_start),
  .i_abort         (i_abort),
  .i_dec_active    (o_dec_active),
  .i_dec_tag       (o_dec_tag),
  .i_decide        (drain_push),
  .i_drain_rec     (drain_rec),
  .i_drain_full    (drain_full),
  .i_fwd_slot      (o_sched.fwd_valid),
  .i_hd_wr_even    (hd_wr_en[0]),
  .i_hd_wr_odd     (hd_wr_en[1]),
  .i_phase         (u_iter.state_r),
  .i_phase_prologue(u_iter.prologue_r),
  .i_phase_period  (u_iter.period_r),
  .i_phase_cycle   (u_iter.cycle_r),
  .i_phase_gap     (u_iter.gap_r),
  .i_phase_half    (u_iter.half_r),
  .i_job_nwin      (ctx.job.nwin),
  .i_job_last_pairs(ctx.job.last_pairs),
  .i_job_iter      (ctx.job.desc.iter_limit),
  .i_drain_used    (u_iter.drain_used_r),
  .i_drain_level   (drain_level)
);
