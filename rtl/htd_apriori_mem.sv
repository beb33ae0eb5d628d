// -----------------------------------------------------------------------------
// htd_apriori_mem.sv : a-priori memory in even and odd sub-banks
// -----------------------------------------------------------------------------

module htd_apriori_mem
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // read port, one row per parity shared by every bank
  input  logic [  P_MAX-1:0] i_rd_en  [2],
  input  logic [APRI_AW-1:0] i_rd_addr[2],
  output logic [    V_W-1:0] o_rd_data[2][P_MAX],

  // write port
  input logic [  P_MAX-1:0] i_wr_en  [2],
  input logic [APRI_AW-1:0] i_wr_addr[2],
  input logic [    V_W-1:0] i_wr_data[2][P_MAX]
);

  // ===========================================================================
  // Sub-banks
  // ===========================================================================

  // Coefficients that are no permutation can send a read and a write to one
  // word in one cycle. The read is dropped then, as the macro leaves that case
  // undefined and such a job has no defined result anyway.
  logic [P_MAX-1:0] rd_dropped[2];

  for (genvar q = 0; q < 2; q++) begin : g_parity
    logic same_row;

    assign same_row = (i_rd_addr[q] == i_wr_addr[q]);

    for (genvar b = 0; b < P_MAX; b++) begin : g_bank
      logic rd_en;
      logic wr_en;

      // The enables come from flops that hold no defined value until the
      // first reset edge, so reset keeps the macros idle.
      assign rd_dropped[q][b] = i_rd_en[q][b] && i_wr_en[q][b] && same_row;
      assign rd_en            = i_rst_n && i_rd_en[q][b] && !rd_dropped[q][b];
      assign wr_en            = i_rst_n && i_wr_en[q][b];

      htd_ram_2p #(
        .DEPTH(APRI_DEPTH),
        .WIDTH(V_W)
      ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(i_rd_addr[q]),
        .o_rd_data(o_rd_data[q][b]),
        .i_wr_en  (wr_en),
        .i_wr_addr(i_wr_addr[q]),
        .i_wr_data(i_wr_data[q][b])
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Only reachable with coefficients that are no permutation; a cover point
  // lets a testbench see that the guard was exercised.
  c_read_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (|rd_dropped[0]) || (|rd_dropped[1]));
`endif

endmodule
