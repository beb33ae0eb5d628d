// -----------------------------------------------------------------------------
// htd_iter_ctrl.sv : half-iteration schedule, stop decision and job hand-over
// -----------------------------------------------------------------------------

module htd_iter_ctrl
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1,
  parameter int LEAD          = 5
) (
  input logic i_clk,
  input logic i_rst_n,

  // loaded jobs
  input  logic                     i_ready_valid,
  input  htd_ctx_t                 i_ready_ctx,
  output logic                     o_ready_pop,
  output htd_ctx_t                 o_ctx,
  output logic     [HD_LINE_W-1:0] o_hd_base,

  // LLR rows of a finished job
  output logic                o_llr_free,
  output logic [LLR_ROW_AW:0] o_llr_free_rows,

  // schedule, stage 0 at the generator and stage LEAD at the SISO inputs
  output htd_sched_t              o_sched_pipe[LEAD+1],
  output logic                    o_half_start,
  output logic       [HALF_W-1:0] o_half,
  output sm_vec_t                 o_tail,

  // write stream, SISO_FWD_LAT - 1 cycles after the forward slot
  output logic      o_wr_valid,
  output htd_pass_e o_wr_pass,
  output logic      o_crc_step,
  output logic      o_wr_pipe_busy,

  // stop decision
  input  logic             i_crc_ok,
  input  logic             i_abort,
  output logic             o_dec_active,
  output logic [TAG_W-1:0] o_dec_tag,

  // drain records
  output logic       o_drain_push,
  output htd_drain_t o_drain_rec,
  input  logic       i_drain_pop,

  // hard-decision lines
  input logic               i_hd_free,
  input logic [HD_LINE_W:0] i_hd_free_lines,

  // cycle counts
  output logic [31:0] o_switch_idle,
  output logic [31:0] o_starved_idle,
  output logic [31:0] o_decode_cycles
);

  // The stop of a half-iteration is decided once its last write has landed
  // and the CRC partial sums are combined: the last forward slot reaches the
  // SISO LEAD cycles after the generator, its result SISO_FWD_LAT cycles later,
  // then one cycle of crossbar and one of memory write or CRC combine.
  localparam int DECIDE_AFTER = LEAD + SISO_FWD_LAT + 2;
  localparam int WR_DELAY = SISO_FWD_LAT - 1;
  localparam int GAP_W = $clog2(DECIDE_AFTER + 1);
  localparam int PRO_W = $clog2(PROLOGUE);
  localparam int DRAIN_W = $clog2(DRAIN_DEPTH + 1);
  localparam int LINE_SUM_W = HD_LINE_W + 1;

  // ===========================================================================
  // Job and half-iteration state
  // ===========================================================================

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PROLOGUE,
    ST_RUN,
    ST_GAP
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;
  logic                     job_active_r;
  logic                     job_active_nxt;
  htd_ctx_t                 ctx_r;
  logic     [HD_LINE_W-1:0] hd_base_r;
  logic     [   HALF_W-1:0] half_r;
  logic     [   HALF_W-1:0] half_nxt;
  logic     [    PRO_W-1:0] prologue_r;
  logic     [    PRO_W-1:0] prologue_nxt;
  logic     [ PERIOD_W-1:0] period_r;
  logic     [ PERIOD_W-1:0] period_nxt;
  logic     [  CYCLE_W-1:0] cycle_r;
  logic     [  CYCLE_W-1:0] cycle_nxt;
  logic     [    GAP_W-1:0] gap_r;
  logic     [    GAP_W-1:0] gap_nxt;
  logic                     abort_pending_r;
  logic                     abort_pending_nxt;

  logic     [   NWIN_W-1:0] nwin;
  logic     [  PAIRS_W-1:0] last_pairs;
  logic                     natural;
  logic                     in_run;
  logic                     last_period;
  logic                     period_end;
  logic                     bwd_slot;
  logic                     fwd_slot;

  assign nwin = ctx_r.job.nwin;
  assign last_pairs = ctx_r.job.last_pairs;
  assign natural = half_r[0];
  assign in_run = (state_r == ST_RUN);
  assign last_period = (period_r == PERIOD_W'(nwin));
  assign period_end  = last_period ? ({1'b0, cycle_r} == last_pairs - PAIRS_W'(1))
                                   : (cycle_r == CYCLE_W'(WIN_PAIRS - 1));

  // backward slots fill the last window from its end, forward slots from its start
  assign bwd_slot = in_run && (period_r < PERIOD_W'(nwin))
                 && ((period_r != PERIOD_W'(nwin - NWIN_W'(1)))
                     || ({1'b0, cycle_r} >= PAIRS_W'(WIN_PAIRS) - last_pairs));
  assign fwd_slot = in_run && (period_r != '0) && (!last_period || ({1'b0, cycle_r} < last_pairs));

  // ---------------------------------------------------------------------------
  // Stop decision
  // ---------------------------------------------------------------------------

  logic       deciding;
  logic       limit_reached;
  logic       early_stop;
  logic       stop_base;
  logic       stop;
  htd_cause_e cause;

  assign deciding      = (state_r == ST_GAP) && (gap_r == GAP_W'(1));
  assign limit_reached = (half_r == {ctx_r.job.desc.iter_limit, 1'b0});
  assign early_stop    = EARLY_STOP_EN && ctx_r.job.desc.es_en && natural && i_crc_ok;
  assign stop_base     = early_stop || abort_pending_r || limit_reached;
  assign stop          = stop_base || i_abort;

  always_comb begin
    if (early_stop) begin
      cause = CAUSE_EARLY;
    end else if (abort_pending_r || i_abort) begin
      cause = CAUSE_ABORT;
    end else begin
      cause = CAUSE_LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------

  // A job needs its hard-decision lines and a drain slot before it may start,
  // so its hand-over at the end never waits. A new job takes over in the
  // decision cycle of the one before, except after a same-cycle abort, which
  // is kept off the pop path and costs one cycle.
  logic [   HD_LINE_W:0] hd_free_r;
  logic [   HD_LINE_W:0] hd_free_nxt;
  logic [ HD_LINE_W-1:0] hd_head_r;
  logic [ HD_LINE_W-1:0] hd_head_nxt;
  logic [LINE_SUM_W-1:0] head_sum;
  logic [   DRAIN_W-1:0] drain_used_r;
  logic [   DRAIN_W-1:0] drain_used_nxt;
  logic                  lines_ok;
  logic                  slot_ok;
  logic                  start;

  assign lines_ok = (hd_free_r >= (HD_LINE_W + 1)'(i_ready_ctx.job.nwin));
  assign slot_ok = (drain_used_r < DRAIN_W'(DRAIN_DEPTH));
  assign start    = i_ready_valid && lines_ok && slot_ok
                 && ((state_r == ST_IDLE) || (deciding && stop_base));

  assign head_sum = LINE_SUM_W'(hd_head_r) + LINE_SUM_W'(i_ready_ctx.job.nwin);

  always_comb begin
    hd_free_nxt = hd_free_r;
    hd_head_nxt = hd_head_r;
    if (start) begin
      hd_free_nxt = hd_free_nxt - (HD_LINE_W + 1)'(i_ready_ctx.job.nwin);
      hd_head_nxt = (head_sum >= LINE_SUM_W'(HD_LINES))
                  ? HD_LINE_W'(head_sum - LINE_SUM_W'(HD_LINES)) : HD_LINE_W'(head_sum);
    end
    if (i_hd_free) begin
      hd_free_nxt = hd_free_nxt + i_hd_free_lines;
    end
    drain_used_nxt = drain_used_r + DRAIN_W'(start) - DRAIN_W'(i_drain_pop);
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt         = state_r;
    job_active_nxt    = job_active_r;
    half_nxt          = half_r;
    prologue_nxt      = prologue_r;
    period_nxt        = period_r;
    cycle_nxt         = cycle_r;
    gap_nxt           = gap_r;
    abort_pending_nxt = abort_pending_r || (i_abort && job_active_r);

    unique case (state_r)
      ST_IDLE: ;
      ST_PROLOGUE: begin
        prologue_nxt = prologue_r + PRO_W'(1);
        if (prologue_r == PRO_W'(PROLOGUE - 1)) begin
          state_nxt  = ST_RUN;
          period_nxt = '0;
          cycle_nxt  = '0;
        end
      end
      ST_RUN: begin
        cycle_nxt = cycle_r + CYCLE_W'(1);
        if (period_end) begin
          cycle_nxt  = '0;
          period_nxt = period_r + PERIOD_W'(1);
          if (last_period) begin
            state_nxt = ST_GAP;
            gap_nxt   = GAP_W'(DECIDE_AFTER);
          end
        end
      end
      ST_GAP: begin
        gap_nxt = gap_r - GAP_W'(1);
        if (deciding) begin
          if (!stop) begin
            state_nxt    = ST_PROLOGUE;
            prologue_nxt = '0;
            half_nxt     = half_r + HALF_W'(1);
          end else begin
            state_nxt      = ST_IDLE;
            job_active_nxt = 1'b0;
          end
        end
      end
      /* verilator coverage_off */  // unreachable, each of the four states has its own arm
      default: ;
      /* verilator coverage_on */
    endcase

    if (start) begin
      state_nxt         = ST_PROLOGUE;
      prologue_nxt      = '0;
      half_nxt          = HALF_W'(1);
      job_active_nxt    = 1'b1;
      abort_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      job_active_r    <= 1'b0;
      half_r          <= '0;
      prologue_r      <= '0;
      period_r        <= '0;
      cycle_r         <= '0;
      gap_r           <= '0;
      abort_pending_r <= 1'b0;
      hd_free_r       <= (HD_LINE_W + 1)'(HD_LINES);
      hd_head_r       <= '0;
      drain_used_r    <= '0;
    end else begin
      state_r         <= state_nxt;
      job_active_r    <= job_active_nxt;
      half_r          <= half_nxt;
      prologue_r      <= prologue_nxt;
      period_r        <= period_nxt;
      cycle_r         <= cycle_nxt;
      gap_r           <= gap_nxt;
      abort_pending_r <= abort_pending_nxt;
      hd_free_r       <= hd_free_nxt;
      hd_head_r       <= hd_head_nxt;
      drain_used_r    <= drain_used_nxt;
    end
  end

  // context of the decoding job
  always_ff @(posedge i_clk) begin
    if (start) begin
      ctx_r     <= i_ready_ctx;
      hd_base_r <= hd_head_r;
    end
  end

  assign o_ready_pop  = start;
  assign o_ctx        = ctx_r;
  assign o_hd_base    = hd_base_r;
  assign o_dec_active = job_active_r && !(deciding && stop_base);
  assign o_dec_tag    = job_active_r ? ctx_r.job.tag : '0;

  // ===========================================================================
  // Schedule
  // ===========================================================================

  htd_sched_t sched_gen;
  htd_sched_t sched_r   [1:LEAD];

  always_comb begin
    sched_gen = '0;
    if ((state_r == ST_PROLOGUE) || in_run) begin
      sched_gen.active     = 1'b1;
      sched_gen.prologue   = (state_r == ST_PROLOGUE);
      sched_gen.period     = in_run ? period_r : '0;
      sched_gen.cycle      = in_run ? cycle_r : '0;
      sched_gen.bwd_valid  = bwd_slot;
      sched_gen.fwd_valid  = fwd_slot;
      sched_gen.pass       = natural ? PASS_NAT : PASS_INT;
      sched_gen.half       = half_r;
      sched_gen.nwin       = nwin;
      sched_gen.last_pairs = last_pairs;
      sched_gen.p_log2     = ctx_r.job.p_log2;
      sched_gen.scale      = ctx_r.job.desc.scale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= LEAD; i++) begin
        sched_r[i] <= '0;
      end
    end else begin
      sched_r[1] <= sched_gen;
      for (int i = 2; i <= LEAD; i++) begin
        sched_r[i] <= sched_r[i-1];
      end
    end
  end

  assign o_sched_pipe[0] = sched_gen;
  for (genvar i = 1; i <= LEAD; i++) begin : g_pipe
    assign o_sched_pipe[i] = sched_r[i];
  end

  // half-iteration start and the tail vector of its decoder
  sm_vec_t tail_r;

  assign o_half_start = (state_r == ST_PROLOGUE) && (prologue_r == '0);
  assign o_half       = half_r;

  always_ff @(posedge i_clk) begin
    if (o_half_start) begin
      tail_r <= ctx_r.tail[natural?0 : 1];
    end
  end

  assign o_tail = tail_r;

  // ---------------------------------------------------------------------------
  // Write stream
  // ---------------------------------------------------------------------------

  logic      wr_valid_r [WR_DELAY];
  htd_pass_e wr_pass_r  [WR_DELAY];
  logic      crc_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < WR_DELAY; i++) begin
        wr_valid_r[i] <= 1'b0;
        wr_pass_r[i]  <= PASS_NAT;
      end
      crc_step_r <= 1'b0;
    end else begin
      wr_valid_r[0] <= sched_r[LEAD].fwd_valid;
      wr_pass_r[0]  <= sched_r[LEAD].pass;
      for (int i = 1; i < WR_DELAY; i++) begin
        wr_valid_r[i] <= wr_valid_r[i-1];
        wr_pass_r[i]  <= wr_pass_r[i-1];
      end
      crc_step_r <= wr_valid_r[WR_DELAY-1] && (wr_pass_r[WR_DELAY-1] == PASS_NAT);
    end
  end

  assign o_wr_valid = wr_valid_r[WR_DELAY-1];
  assign o_wr_pass  = wr_pass_r[WR_DELAY-1];
  assign o_crc_step = crc_step_r;

  always_comb begin
    o_wr_pipe_busy = fwd_slot || crc_step_r;
    for (int i = 1; i <= LEAD; i++) begin
      o_wr_pipe_busy = o_wr_pipe_busy || sched_r[i].fwd_valid;
    end
    for (int i = 0; i < WR_DELAY; i++) begin
      o_wr_pipe_busy = o_wr_pipe_busy || wr_valid_r[i];
    end
  end

  // ===========================================================================
  // Hand-over
  // ===========================================================================

  logic                llr_free_r;
  logic [LLR_ROW_AW:0] llr_free_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_free_r <= 1'b0;
    end else begin
      llr_free_r <= deciding && stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deciding) begin
      llr_free_rows_r <= ctx_r.llr_rows;
    end
  end

  assign o_llr_free              = llr_free_r;
  assign o_llr_free_rows         = llr_free_rows_r;

  assign o_drain_push            = deciding && stop;
  assign o_drain_rec.job         = ctx_r.job;
  assign o_drain_rec.hd_base     = hd_base_r;
  assign o_drain_rec.halves      = half_r;
  assign o_drain_rec.cause       = cause;
  assign o_drain_rec.framing_err = ctx_r.framing_err;

  // ===========================================================================
  // Cycle counts
  // ===========================================================================

  // Idle cycles at the SISO inputs are counted from every slot on and kept
  // only when the next slot is the first of a job, so the gaps between
  // half-iterations of one job drop out.
  logic        slot;
  logic        first_slot;
  logic        await_first_r;
  logic        waiting;
  logic [31:0] switch_gap_r;
  logic [31:0] starved_gap_r;
  logic [31:0] switch_idle_r;
  logic [31:0] starved_idle_r;
  logic [31:0] decode_count_r;
  logic [31:0] decode_cycles_r;

  function automatic logic [31:0] count_up(input logic [31:0] value);
    return (value == '1) ? value : value + 32'd1;
  endfunction

  assign slot = sched_r[LEAD].bwd_valid || sched_r[LEAD].fwd_valid;
  assign first_slot = slot && (sched_r[LEAD].half == HALF_W'(1))
                   && (sched_r[LEAD].period == '0) && (sched_r[LEAD].cycle == '0);
  assign waiting = i_ready_valid || await_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      await_first_r   <= 1'b0;
      switch_gap_r    <= '0;
      starved_gap_r   <= '0;
      switch_idle_r   <= '0;
      starved_idle_r  <= '0;
      decode_count_r  <= '0;
      decode_cycles_r <= '0;
    end else begin
      if (start) begin
        await_first_r <= 1'b1;
      end else if (first_slot) begin
        await_first_r <= 1'b0;
      end

      if (slot) begin
        switch_gap_r  <= '0;
        starved_gap_r <= '0;
      end else if (waiting) begin
        switch_gap_r <= count_up(switch_gap_r);
      end else begin
        starved_gap_r <= count_up(starved_gap_r);
      end

      if (first_slot) begin
        switch_idle_r  <= switch_gap_r;
        starved_idle_r <= starved_gap_r;
      end

      decode_count_r <= start ? 32'd1 : count_up(decode_count_r);
      if (deciding && stop) begin
        decode_cycles_r <= decode_count_r;
      end
    end
  end

  assign o_switch_idle   = switch_idle_r;
  assign o_starved_idle  = starved_idle_r;
  assign o_decode_cycles = decode_cycles_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pop_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready_pop |-> i_ready_valid)
  else $error("htd_iter_ctrl: pop of an empty loaded queue");

  a_lines_never_overallocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hd_free_r <= (HD_LINE_W + 1)'(HD_LINES))
  else $error("htd_iter_ctrl: %0d free hard-decision lines of %0d", hd_free_r, HD_LINES);

  a_lines_allocated_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((HD_LINE_W + 1)'(i_ready_ctx.job.nwin) <= hd_free_r))
  else $error("htd_iter_ctrl: job started without its hard-decision lines");

  a_lines_freed_when_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hd_free |-> ((LINE_SUM_W + 1)'(hd_free_r) + (LINE_SUM_W + 1)'(i_hd_free_lines)
                   <= (LINE_SUM_W + 1)'(HD_LINES)))
  else $error("htd_iter_ctrl: more hard-decision lines freed than allocated");

  a_drain_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_used_r <= DRAIN_W'(DRAIN_DEPTH))
  else $error("htd_iter_ctrl: drain slots over-committed");

  a_drain_pop_of_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_pop |-> (drain_used_r != '0))
  else $error("htd_iter_ctrl: drain pop without a record");

  a_hand_over_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_push |-> !o_wr_pipe_busy)
  else $error("htd_iter_ctrl: job handed over with writes in flight");

  a_one_job_in_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> !job_active_r || (deciding && stop))
  else $error("htd_iter_ctrl: job started while another decodes");

  a_job_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (i_ready_ctx.job.nwin != '0) && (i_ready_ctx.job.last_pairs != '0)
              && (i_ready_ctx.job.last_pairs <= PAIRS_W'(WIN_PAIRS))
              && (32'(i_ready_ctx.job.nwin) <= HD_LINES)
              && (i_ready_ctx.job.desc.iter_limit != '0))
  else $error("htd_iter_ctrl: loaded context with an impossible shape");

  a_stop_only_when_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> job_active_r)
  else $error("htd_iter_ctrl: schedule running without a job");
`endif

endmodule
