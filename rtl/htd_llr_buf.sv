// -----------------------------------------------------------------------------
// htd_llr_buf.sv : channel LLR buffer, one single-port bank per segment
// -----------------------------------------------------------------------------

module htd_llr_buf
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // row writes from ingest
  input logic [     P_MAX-1:0] i_wr_en,
  input logic [LLR_ROW_AW-1:0] i_wr_row [P_MAX],
  input logic [     ROW_W-1:0] i_wr_data[P_MAX],

  // row reads from decode, all banks on one row
  input  logic                  i_rd_en,
  input  logic [LLR_ROW_AW-1:0] i_rd_row,
  output logic [     ROW_W-1:0] o_rd_data[P_MAX]
);

  // ===========================================================================
  // Banks
  // ===========================================================================

  // A read takes the port and blocks any write in that cycle.
  for (genvar bank = 0; bank < P_MAX; bank++) begin : g_bank
    logic                  enable;
    logic                  write;
    logic [LLR_ROW_AW-1:0] address;

    assign enable  = i_rd_en || i_wr_en[bank];
    assign write   = !i_rd_en;
    assign address = i_rd_en ? i_rd_row : i_wr_row[bank];

    htd_ram_1p #(
      .DEPTH(LLR_ROWS),
      .WIDTH(ROW_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (enable),
      .i_we   (write),
      .i_addr (address),
      .i_wdata(i_wr_data[bank]),
      .o_rdata(o_rd_data[bank])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_write_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (i_wr_en == '0))
  else $error("htd_llr_buf: write dropped by a read in the same cycle");
`endif

endmodule
