// -----------------------------------------------------------------------------
// htd_hd_buf.sv : hard-decision buffer with per-bit writes
// -----------------------------------------------------------------------------

module htd_hd_buf
  import htd_pkg::*;
#(
  localparam int HD_BIT_W = $clog2(HD_LINE_ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // one bit per sub-bank and cycle, line and bit shared by every bank
  input logic [    P_MAX-1:0] i_wr_en   [2],
  input logic [HD_LINE_W-1:0] i_wr_line [2],
  input logic [ HD_BIT_W-1:0] i_wr_bit  [2],
  input logic [    P_MAX-1:0] i_wr_value[2],

  // one 32-bit line per cycle
  input  logic                 i_rd_en,
  input  logic [   BANK_W-1:0] i_rd_bank,
  input  logic [HD_LINE_W-1:0] i_rd_line,
  output logic [   WORD_W-1:0] o_rd_data
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  // One small array per sub-bank, each below the size at which the flow
  // insists on a macro. Bit 2i of a line comes from the even sub-bank, bit
  // 2i+1 from the odd one.
  logic [WORD_W-1:0] line_word[P_MAX];

  for (genvar b = 0; b < P_MAX; b++) begin : g_bank
    logic [HD_LINE_ROWS-1:0] line_half[2];

    for (genvar q = 0; q < 2; q++) begin : g_parity
      logic [HD_LINE_ROWS-1:0] bits_r[HD_LINES];

      always_ff @(posedge i_clk) begin
        if (i_wr_en[q][b]) begin
          bits_r[i_wr_line[q]][i_wr_bit[q]] <= i_wr_value[q][b];
        end
      end

      assign line_half[q] = bits_r[i_rd_line];
    end

    for (genvar i = 0; i < HD_LINE_ROWS; i++) begin : g_bit
      assign line_word[b][2*i]   = line_half[0][i];
      assign line_word[b][2*i+1] = line_half[1][i];
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  logic [WORD_W-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd_en) begin
      rd_data_r <= line_word[i_rd_bank];
    end
  end

  assign o_rd_data = rd_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar q = 0; q < 2; q++) begin : g_check
    a_wr_line_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_wr_en[q]) |-> (32'(i_wr_line[q]) < HD_LINES))
    else $error("htd_hd_buf: write to line %0d beyond the buffer", i_wr_line[q]);
  end

  a_rd_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> (32'(i_rd_line) < HD_LINES) && (32'(i_rd_bank) < P_MAX))
  else $error("htd_hd_buf: read of line %0d bank %0d beyond the buffer", i_rd_line, i_rd_bank);
`endif

endmodule
