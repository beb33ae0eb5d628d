// -----------------------------------------------------------------------------
// htd_acs_r4.sv : radix-4 modulo add-compare-select step
// -----------------------------------------------------------------------------

module htd_acs_r4
  import htd_pkg::*;
#(
  parameter  bit FORWARD  = 1'b1,
  localparam int GAMMA_W  = V_W + 2,
  localparam int BRANCHES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                                i_step,
  input logic                                i_load,
  input sm_vec_t                             i_init,
  input logic    [BRANCHES-1:0][GAMMA_W-1:0] i_gamma,

  output sm_vec_t o_metric,
  output sm_vec_t o_next
);

  localparam int EDGES = 4;
  localparam int CAND_SPREAD_MAX = 470;

  // ===========================================================================
  // Trellis
  // ===========================================================================

  // State {s1, s2, s3} holds a(k-1), a(k-2), a(k-3).
  function automatic int next_state(input int state, input int u);
    int a;
    a = u ^ ((state >> 1) & 1) ^ (state & 1);
    return (a << 2) | (state >> 1);
  endfunction

  function automatic int parity(input int state, input int u);
    return u ^ ((state >> 2) & 1) ^ ((state >> 1) & 1);
  endfunction

  function automatic int pair_next(input int state, input int u1, input int u2);
    return next_state(next_state(state, u1), u2);
  endfunction

  function automatic int pair_branch(input int state, input int u1, input int u2);
    return (u1 << 3) | (parity(state, u1) << 2) | (u2 << 1) | parity(next_state(state, u1), u2);
  endfunction

  // Edge e entering the metric of state x: the forward recursion gathers the
  // four predecessors of x, the backward one the four successors.
  function automatic int edge_state(input int x, input int e);
    int found;
    int result;
    found  = 0;
    result = 0;
    if (FORWARD) begin
      for (int state = 0; state < NSTATE; state++) begin
        for (int u = 0; u < EDGES; u++) begin
          if (pair_next(state, u >> 1, u & 1) == x) begin
            if (found == e) begin
              result = state;
            end
            found++;
          end
        end
      end
    end else begin
      result = pair_next(x, e >> 1, e & 1);
    end
    return result;
  endfunction

  function automatic int edge_branch(input int x, input int e);
    int found;
    int result;
    found  = 0;
    result = 0;
    if (FORWARD) begin
      for (int state = 0; state < NSTATE; state++) begin
        for (int u = 0; u < EDGES; u++) begin
          if (pair_next(state, u >> 1, u & 1) == x) begin
            if (found == e) begin
              result = pair_branch(state, u >> 1, u & 1);
            end
            found++;
          end
        end
      end
    end else begin
      result = pair_branch(x, e >> 1, e & 1);
    end
    return result;
  endfunction

  // ===========================================================================
  // Add, compare, select
  // ===========================================================================

  sm_vec_t metric_r;
  sm_vec_t metric_nxt;

  for (genvar x = 0; x < NSTATE; x++) begin : g_state
    logic [EDGES-1:0][SM_W-1:0] source;
    logic [EDGES-1:0][SM_W-1:0] branch;
    logic [EDGES-1:0][SM_W-1:0] candidate;
    logic [EDGES-1:0]           winner;
    logic [ SM_W-1:0]           selected;

    for (genvar e = 0; e < EDGES; e++) begin : g_edge
      assign source[e]    = metric_r[edge_state(x, e)];
      assign branch[e]    = SM_W'($signed(i_gamma[edge_branch(x, e)]));
      assign candidate[e] = source[e] + branch[e];
    end

    // All six pairs are compared at once, so the select needs no second
    // compare level.
    logic [SM_W-1:0] difference_01;
    logic [SM_W-1:0] difference_02;
    logic [SM_W-1:0] difference_03;
    logic [SM_W-1:0] difference_12;
    logic [SM_W-1:0] difference_13;
    logic [SM_W-1:0] difference_23;
    logic            ge_01;
    logic            ge_02;
    logic            ge_03;
    logic            ge_12;
    logic            ge_13;
    logic            ge_23;

    assign difference_01 = candidate[0] - candidate[1];
    assign difference_02 = candidate[0] - candidate[2];
    assign difference_03 = candidate[0] - candidate[3];
    assign difference_12 = candidate[1] - candidate[2];
    assign difference_13 = candidate[1] - candidate[3];
    assign difference_23 = candidate[2] - candidate[3];

    assign ge_01         = !difference_01[SM_W-1];
    assign ge_02         = !difference_02[SM_W-1];
    assign ge_03         = !difference_03[SM_W-1];
    assign ge_12         = !difference_12[SM_W-1];
    assign ge_13         = !difference_13[SM_W-1];
    assign ge_23         = !difference_23[SM_W-1];

    // Ties go to the lower edge, which picks the same metric value.
    assign winner[0]     = ge_01 && ge_02 && ge_03;
    assign winner[1]     = !ge_01 && ge_12 && ge_13;
    assign winner[2]     = !ge_02 && !ge_12 && ge_23;
    assign winner[3]     = !ge_03 && !ge_13 && !ge_23;

    always_comb begin
      selected = '0;
      for (int e = 0; e < EDGES; e++) begin
        selected = selected | ({SM_W{winner[e]}} & candidate[e]);
      end
    end

    assign o_next[x] = selected;
  end

  // ===========================================================================
  // Metric register
  // ===========================================================================

  always_comb begin
    metric_nxt = metric_r;
    if (i_load) begin
      metric_nxt = i_init;
    end else if (i_step) begin
      metric_nxt = o_next;
    end
  end

  always_ff @(posedge i_clk) begin
    metric_r <= metric_nxt;
  end

  assign o_metric = metric_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar x = 0; x < NSTATE; x++) begin : g_check
    for (genvar i = 0; i < EDGES; i++) begin : g_first
      for (genvar j = i + 1; j < EDGES; j++) begin : g_second
        logic [SM_W-1:0] gap;
        int              gap_value;

        assign gap       = g_state[x].candidate[i] - g_state[x].candidate[j];
        assign gap_value = int'($signed(gap));

        // Candidates must sit within half the modulus, or the modulo order
        // is no longer transitive and the maximum is ambiguous.
        a_candidate_spread :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_step |-> (gap_value <= CAND_SPREAD_MAX && gap_value >= -CAND_SPREAD_MAX))
        else
          $error("htd_acs_r4: state %0d candidates %0d and %0d differ by %0d", x, i, j, gap_value);
      end
    end

    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> $onehot(g_state[x].winner))
    else $error("htd_acs_r4: state %0d has winners %b", x, g_state[x].winner);
  end
`endif

endmodule
