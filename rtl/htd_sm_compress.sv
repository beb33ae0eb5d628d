// -----------------------------------------------------------------------------
// htd_sm_compress.sv : state-metric vector compressor
// -----------------------------------------------------------------------------

module htd_sm_compress
  import htd_pkg::*;
#(
  parameter  bit COMPRESS_EN = 1'b1,
  localparam int SMW_W       = smw_width(COMPRESS_EN)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_valid,
  input  sm_vec_t             i_vec,
  output logic                o_valid,
  output logic    [SMW_W-1:0] o_word
);

  localparam int DIFFS = NSTATE - 1;
  localparam int MAG_W = SM_W - 1;
  localparam int BW_W = $clog2(SM_W + 1);
  localparam int BIT_W = $clog2(SM_W);

  localparam logic [BW_W-1:0] TARGET_BW = BW_W'(SM_TBW);

  logic [SMW_W-1:0] word_nxt;
  logic [SMW_W-1:0] word_r;
  logic             valid_r;

  // ===========================================================================
  // Compression
  // ===========================================================================

  if (COMPRESS_EN) begin : g_compress
    logic [    DIFFS:1][  SM_W-1:0] diff;
    logic [  MAG_W-1:0]             magnitude;
    logic [   BW_W-1:0]             width;
    logic [SHIFT_W-1:0]             shift;
    logic [  DIFFS-1:0][SM_TBW-1:0] quant;

    // rotation and magnitude bits
    always_comb begin
      magnitude = '0;
      for (int i = 1; i <= DIFFS; i++) begin
        diff[i]   = i_vec[i] - i_vec[0];
        magnitude = magnitude | (diff[i][MAG_W-1:0] ^ {MAG_W{diff[i][SM_W-1]}});
      end
    end

    // leading-one detector
    always_comb begin
      width = BW_W'(1);
      for (int b = 0; b < MAG_W; b++) begin
        if (magnitude[b]) begin
          width = BW_W'(unsigned'(b + 2));
        end
      end
    end

    assign shift = (width > TARGET_BW) ? SHIFT_W'(width - TARGET_BW) : '0;

    // Every bit above the selected window is a sign copy, so the part select
    // equals the arithmetic shift.
    for (genvar i = 1; i <= DIFFS; i++) begin : g_quant
      assign quant[i-1] = diff[i][BIT_W'(shift)+:SM_TBW];
    end

    assign word_nxt = {shift, quant};
  end else begin : g_raw
    assign word_nxt = i_vec;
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
      word_r <= word_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_word  = word_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (COMPRESS_EN) begin : g_check
    for (genvar i = 1; i <= DIFFS; i++) begin : g_diff
      logic [SM_W-1:0] restored;
      int              loss;

      assign restored = {{(SM_W - SM_TBW) {g_compress.quant[i-1][SM_TBW-1]}},
                         g_compress.quant[i-1]} << g_compress.shift;
      assign loss = int'($signed(g_compress.diff[i])) - int'($signed(restored));

      // Restoration is exact while the differences fit the target width and
      // otherwise loses less than one step of the applied shift.
      a_restore_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> ((g_compress.width <= TARGET_BW) ? (loss == 0)
                     : (loss >= 0 && loss < (1 << g_compress.shift))))
      else $error("htd_sm_compress: difference %0d restores with loss %0d", i, loss);
    end
  end
`endif

endmodule
