// -----------------------------------------------------------------------------
// htd_crc_acc.sv : CRC-24 partial sum of one segment
// -----------------------------------------------------------------------------

module htd_crc_acc
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic             i_init,
  input logic [CRC_W-1:0] i_seed,
  /* verilator lint_off UNUSEDSIGNAL */  // the constant term is implied
  input logic [CRC_W-1:0] i_poly,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic       i_step,
  input logic [1:0] i_hd,

  output logic [CRC_W-1:0] o_acc
);

  // ===========================================================================
  // Position vector and partial sum
  // ===========================================================================

  // c / x modulo g. An odd c takes g in first; as g has a constant term, the
  // constant terms cancel and poly[0] is never needed.
  function automatic logic [CRC_W-1:0] divide_x(input logic [CRC_W-1:0] c,
                                                input logic [CRC_W-1:1] poly_high);
    return c[0] ? {1'b1, (c[CRC_W-1:1] ^ poly_high)} : {1'b0, c[CRC_W-1:1]};
  endfunction

  logic [CRC_W-1:0] vector_r;
  logic [CRC_W-1:0] acc_r;
  logic [CRC_W-1:0] vector_odd;

  assign vector_odd = divide_x(vector_r, i_poly[CRC_W-1:1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vector_r <= '0;
      acc_r    <= '0;
    end else if (i_init) begin
      vector_r <= i_seed;
      acc_r    <= '0;
    end else if (i_step) begin
      vector_r <= divide_x(vector_odd, i_poly[CRC_W-1:1]);
      acc_r    <= acc_r ^ (i_hd[0] ? vector_r : '0) ^ (i_hd[1] ? vector_odd : '0);
    end
  end

  assign o_acc = acc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !i_step)
  else $error("htd_crc_acc: step in the cycle of a restart");
`endif

endmodule
