// -----------------------------------------------------------------------------
// htd_regfile.sv : flip-flop register file wrapper
// -----------------------------------------------------------------------------

module htd_regfile #(
  parameter  int DEPTH    = 16,
  parameter  int WIDTH    = 58,
  parameter  int RD_PORTS = 1,
  localparam int ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,

  // write port
  input logic              i_wr_en,
  input logic [ADDR_W-1:0] i_wr_addr,
  input logic [ WIDTH-1:0] i_wr_data,

  // read ports
  input  logic [ADDR_W-1:0] i_rd_addr[RD_PORTS],
  output logic [ WIDTH-1:0] o_rd_data[RD_PORTS]
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // Reads see the array before this cycle's write lands.
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_read
    assign o_rd_data[port] = mem_r[i_rd_addr[port]];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH))
  else $error("htd_regfile: write address %0d beyond depth %0d", i_wr_addr, DEPTH);
`endif

endmodule
