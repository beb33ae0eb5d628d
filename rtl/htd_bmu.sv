// -----------------------------------------------------------------------------
// htd_bmu.sv : radix-4 branch metric unit
// -----------------------------------------------------------------------------

module htd_bmu
  import htd_pkg::*;
#(
  localparam int GAMMA_W  = V_W + 2,
  localparam int BRANCHES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic                       i_valid,
  input htd_pass_e                  i_pass,
  input logic      [1:0][LLR_W-1:0] i_sys,
  input logic      [1:0][LLR_W-1:0] i_par,
  input logic      [1:0][  V_W-1:0] i_apri,

  output logic                             o_valid,
  output logic [BRANCHES-1:0][GAMMA_W-1:0] o_gamma,
  output logic [         1:0][    V_W-1:0] o_v,
  output logic [         1:0][  LLR_W-1:0] o_sys
);

  localparam int SUM_W = V_W + 1;
  localparam int V_MAX = (1 << (V_W - 1)) - 1;

  // ===========================================================================
  // Branch input
  // ===========================================================================

  logic                  input_valid_r;
  logic [1:0][  V_W-1:0] v_nxt;
  logic [1:0][  V_W-1:0] v_r;
  logic [1:0][LLR_W-1:0] par_r;
  logic [1:0][LLR_W-1:0] sys_r;

  // The interleaved pass gets its branch input from the a-priori word alone.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic signed [SUM_W-1:0] sum;

      sum = SUM_W'($signed(i_sys[i])) + SUM_W'($signed(i_apri[i]));
      if (i_pass == PASS_INT) begin
        v_nxt[i] = i_apri[i];
      end else if (sum > SUM_W'(V_MAX)) begin
        v_nxt[i] = V_W'(V_MAX);
      end else if (sum < -SUM_W'(V_MAX)) begin
        v_nxt[i] = V_W'(-V_MAX);
      end else begin
        v_nxt[i] = V_W'(sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
    end else begin
      input_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      v_r   <= v_nxt;
      par_r <= i_par;
      sys_r <= i_sys;
    end
  end

  // ===========================================================================
  // Pair metrics
  // ===========================================================================

  // Branch index {u1, z1, u2, z2}: a step adds V when its u is 0 and the
  // parity LLR when its z is 0.
  logic                             gamma_valid_r;
  logic [BRANCHES-1:0][GAMMA_W-1:0] gamma_nxt;
  logic [BRANCHES-1:0][GAMMA_W-1:0] gamma_r;
  logic [         1:0][    V_W-1:0] v_out_r;
  logic [         1:0][  LLR_W-1:0] sys_out_r;

  always_comb begin
    for (int b = 0; b < BRANCHES; b++) begin
      logic signed [GAMMA_W-1:0] v_first;
      logic signed [GAMMA_W-1:0] par_first;
      logic signed [GAMMA_W-1:0] v_second;
      logic signed [GAMMA_W-1:0] par_second;

      v_first      = b[3] ? '0 : GAMMA_W'($signed(v_r[0]));
      par_first    = b[2] ? '0 : GAMMA_W'($signed(par_r[0]));
      v_second     = b[1] ? '0 : GAMMA_W'($signed(v_r[1]));
      par_second   = b[0] ? '0 : GAMMA_W'($signed(par_r[1]));
      gamma_nxt[b] = v_first + par_first + v_second + par_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gamma_valid_r <= 1'b0;
    end else begin
      gamma_valid_r <= input_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (input_valid_r) begin
      gamma_r   <= gamma_nxt;
      v_out_r   <= v_r;
      sys_out_r <= sys_r;
    end
  end

  assign o_valid = gamma_valid_r;
  assign o_gamma = gamma_r;
  assign o_v     = v_out_r;
  assign o_sys   = sys_out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic [LLR_W-1:0] LLR_CLIPPED = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam logic [V_W-1:0] V_CLIPPED = {1'b1, {(V_W - 1) {1'b0}}};

  // Only the most negative code is outside the symmetric range.
  for (genvar i = 0; i < 2; i++) begin : g_check
    a_sys_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_sys[i] != LLR_CLIPPED))
    else $error("htd_bmu: systematic LLR %0d out of range", $signed(i_sys[i]));

    a_par_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_par[i] != LLR_CLIPPED))
    else $error("htd_bmu: parity LLR %0d out of range", $signed(i_par[i]));

    a_apri_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_apri[i] != V_CLIPPED))
    else $error("htd_bmu: a-priori word %0d out of range", $signed(i_apri[i]));
  end
`endif

endmodule
