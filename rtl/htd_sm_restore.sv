// -----------------------------------------------------------------------------
// htd_sm_restore.sv : state-metric vector restorer
// -----------------------------------------------------------------------------

module htd_sm_restore
  import htd_pkg::*;
#(
  parameter  bit COMPRESS_EN = 1'b1,
  localparam int SMW_W       = smw_width(COMPRESS_EN)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_valid,
  input  logic    [SMW_W-1:0] i_word,
  output logic                o_valid,
  output sm_vec_t             o_vec
);

  localparam int DIFFS = NSTATE - 1;

  localparam logic [SHIFT_W-1:0] MAX_SHIFT = SHIFT_W'(SM_W - SM_TBW);

  sm_vec_t vec_nxt;
  sm_vec_t vec_r;
  logic    valid_r;

  // ===========================================================================
  // Restoration
  // ===========================================================================

  if (COMPRESS_EN) begin : g_restore
    logic [SHIFT_W-1:0]             shift;
    logic [  DIFFS-1:0][SM_TBW-1:0] quant;

    assign {shift, quant} = i_word;

    // State 0 becomes the reference, so only differences survive.
    always_comb begin
      vec_nxt[0] = '0;
      for (int i = 1; i <= DIFFS; i++) begin
        vec_nxt[i] = {{(SM_W - SM_TBW) {quant[i-1][SM_TBW-1]}}, quant[i-1]} << shift;
      end
    end
  end else begin : g_raw
    assign vec_nxt = i_word;
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      vec_r <= vec_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_vec   = vec_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (COMPRESS_EN) begin : g_check
    logic [DIFFS-1:0] normalized;

    for (genvar i = 1; i <= DIFFS; i++) begin : g_diff
      assign normalized[i-1] = g_restore.quant[i-1][SM_TBW-1] ^ g_restore.quant[i-1][SM_TBW-2];
    end

    a_shift_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (g_restore.shift <= MAX_SHIFT))
    else $error("htd_sm_restore: shift %0d out of range", g_restore.shift);

    // A shifted word always has a difference that fills the target width, so
    // anything else was not written by the compressor.
    a_normalized :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (g_restore.shift != '0) |-> (normalized != '0))
    else $error("htd_sm_restore: shifted word without a full-width difference");
  end
`endif

endmodule
