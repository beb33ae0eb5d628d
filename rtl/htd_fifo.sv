// -----------------------------------------------------------------------------
// htd_fifo.sv : synchronous first-in first-out queue
// -----------------------------------------------------------------------------

module htd_fifo #(
  parameter  int WIDTH = 8,
  parameter  int DEPTH = 4,
  localparam int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int LW    = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_full,

  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,

  output logic [LW-1:0] o_level
);

  // ===========================================================================
  // Pointers
  // ===========================================================================

  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] wr_ptr_nxt;
  logic [AW-1:0] rd_ptr_r;
  logic [AW-1:0] rd_ptr_nxt;
  logic [LW-1:0] level_r;
  logic [LW-1:0] level_nxt;
  logic          push;
  logic          pop;

  // A push into a full queue is dropped, so callers must check o_full first.
  // Nothing is stored during reset, when the pointers may not be valid yet.
  assign push = i_rst_n && i_push && (level_r != LW'(DEPTH));
  assign pop  = i_pop && (level_r != '0);

  function automatic logic [AW-1:0] advance(input logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_comb begin
    wr_ptr_nxt = push ? advance(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop ? advance(rd_ptr_r) : rd_ptr_r;
    level_nxt  = level_r + LW'(push) - LW'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [   AW-1:0] rd_addr[1];
  logic [WIDTH-1:0] rd_data[1];

  assign rd_addr[0] = rd_ptr_r;

  htd_regfile #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .RD_PORTS(1)
  ) u_store (
    .i_clk    (i_clk),
    .i_wr_en  (push),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_data),
    .i_rd_addr(rd_addr),
    .o_rd_data(rd_data)
  );

  assign o_data  = rd_data[0];
  assign o_full  = (level_r == LW'(DEPTH));
  assign o_empty = (level_r == '0);
  assign o_level = level_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("htd_fifo: push into a full queue");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("htd_fifo: pop from an empty queue");

  // the level can only pass DEPTH when its width leaves room for it
  if (DEPTH < (1 << LW) - 1) begin : g_level_check
    a_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LW'(DEPTH));
  end
`endif

endmodule
