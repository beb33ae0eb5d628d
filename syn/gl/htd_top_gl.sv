// -----------------------------------------------------------------------------
// htd_top_gl.sv : htd_top shell around the synthesized netlist
// -----------------------------------------------------------------------------

// The netlist has no parameters, so the build it was made from is checked
// through the BUILD register by the test.
module htd_top #(
  parameter bit COMPRESS_EN   = 1'b1,
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 register port
  input  logic        i_psel,
  input  logic        i_penable,
  input  logic        i_pwrite,
  input  logic [11:0] i_paddr,
  input  logic [31:0] i_pwdata,
  input  logic [ 3:0] i_pstrb,
  input  logic [ 2:0] i_pprot,
  output logic [31:0] o_prdata,
  output logic        o_pready,
  output logic        o_pslverr,

  // LLR input stream
  input  logic        i_llr_tvalid,
  output logic        o_llr_tready,
  input  logic [95:0] i_llr_tdata,
  input  logic        i_llr_tlast,
  input  logic        i_llr_tuser,

  // hard-decision output stream
  output logic        o_hd_tvalid,
  input  logic        i_hd_tready,
  output logic [31:0] o_hd_tdata,
  output logic        o_hd_tlast,
  output logic        o_hd_tuser,

  output logic o_irq
);

  htd_top_netlist u_netlist (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_paddr     (i_paddr),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_pprot     (i_pprot),
    .o_prdata    (o_prdata),
    .o_pready    (o_pready),
    .o_pslverr   (o_pslverr),
    .i_llr_tvalid(i_llr_tvalid),
    .o_llr_tready(o_llr_tready),
    .i_llr_tdata (i_llr_tdata),
    .i_llr_tlast (i_llr_tlast),
    .i_llr_tuser (i_llr_tuser),
    .o_hd_tvalid (o_hd_tvalid),
    .i_hd_tready (i_hd_tready),
    .o_hd_tdata  (o_hd_tdata),
    .o_hd_tlast  (o_hd_tlast),
    .o_hd_tuser  (o_hd_tuser),
    .o_irq       (o_irq)
  );

endmodule
