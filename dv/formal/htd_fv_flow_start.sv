// -----------------------------------------------------------------------------
// htd_fv_flow_start.sv : loaded job to decode start progress harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_flow_start
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // loaded jobs, head held until popped
  input logic     i_ready_valid,
  input htd_ctx_t i_ready_ctx,

  // LLR rows and SISO results, any value
  input logic          [ROW_W-1:0] i_llr_rd_data[P_MAX],
  input htd_siso_out_t             i_siso_out   [P_MAX],

  // output packer: takes the head record and frees its lines in one cycle
  input logic                 i_drain_take,
  input logic                 i_hd_rd_en,
  input logic [   BANK_W-1:0] i_hd_rd_bank,
  input logic [HD_LINE_W-1:0] i_hd_rd_line,

  // abort of the job in decode
  input logic i_abort_req
);

  // A half-iteration takes the prologue, one cycle per pair slot and the
  // gap of five schedule stages, the SISO latency, the crossbar and the
  // write before its stop decision. The longest job is the decode proof's
  // JOB_BOUND, 16 x 73 = 1168 cycles at L_MAX = 64.
  localparam int DECIDE_GAP = 5 + SISO_FWD_LAT + 2;
  localparam int HALF_BOUND = PROLOGUE + WIN_PAIRS * (NWIN_MAX + 1) + DECIDE_GAP;
  localparam int START_BOUND = 2 * ITER_MAX * HALF_BOUND;
  localparam int WAIT_W = $clog2(START_BOUND + 2);
  localparam int DRAIN_AW = $clog2(DRAIN_DEPTH);

  // ===========================================================================
  // Decode core
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // outputs checked by the bound checkers only
  logic                          llr_free;
  logic         [  LLR_ROW_AW:0] llr_free_rows;
  logic                          llr_rd_en;
  logic         [LLR_ROW_AW-1:0] llr_rd_row;
  htd_sched_t                    sched;
  htd_siso_in_t                  siso_in       [P_MAX];
  sm_vec_t                       tail;
  logic         [    WORD_W-1:0] hd_rd_data;
  logic         [          31:0] switch_idle;
  logic         [          31:0] starved_idle;
  logic         [          31:0] decode_cycles;
  logic         [     TAG_W-1:0] dec_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          ready_pop;
  logic                          drain_valid;
  htd_drain_t                    drain;
  logic                          drain_pop;
  logic                          dec_active;
  logic                          abort;

  assign drain_pop = i_drain_take && drain_valid;
  assign abort     = i_abort_req && dec_active;

  htd_dec_core #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_dec (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ready_valid  (i_ready_valid),
    .i_ready_ctx    (i_ready_ctx),
    .o_ready_pop    (ready_pop),
    .o_llr_free     (llr_free),
    .o_llr_free_rows(llr_free_rows),
    .o_llr_rd_en    (llr_rd_en),
    .o_llr_rd_row   (llr_rd_row),
    .i_llr_rd_data  (i_llr_rd_data),
    .o_sched        (sched),
    .o_siso_in      (siso_in),
    .o_tail         (tail),
    .i_siso_out     (i_siso_out),
    .o_drain_valid  (drain_valid),
    .o_drain        (drain),
    .i_drain_ready  (drain_pop),
    .i_hd_rd_en     (i_hd_rd_en),
    .i_hd_rd_bank   (i_hd_rd_bank),
    .i_hd_rd_line   (i_hd_rd_line),
    .o_hd_rd_data   (hd_rd_data),
    .i_hd_free      (drain_pop),
    .i_hd_free_lines((HD_LINE_W + 1)'(drain.job.nwin)),
    .i_abort        (abort),
    .o_dec_active   (dec_active),
    .o_dec_tag      (dec_tag),
    .o_switch_idle  (switch_idle),
    .o_starved_idle (starved_idle),
    .o_decode_cycles(decode_cycles)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic     init_r = 1'b1;
  logic     desc_ok;
  logic     shape_ok;
  logic     held_r;
  htd_job_t held_job_r;

  assign desc_ok  = htd_fv_rules::desc_valid(i_ready_ctx.job.desc, EARLY_STOP_EN);
  assign shape_ok = htd_fv_rules::job_shape_ok(i_ready_ctx.job);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_ready_valid && !ready_pop;
    end
    held_job_r <= i_ready_ctx.job;
  end

  // The loaded queue of ingest holds its head until decode pops it. Rows,
  // tails and CRC seeds stay free.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_valid_job :
  assume property (@(posedge i_clk) !i_ready_valid || (desc_ok && shape_ok));
  u_head_held :
  assume property (@(posedge i_clk)
    !i_rst_n || !held_r || (i_ready_valid && (i_ready_ctx.job == held_job_r)));

  // ===========================================================================
  // Wait of the loaded head
  // ===========================================================================

  // The head counts from the first cycle in which it had room. Nothing but
  // its own start takes lines or drain slots, so that room never goes.
  logic              room;
  logic              room_seen_r;
  logic              waiting;
  logic [WAIT_W-1:0] wait_r;

  // lines of the hard-decision ring and a drain slot for the head
  assign room    = u_dec.u_iter.lines_ok && u_dec.u_iter.slot_ok;
  assign waiting = i_ready_valid && (room || room_seen_r) && !ready_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !waiting) begin
      room_seen_r <= 1'b0;
      wait_r      <= '0;
    end else begin
      room_seen_r <= 1'b1;
      if (wait_r != '1) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Decision measure
  // ===========================================================================

  // Controller states in declaration order
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_PROLOGUE = 2'd1;
  localparam logic [1:0] PHASE_RUN = 2'd2;
  localparam logic [1:0] PHASE_GAP = 2'd3;

  htd_job_t       job;
  logic     [1:0] phase;
  int             run_cycles;
  int             half_cycles;
  int             half_left;
  int             halves_after;
  int             decide_left;
  int             lines_held;

  assign job   = u_dec.u_iter.ctx_r.job;
  assign phase = u_dec.u_iter.state_r;

  // Cycles from now to the last possible stop decision of the job in
  // decode, zero in the decision cycle of its last half-iteration. A
  // half-iteration runs the prologue, one pair slot per cycle and the gap.
  always_comb begin
    run_cycles   = WIN_PAIRS * int'(job.nwin) + int'(job.last_pairs);
    half_cycles  = PROLOGUE + run_cycles + DECIDE_GAP;
    halves_after = 2 * int'(job.desc.iter_limit) - int'(u_dec.u_iter.half_r);
    unique case (phase)
      PHASE_PROLOGUE: begin
        half_left = PROLOGUE - int'(u_dec.u_iter.prologue_r) + run_cycles + DECIDE_GAP - 1;
      end
      PHASE_RUN: begin
        half_left = run_cycles - WIN_PAIRS * int'(u_dec.u_iter.period_r)
                  - int'(u_dec.u_iter.cycle_r) + DECIDE_GAP - 1;
      end
      PHASE_GAP: half_left = int'(u_dec.u_iter.gap_r) - 1;
      default:   half_left = 0;
    endcase
    decide_left = half_left + halves_after * half_cycles;
  end

  // the job in decode is valid and the controller inside its shape
  logic job_ok;
  logic period_ok;
  logic cycle_ok;
  logic phase_ok;

  always_comb begin
    job_ok = htd_fv_rules::desc_valid(job.desc, EARLY_STOP_EN);
    job_ok &= htd_fv_rules::job_shape_ok(job);
    period_ok = (u_dec.u_iter.period_r <= PERIOD_W'(job.nwin));
    if (u_dec.u_iter.period_r == PERIOD_W'(job.nwin)) begin
      cycle_ok = (PAIRS_W'(u_dec.u_iter.cycle_r) < job.last_pairs);
    end else begin
      cycle_ok = (32'(u_dec.u_iter.cycle_r) < WIN_PAIRS);
    end
    phase_ok = job_ok && (u_dec.u_iter.half_r != '0) && (halves_after >= 0);
    if (phase == PHASE_RUN) begin
      phase_ok &= period_ok && cycle_ok;
    end
    if (phase == PHASE_GAP) begin
      phase_ok &= (u_dec.u_iter.gap_r != '0) && (32'(u_dec.u_iter.gap_r) <= DECIDE_GAP);
    end
  end

  // lines held by the job in decode and by the records in the drain queue
  function automatic htd_drain_t drain_entry(input int j);
    logic [DRAIN_AW-1:0] index;
    index = u_dec.u_drain.rd_ptr_r + DRAIN_AW'(j);
    return htd_drain_t'(u_dec.u_drain.u_store.mem_r[index]);
  endfunction

  logic records_ok;

  always_comb begin
    lines_held = u_dec.u_iter.job_active_r ? int'(job.nwin) : 0;
    records_ok = 1'b1;
    for (int j = 0; j < DRAIN_DEPTH; j++) begin
      if (j < int'(u_dec.drain_level)) begin
        lines_held += int'(drain_entry(j).job.nwin);
        records_ok &= (drain_entry(j).job.nwin != '0) && (32'(drain_entry(j).job.nwin) <= NWIN_MAX);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_help_phase"});
    htd_sva_tally::expect_property({scope, ".a_help_room"});
    htd_sva_tally::expect_property({scope, ".a_help_wait"});
    htd_sva_tally::expect_property({scope, ".a_room_kept"});
    htd_sva_tally::expect_property({scope, ".a_start_idle"});
    htd_sva_tally::expect_property({scope, ".a_start_bound"});
    htd_sva_tally::expect_property({scope, ".s_room_kept"});
    htd_sva_tally::expect_property({scope, ".s_start_idle"});
    htd_sva_tally::expect_property({scope, ".s_start_bound"});
    $display("%s: start bound %0d cycles once the drain has room", scope, START_BOUND);
  end
`endif

  // Helper invariants: the controller runs inside the shape of its job,
  // and the lines and drain slots in use are those of the job in decode
  // and of the records not yet taken by the packer.
  a_help_phase :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n
    || ((u_dec.u_iter.job_active_r == (phase != PHASE_IDLE)) && ((phase == PHASE_IDLE) || phase_ok)))
    `HTD_FV_COUNT(".a_help_phase");
  a_help_room :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n
    || ((32'(u_dec.u_iter.drain_used_r) <= DRAIN_DEPTH) && records_ok
        && (32'(u_dec.u_iter.drain_used_r) == 32'(u_dec.drain_level) + 32'(u_dec.u_iter.job_active_r))
        && (int'(u_dec.u_iter.hd_free_r) + lines_held == HD_LINES)
        && (u_dec.u_drain.wr_ptr_r == u_dec.u_drain.rd_ptr_r + DRAIN_AW'(u_dec.drain_level))))
    `HTD_FV_COUNT(".a_help_room");

  // the head has waited no longer than the job in decode has left to run
  a_help_wait :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !u_dec.u_iter.job_active_r
    || (int'(wait_r) + decide_left < START_BOUND))
    `HTD_FV_COUNT(".a_help_wait");

  // once the head had room it keeps it until it starts
  a_room_kept :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !room_seen_r || !i_ready_valid || room)
    `HTD_FV_COUNT(".a_room_kept");

  // an idle decoder starts a head with room at once
  a_start_idle :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || !(i_ready_valid && room && (phase == PHASE_IDLE)) || ready_pop)
    `HTD_FV_COUNT(".a_start_idle");

  // once the drain has room, the head starts within START_BOUND cycles
  a_start_bound :
  assert property (@(posedge i_clk) init_r || (32'(wait_r) <= START_BOUND))
    `HTD_FV_COUNT(".a_start_bound");

  // The assumptions leave a start after a wait with room possible.
  c_start_after_wait :
  cover property (@(posedge i_clk) !init_r && i_rst_n && ready_pop && (wait_r != '0));

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_room_kept :
  assert property (i_ready_valid && room && !ready_pop |=> room)
  else htd_sva_tally::fail({scope, ".s_room_kept"});
  c_room_kept :
  cover property (i_ready_valid && room && !ready_pop) htd_sva_tally::hit({scope, ".s_room_kept"});

  s_start_idle :
  assert property (i_ready_valid && room && (phase == PHASE_IDLE) |-> ready_pop)
  else htd_sva_tally::fail({scope, ".s_start_idle"});
  c_start_idle :
  cover property (i_ready_valid && room && (phase == PHASE_IDLE))
    htd_sva_tally::hit({scope, ".s_start_idle"});

  s_start_bound :
  assert property (i_ready_valid && room && !room_seen_r |-> ##[0:START_BOUND] ready_pop)
  else htd_sva_tally::fail({scope, ".s_start_bound"});
  c_start_bound :
  cover property (i_ready_valid && room && !room_seen_r && !ready_pop)
    htd_sva_tally::hit({scope, ".s_start_bound"});
`endif

endmodule
