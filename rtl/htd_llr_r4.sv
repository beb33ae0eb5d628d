// -----------------------------------------------------------------------------
// htd_llr_r4.sv : radix-4 a-posteriori LLR unit
// -----------------------------------------------------------------------------

module htd_llr_r4
  import htd_pkg::*;
#(
  localparam int GAMMA_W  = V_W + 2,
  localparam int BRANCHES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                                i_valid,
  input sm_vec_t                             i_alpha,
  input sm_vec_t                             i_beta,
  input logic    [BRANCHES-1:0][GAMMA_W-1:0] i_gamma,

  output logic       o_valid,
  output lam_t [1:0] o_lambda
);

  localparam int HYPOTHESES = 4;
  localparam int SUM_W = LAM_W;
  localparam int DIFF_W = LAM_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  // ===========================================================================
  // Trellis
  // ===========================================================================

  function automatic int next_state(input int state, input int u);
    int a;
    a = u ^ ((state >> 1) & 1) ^ (state & 1);
    return (a << 2) | (state >> 1);
  endfunction

  function automatic int parity(input int state, input int u);
    return u ^ ((state >> 2) & 1) ^ ((state >> 1) & 1);
  endfunction

  function automatic int pair_next(input int state, input int hypothesis);
    return next_state(next_state(state, hypothesis >> 1), hypothesis & 1);
  endfunction

  function automatic int pair_branch(input int state, input int hypothesis);
    int u1;
    int u2;
    u1 = hypothesis >> 1;
    u2 = hypothesis & 1;
    return (u1 << 3) | (parity(state, u1) << 2) | (u2 << 1) | parity(next_state(state, u1), u2);
  endfunction

  function automatic sum_t larger(input sum_t a, input sum_t b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  localparam int STAGES = 4;

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // ===========================================================================
  // Normalisation and transition sums
  // ===========================================================================

  // Only differences between metrics are meaningful modulo 1024, and they
  // read correctly as signed values because the spread stays below 512.
  sm_vec_t alpha_norm;
  sm_vec_t beta_norm;

  always_comb begin
    for (int s = 0; s < NSTATE; s++) begin
      alpha_norm[s] = i_alpha[s] - i_alpha[0];
      beta_norm[s]  = i_beta[s] - i_beta[0];
    end
  end

  sum_t [HYPOTHESES-1:0][NSTATE-1:0] path_nxt;
  sum_t [HYPOTHESES-1:0][NSTATE-1:0] path_r;

  for (genvar h = 0; h < HYPOTHESES; h++) begin : g_hypothesis
    for (genvar s = 0; s < NSTATE; s++) begin : g_state
      sum_t alpha_term;
      sum_t gamma_term;
      sum_t beta_term;

      assign alpha_term     = SUM_W'($signed(alpha_norm[s]));
      assign gamma_term     = SUM_W'($signed(i_gamma[pair_branch(s, h)]));
      assign beta_term      = SUM_W'($signed(beta_norm[pair_next(s, h)]));
      assign path_nxt[h][s] = alpha_term + gamma_term + beta_term;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      path_r <= path_nxt;
    end
  end

  // ===========================================================================
  // Maximum per hypothesis
  // ===========================================================================

  sum_t [HYPOTHESES-1:0][1:0] partial_nxt;
  sum_t [HYPOTHESES-1:0][1:0] partial_r;

  always_comb begin
    for (int h = 0; h < HYPOTHESES; h++) begin
      for (int half = 0; half < 2; half++) begin
        sum_t low;
        sum_t high;

        low                  = larger(path_r[h][4*half], path_r[h][4*half+1]);
        high                 = larger(path_r[h][4*half+2], path_r[h][4*half+3]);
        partial_nxt[h][half] = larger(low, high);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      partial_r <= partial_nxt;
    end
  end

  // Hypotheses are indexed {u1, u2}; bit 0 of the pair is decided by u1,
  // bit 1 by u2.
  sum_t [HYPOTHESES-1:0] best;
  sum_t [           3:0] side_nxt;
  sum_t [           3:0] side_r;

  always_comb begin
    for (int h = 0; h < HYPOTHESES; h++) begin
      best[h] = larger(partial_r[h][0], partial_r[h][1]);
    end
    side_nxt[0] = larger(best[0], best[1]);
    side_nxt[1] = larger(best[2], best[3]);
    side_nxt[2] = larger(best[0], best[2]);
    side_nxt[3] = larger(best[1], best[3]);
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      side_r <= side_nxt;
    end
  end

  // ===========================================================================
  // A-posteriori LLRs
  // ===========================================================================

  logic signed [DIFF_W-1:0] lambda_wide[2];
  lam_t        [       1:0] lambda_r;

  assign lambda_wide[0] = DIFF_W'(side_r[0]) - DIFF_W'(side_r[1]);
  assign lambda_wide[1] = DIFF_W'(side_r[2]) - DIFF_W'(side_r[3]);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      lambda_r[0] <= LAM_W'(lambda_wide[0]);
      lambda_r[1] <= LAM_W'(lambda_wide[1]);
    end
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_lambda = lambda_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  /* verilator coverage_off */  // assertions only, whose checks fail only on a metric out of range
  localparam int HALF_MODULUS = 1 << (SM_W - 1);

  function automatic int spread(input sm_vec_t norm);
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int s = 0; s < NSTATE; s++) begin
      if (int'($signed(norm[s])) < low) low = int'($signed(norm[s]));
      if (int'($signed(norm[s])) > high) high = int'($signed(norm[s]));
    end
    return high - low;
  endfunction

  function automatic logic in_range(input sm_vec_t norm);
    logic result;
    result = 1'b1;
    for (int s = 0; s < NSTATE; s++) begin
      if (int'($signed(norm[s])) == -HALF_MODULUS) result = 1'b0;
    end
    return result;
  endfunction

  logic       alpha_ok;
  logic       beta_ok;
  int         alpha_spread;
  int         beta_spread;
  logic [1:0] lambda_fits;

  always_comb begin
    alpha_spread = spread(alpha_norm);
    beta_spread  = spread(beta_norm);
    alpha_ok     = in_range(alpha_norm) && (alpha_spread < HALF_MODULUS);
    beta_ok      = in_range(beta_norm) && (beta_spread < HALF_MODULUS);
    for (int i = 0; i < 2; i++) begin
      lambda_fits[i] = lambda_wide[i][DIFF_W-1] == lambda_wide[i][DIFF_W-2];
    end
  end

  // A normalised metric at -512 or a spread past 511 means the true
  // difference wrapped and the signed reading is wrong.
  a_alpha_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> alpha_ok)
  else $error("htd_llr_r4: normalised alpha out of range (spread %0d)", alpha_spread);

  a_beta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> beta_ok)
  else $error("htd_llr_r4: normalised beta out of range (spread %0d)", beta_spread);

  a_lambda_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> (&lambda_fits))
  else
    $error(
        "htd_llr_r4: Lambda %0d %0d does not fit %0d bits", lambda_wide[0], lambda_wide[1], LAM_W
    );
  /* verilator coverage_on */
`endif

endmodule
