// -----------------------------------------------------------------------------
// htd_ram_1p.sv : single-port synchronous RAM wrapper
// -----------------------------------------------------------------------------

module htd_ram_1p #(
  parameter  int DEPTH  = 256,
  parameter  int WIDTH  = 96,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

`ifdef HTD_SRAM_MACROS

  // ===========================================================================
  // IHP SG13G2 macros
  // ===========================================================================

  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_AW = 8;
  localparam int MACRO_W = 48;

  if (DEPTH == MACRO_DEPTH && WIDTH % MACRO_W == 0) begin : g_macro
    logic read;
    logic write;

    assign read  = i_en && !i_we;
    assign write = i_en && i_we;

    for (genvar slice = 0; slice < WIDTH / MACRO_W; slice++) begin : g_slice
      RM_IHPSG13_1P_256x48_c2_bm_bist u_sram (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (MACRO_AW'(i_addr)),
        .A_DIN      (i_wdata[slice*MACRO_W+:MACRO_W]),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata[slice*MACRO_W+:MACRO_W]),
        .A_BM       ({MACRO_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
      );
    end
  end else begin : g_unsupported
    $fatal(1, "htd_ram_1p: no SRAM macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  logic [WIDTH-1:0] mem_r   [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("htd_ram_1p: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
