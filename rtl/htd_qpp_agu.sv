// -----------------------------------------------------------------------------
// htd_qpp_agu.sv : QPP address recursions for the a-priori streams
// -----------------------------------------------------------------------------

module htd_qpp_agu
  import htd_pkg::*;
#(
  localparam int TERM_W = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // job parameters, stable while the job decodes
  input logic [     K_W-1:0] i_f1,
  input logic [     K_W-1:0] i_f2,
  input logic [     L_W-1:0] i_l,
  input logic [P_LOG2_W-1:0] i_p_log2,
  input logic [  NWIN_W-1:0] i_nwin,
  input logic [ PAIRS_W-1:0] i_last_pairs,

  // half-iteration start, generator time
  input logic              i_half_start,
  input logic [HALF_W-1:0] i_half,

  // read stream, address stage
  /* verilator lint_off UNUSEDSIGNAL */  // only the slot fields are needed here
  input  htd_sched_t               i_rd_sched,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                     o_rd_valid,
  output logic                     o_rd_natural,
  output logic                     o_rd_skip,
  output logic       [APRI_AW-1:0] o_rd_pair,
  output logic       [ BANK_W-1:0] o_rd_bank   [2],
  output logic       [    L_W-1:0] o_rd_offset [2],

  // write stream, address stage
  input  logic                    i_wr_valid,
  input  htd_pass_e               i_wr_pass,
  output logic                    o_wr_valid,
  output logic                    o_wr_natural,
  output logic      [APRI_AW-1:0] o_wr_pair,
  output logic      [ BANK_W-1:0] o_wr_bank   [2],
  output logic      [    L_W-1:0] o_wr_offset [2],

  // per-SISO bank-term constants
  output logic [TERM_W-1:0] o_term_base[P_MAX],
  output logic [       2:0] o_term_f2,

  output logic o_ready
);

  localparam int DIV_STEPS = BANK_W;
  localparam int ARITH_OPS = 7;
  localparam int WALK_LEN = WIN_PAIRS + 1;
  localparam int WIDE_W = K_W + 1;
  localparam int OFFSET_SUM = L_W + 1;

  // ===========================================================================
  // Mixed-radix arithmetic modulo K
  // ===========================================================================

  // A position modulo K = P * L is kept as (bank, offset) with offset < L, so
  // the bank falls out without a divider.
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [L_W-1:0]    offset;
  } mixed_t;

  // pi_* hold Pi(x) and Pi(x+1) for an even x; diff_* hold the first
  // difference towards the next pair (up) or from the previous pair (down)
  typedef struct packed {
    mixed_t pi_even;
    mixed_t pi_odd;
    mixed_t diff_even;
    mixed_t diff_odd;
  } qpp_state_t;

  logic [BANK_W-1:0] bank_mask;

  assign bank_mask = BANK_W'((1 << i_p_log2) - 1);

  function automatic mixed_t mixed_add(input mixed_t a, input mixed_t b, input logic [L_W-1:0] l,
                                       input logic [BANK_W-1:0] mask);
    logic   [OFFSET_SUM-1:0] sum;
    logic   [OFFSET_SUM-1:0] reduced;
    logic                    carry;
    mixed_t                  result;
    sum           = {1'b0, a.offset} + {1'b0, b.offset};
    reduced       = sum - {1'b0, l};
    carry         = !reduced[OFFSET_SUM-1];
    result.offset = carry ? reduced[L_W-1:0] : sum[L_W-1:0];
    result.bank   = (a.bank + b.bank + BANK_W'(carry)) & mask;
    return result;
  endfunction

  function automatic mixed_t mixed_sub(input mixed_t a, input mixed_t b, input logic [L_W-1:0] l,
                                       input logic [BANK_W-1:0] mask);
    logic   [OFFSET_SUM-1:0] diff;
    logic   [       L_W-1:0] wrapped;
    logic                    borrow;
    mixed_t                  result;
    diff          = {1'b0, a.offset} - {1'b0, b.offset};
    wrapped       = diff[L_W-1:0] + l;
    borrow        = diff[OFFSET_SUM-1];
    result.offset = borrow ? wrapped : diff[L_W-1:0];
    result.bank   = (a.bank - b.bank - BANK_W'(borrow)) & mask;
    return result;
  endfunction

  // ===========================================================================
  // Set-up sequencer
  // ===========================================================================

  typedef enum logic [2:0] {
    AGU_IDLE,
    AGU_DIVIDE,
    AGU_ARITH,
    AGU_WALK,
    AGU_READY
  } agu_state_e;

  agu_state_e       state_r;
  agu_state_e       state_nxt;
  logic       [2:0] step_r;
  logic       [2:0] step_nxt;
  logic       [4:0] walk_r;
  logic       [4:0] walk_nxt;
  logic             setup_job;
  logic             setup_walk;

  assign setup_job  = i_half_start && (i_half == HALF_W'(1));
  assign setup_walk = i_half_start && i_half[0] && (i_half != HALF_W'(1));

  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    walk_nxt  = walk_r;
    if (setup_job) begin
      state_nxt = AGU_DIVIDE;
      step_nxt  = 3'(DIV_STEPS - 1);
    end else if (setup_walk) begin
      state_nxt = AGU_WALK;
      walk_nxt  = '0;
    end else begin
      unique case (state_r)
        AGU_DIVIDE: begin
          step_nxt = step_r - 3'd1;
          if (step_r == '0) begin
            state_nxt = AGU_ARITH;
            step_nxt  = '0;
          end
        end
        AGU_ARITH: begin
          step_nxt = step_r + 3'd1;
          if (step_r == 3'(ARITH_OPS - 1)) begin
            state_nxt = AGU_WALK;
            walk_nxt  = '0;
          end
        end
        AGU_WALK: begin
          walk_nxt = walk_r + 5'd1;
          if (walk_r == 5'(WALK_LEN - 1)) begin
            state_nxt = AGU_READY;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AGU_IDLE;
      step_r  <= '0;
      walk_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
      walk_r  <= walk_nxt;
    end
  end

  assign o_ready = (state_r == AGU_READY);

  // ---------------------------------------------------------------------------
  // Coefficients into mixed radix
  // ---------------------------------------------------------------------------

  // Restoring division by L << i, most significant quotient bit first. The
  // quotient is below P because f1 and f2 are below K, so one
  // compare-and-subtract step per bank bit suffices.
  logic [   K_W-1:0] rem_f1_r;
  logic [   K_W-1:0] rem_f2_r;
  logic [BANK_W-1:0] quo_f1_r;
  logic [BANK_W-1:0] quo_f2_r;
  logic [WIDE_W-1:0] divisor;
  logic              take_f1;
  logic              take_f2;

  assign divisor = WIDE_W'(i_l) << step_r;
  assign take_f1 = ({1'b0, rem_f1_r} >= divisor);
  assign take_f2 = ({1'b0, rem_f2_r} >= divisor);

  always_ff @(posedge i_clk) begin
    if (setup_job) begin
      rem_f1_r <= i_f1;
      rem_f2_r <= i_f2;
      quo_f1_r <= '0;
      quo_f2_r <= '0;
    end else if (state_r == AGU_DIVIDE) begin
      quo_f1_r <= BANK_W'({quo_f1_r, take_f1});
      quo_f2_r <= BANK_W'({quo_f2_r, take_f2});
      if (take_f1) begin
        rem_f1_r <= K_W'({1'b0, rem_f1_r} - divisor);
      end
      if (take_f2) begin
        rem_f2_r <= K_W'({1'b0, rem_f2_r} - divisor);
      end
    end
  end

  mixed_t f1_mixed;
  mixed_t f2_mixed;

  assign f1_mixed = '{bank: quo_f1_r, offset: L_W'(rem_f1_r)};
  assign f2_mixed = '{bank: quo_f2_r, offset: L_W'(rem_f2_r)};

  // ---------------------------------------------------------------------------
  // Job constants, one shared adder
  // ---------------------------------------------------------------------------

  mixed_t     two_f1_r;
  mixed_t     four_f2_r;
  mixed_t     eight_f2_r;
  qpp_state_t start_r;
  mixed_t     arith_a;
  mixed_t     arith_b;
  mixed_t     arith_sum;

  // start_r is the up state at pair 0: Pi(0) = 0, Pi(1) = f1 + f2,
  // Pi(2) - Pi(0) = 2 f1 + 4 f2 and Pi(3) - Pi(1) = 2 f1 + 8 f2
  always_comb begin
    unique case (step_r)
      3'd0: begin
        arith_a = f1_mixed;
        arith_b = f1_mixed;
      end
      3'd1: begin
        arith_a = f2_mixed;
        arith_b = f2_mixed;
      end
      3'd2: begin
        arith_a = four_f2_r;
        arith_b = four_f2_r;
      end
      3'd3: begin
        arith_a = four_f2_r;
        arith_b = four_f2_r;
      end
      3'd4: begin
        arith_a = f1_mixed;
        arith_b = f2_mixed;
      end
      3'd5: begin
        arith_a = two_f1_r;
        arith_b = four_f2_r;
      end
      default: begin
        arith_a = start_r.diff_even;
        arith_b = four_f2_r;
      end
    endcase
  end

  assign arith_sum = mixed_add(arith_a, arith_b, i_l, bank_mask);

  always_ff @(posedge i_clk) begin
    if (state_r == AGU_ARITH) begin
      unique case (step_r)
        3'd0:    two_f1_r <= arith_sum;
        3'd1:    four_f2_r <= arith_sum;
        3'd2:    four_f2_r <= arith_sum;
        3'd3:    eight_f2_r <= arith_sum;
        3'd4:    start_r.pi_odd <= arith_sum;
        3'd5:    start_r.diff_even <= arith_sum;
        default: start_r.diff_odd <= arith_sum;
      endcase
      start_r.pi_even <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank-term constants
  // ---------------------------------------------------------------------------

  // SISO t adds t * (f1 + 2 f2 x + f2 t L) to the bank of Pi(x); the parts that
  // do not depend on x are fixed per job and kept modulo 16.
  logic [TERM_W-1:0] f2_l_mod;
  logic [TERM_W-1:0] term_base_r[P_MAX];
  logic [       2:0] term_f2_r;

  assign f2_l_mod = TERM_W'(i_f2[TERM_W-1:0] * i_l[TERM_W-1:0]);

  for (genvar t = 0; t < P_MAX; t++) begin : g_term
    always_ff @(posedge i_clk) begin
      if (setup_job) begin
        term_base_r[t] <= TERM_W'(i_f1[TERM_W-1:0] + TERM_W'(t) * f2_l_mod);
      end
    end
    assign o_term_base[t] = term_base_r[t];
  end

  always_ff @(posedge i_clk) begin
    if (setup_job) begin
      term_f2_r <= i_f2[2:0];
    end
  end

  assign o_term_f2 = term_f2_r;

  // ===========================================================================
  // Recursions
  // ===========================================================================

  function automatic qpp_state_t step_up(input qpp_state_t s, input mixed_t second,
                                         input logic [L_W-1:0] l, input logic [BANK_W-1:0] mask);
    qpp_state_t r;
    r.pi_even   = mixed_add(s.pi_even, s.diff_even, l, mask);
    r.pi_odd    = mixed_add(s.pi_odd, s.diff_odd, l, mask);
    r.diff_even = mixed_add(s.diff_even, second, l, mask);
    r.diff_odd  = mixed_add(s.diff_odd, second, l, mask);
    return r;
  endfunction

  function automatic qpp_state_t step_down(input qpp_state_t s, input mixed_t second,
                                           input logic [L_W-1:0] l, input logic [BANK_W-1:0] mask);
    qpp_state_t r;
    r.pi_even   = mixed_sub(s.pi_even, s.diff_even, l, mask);
    r.pi_odd    = mixed_sub(s.pi_odd, s.diff_odd, l, mask);
    r.diff_even = mixed_sub(s.diff_even, second, l, mask);
    r.diff_odd  = mixed_sub(s.diff_odd, second, l, mask);
    return r;
  endfunction

  // An up state at x turns into a down state at x: the difference from the
  // previous pair is the next one less the second difference.
  function automatic qpp_state_t up_to_down(input qpp_state_t s, input mixed_t second,
                                            input logic [L_W-1:0] l, input logic [BANK_W-1:0] mask);
    qpp_state_t r;
    r.pi_even   = s.pi_even;
    r.pi_odd    = s.pi_odd;
    r.diff_even = mixed_sub(s.diff_even, second, l, mask);
    r.diff_odd  = mixed_sub(s.diff_odd, second, l, mask);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Read stream
  // ---------------------------------------------------------------------------

  // down_r walks the current window from its top pair to pair 0 while ahead_r
  // climbs the next window, so the top of window w+1 is ready when window w
  // ends. Both are primed with the top of window 0 and pair 16 by the walk.
  qpp_state_t               down_r;
  qpp_state_t               ahead_r;
  logic                     rd_run;
  logic                     rd_has_next;
  logic       [PAIRS_W-1:0] rd_next_top;
  logic                     ahead_step;
  logic                     window_turn;

  assign rd_run = i_rd_sched.active && !i_rd_sched.prologue && (i_rd_sched.pass == PASS_INT);
  assign rd_has_next = (PERIOD_W'(i_rd_sched.period) + PERIOD_W'(1)) < PERIOD_W'(i_nwin);
  assign rd_next_top = ((PERIOD_W'(i_rd_sched.period) + PERIOD_W'(2)) == PERIOD_W'(i_nwin))
                     ? i_last_pairs - PAIRS_W'(1) : PAIRS_W'(WIN_PAIRS - 1);
  assign ahead_step = rd_run && rd_has_next && (PAIRS_W'(i_rd_sched.cycle) < rd_next_top);
  assign window_turn = rd_run && rd_has_next && (i_rd_sched.cycle == CYCLE_W'(WIN_PAIRS - 1));

  always_ff @(posedge i_clk) begin
    if (state_r == AGU_WALK) begin
      if (walk_r == '0) begin
        ahead_r <= start_r;
      end else begin
        ahead_r <= step_up(ahead_r, eight_f2_r, i_l, bank_mask);
      end
      if (walk_r == 5'(WALK_LEN - 1)) begin
        down_r <= up_to_down(ahead_r, eight_f2_r, i_l, bank_mask);
      end
    end else begin
      if (ahead_step || window_turn) begin
        ahead_r <= step_up(ahead_r, eight_f2_r, i_l, bank_mask);
      end
      if (window_turn) begin
        down_r <= up_to_down(ahead_r, eight_f2_r, i_l, bank_mask);
      end else if (rd_run && i_rd_sched.bwd_valid) begin
        down_r <= step_down(down_r, eight_f2_r, i_l, bank_mask);
      end
    end
  end

  assign o_rd_valid     = i_rd_sched.bwd_valid;
  assign o_rd_natural   = (i_rd_sched.pass == PASS_NAT);
  assign o_rd_skip      = (i_rd_sched.half == HALF_W'(1));
  assign o_rd_pair      = APRI_AW'({i_rd_sched.period, ~i_rd_sched.cycle});
  assign o_rd_bank[0]   = down_r.pi_even.bank;
  assign o_rd_bank[1]   = down_r.pi_odd.bank;
  assign o_rd_offset[0] = down_r.pi_even.offset;
  assign o_rd_offset[1] = down_r.pi_odd.offset;

  // ---------------------------------------------------------------------------
  // Write stream
  // ---------------------------------------------------------------------------

  qpp_state_t               write_r;
  logic       [APRI_AW-1:0] write_pair_r;

  always_ff @(posedge i_clk) begin
    if (i_half_start) begin
      write_r <= start_r;
    end else if (i_wr_valid && (i_wr_pass == PASS_INT)) begin
      write_r <= step_up(write_r, eight_f2_r, i_l, bank_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pair_r <= '0;
    end else if (i_half_start) begin
      write_pair_r <= '0;
    end else if (i_wr_valid) begin
      write_pair_r <= write_pair_r + APRI_AW'(1);
    end
  end

  assign o_wr_valid     = i_wr_valid;
  assign o_wr_natural   = (i_wr_pass == PASS_NAT);
  assign o_wr_pair      = write_pair_r;
  assign o_wr_bank[0]   = write_r.pi_even.bank;
  assign o_wr_bank[1]   = write_r.pi_odd.bank;
  assign o_wr_offset[0] = write_r.pi_even.offset;
  assign o_wr_offset[1] = write_r.pi_odd.offset;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ready_for_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_run |-> o_ready)
  else $error("htd_qpp_agu: interleaved read before the set-up finished");

  a_walk_not_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == AGU_WALK) |-> !rd_run)
  else $error("htd_qpp_agu: set-up walk overlaps an interleaved pass");

  a_offsets_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_run && i_rd_sched.bwd_valid |->
      (down_r.pi_even.offset < i_l) && (down_r.pi_odd.offset < i_l))
  else $error("htd_qpp_agu: read offset beyond the segment");

  a_parity_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_run && i_rd_sched.bwd_valid |->
      !down_r.pi_even.offset[0] && down_r.pi_odd.offset[0])
  else $error("htd_qpp_agu: interleaved position lost its parity");
`endif

endmodule
