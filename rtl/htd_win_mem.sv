// -----------------------------------------------------------------------------
// htd_win_mem.sv : window beta memory and branch input LIFO
// -----------------------------------------------------------------------------

module htd_win_mem
  import htd_pkg::*;
#(
  parameter  bit COMPRESS_EN = 1'b1,
  localparam int SMW         = smw_width(COMPRESS_EN),
  localparam int ADDR_W      = $clog2(WIN_PAIRS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // branch input LIFO
  input  logic                      i_in_wr_en,
  input  logic                      i_in_rd_en,
  input  logic         [ADDR_W-1:0] i_in_addr,
  input  htd_siso_in_t              i_in_wdata,
  output htd_siso_in_t              o_in_rdata,

  // beta store, compressed on the way in
  input logic                 i_beta_wr_en,
  input logic    [ADDR_W-1:0] i_beta_wr_addr,
  input sm_vec_t              i_beta,

  // beta fetch, restored on the way out
  input  logic                 i_beta_rd_en,
  input  logic    [ADDR_W-1:0] i_beta_rd_addr,
  output logic                 o_beta_valid,
  output sm_vec_t              o_beta
);

  localparam int IN_W = $bits(htd_siso_in_t);

  // ===========================================================================
  // Branch input LIFO
  // ===========================================================================

  // Reads and writes of one slot share the address, and the register file
  // returns the entry before the write, so a window is read back in reverse
  // while the next one overwrites it.
  logic [ADDR_W-1:0] in_rd_addr[1];
  logic [  IN_W-1:0] in_rd_data[1];

  assign in_rd_addr[0] = i_in_addr;

  htd_regfile #(
    .DEPTH   (WIN_PAIRS),
    .WIDTH   (IN_W),
    .RD_PORTS(1)
  ) u_in_lifo (
    .i_clk    (i_clk),
    .i_wr_en  (i_in_wr_en),
    .i_wr_addr(i_in_addr),
    .i_wr_data(i_in_wdata),
    .i_rd_addr(in_rd_addr),
    .o_rd_data(in_rd_data)
  );

  assign o_in_rdata = in_rd_data[0];

  // ===========================================================================
  // Beta store
  // ===========================================================================

  logic              word_valid;
  logic [   SMW-1:0] word;
  logic [ADDR_W-1:0] word_addr_r;

  htd_sm_compress #(
    .COMPRESS_EN(COMPRESS_EN)
  ) u_compress (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_beta_wr_en),
    .i_vec  (i_beta),
    .o_valid(word_valid),
    .o_word (word)
  );

  always_ff @(posedge i_clk) begin
    if (i_beta_wr_en) begin
      word_addr_r <= i_beta_wr_addr;
    end
  end

  logic [ADDR_W-1:0] beta_rd_addr[1];
  logic [   SMW-1:0] beta_rd_word[1];

  assign beta_rd_addr[0] = i_beta_rd_addr;

  htd_regfile #(
    .DEPTH   (WIN_PAIRS),
    .WIDTH   (SMW),
    .RD_PORTS(1)
  ) u_beta_store (
    .i_clk    (i_clk),
    .i_wr_en  (word_valid),
    .i_wr_addr(word_addr_r),
    .i_wr_data(word),
    .i_rd_addr(beta_rd_addr),
    .o_rd_data(beta_rd_word)
  );

  // ===========================================================================
  // Beta fetch
  // ===========================================================================

  htd_sm_restore #(
    .COMPRESS_EN(COMPRESS_EN)
  ) u_restore (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_beta_rd_en),
    .i_word (beta_rd_word[0]),
    .o_valid(o_beta_valid),
    .o_vec  (o_beta)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every entry is written once and read back once before it is written
  // again; a read and a write in one cycle must hit the same entry.
  logic [WIN_PAIRS-1:0] in_full_r;
  logic [WIN_PAIRS-1:0] beta_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_full_r   <= '0;
      beta_full_r <= '0;
    end else begin
      if (i_in_rd_en) in_full_r[i_in_addr] <= 1'b0;
      if (i_in_wr_en) in_full_r[i_in_addr] <= 1'b1;
      if (i_beta_rd_en) beta_full_r[i_beta_rd_addr] <= 1'b0;
      if (word_valid) beta_full_r[word_addr_r] <= 1'b1;
    end
  end

  a_in_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_rd_en |-> in_full_r[i_in_addr])
  else $error("htd_win_mem: input entry %0d read before it was written", i_in_addr);

  a_in_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_wr_en && !i_in_rd_en |-> !in_full_r[i_in_addr])
  else $error("htd_win_mem: input entry %0d overwritten before it was read", i_in_addr);

  a_beta_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beta_rd_en |-> beta_full_r[i_beta_rd_addr])
  else $error("htd_win_mem: beta entry %0d read before it was written", i_beta_rd_addr);

  a_beta_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_valid && !(i_beta_rd_en && i_beta_rd_addr == word_addr_r) |-> !beta_full_r[word_addr_r])
  else $error("htd_win_mem: beta entry %0d overwritten before it was read", word_addr_r);

  a_beta_same_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_valid && i_beta_rd_en |-> (i_beta_rd_addr == word_addr_r))
  else $error("htd_win_mem: beta read %0d and write %0d in one cycle", i_beta_rd_addr, word_addr_r);
`endif

endmodule
