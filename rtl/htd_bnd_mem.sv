// -----------------------------------------------------------------------------
// htd_bnd_mem.sv : boundary metric memory of one SISO
// -----------------------------------------------------------------------------

module htd_bnd_mem
  import htd_pkg::*;
#(
  parameter  bit COMPRESS_EN = 1'b1,
  localparam int SMW         = smw_width(COMPRESS_EN)
) (
  input logic i_clk,
  input logic i_rst_n,

  // running half-iteration
  input htd_pass_e i_decoder,
  input logic      i_parity,

  // own vectors, compressed on the way in
  input  logic                 i_vec_valid,
  input  logic                 i_vec_alpha,
  input  logic    [NWIN_W-1:0] i_vec_window,
  input  sm_vec_t              i_vec,
  output logic    [   SMW-1:0] o_link_word,
  output logic                 o_link_beta_valid,
  output logic                 o_link_alpha_valid,

  // neighbour vectors
  input logic           i_link_beta_valid,
  input logic [SMW-1:0] i_link_beta,
  input logic           i_link_alpha_valid,
  input logic [SMW-1:0] i_link_alpha,

  // fetch, restored on the way out
  input  logic                 i_rd_en,
  input  logic                 i_rd_alpha,
  input  logic                 i_rd_next,
  input  logic    [NWIN_W-1:0] i_rd_window,
  output logic                 o_rd_valid,
  output sm_vec_t              o_rd_vec
);

  // ===========================================================================
  // Entry map
  // ===========================================================================

  // Per decoder: Al at entry 0, B(w) at entry w, and N double-buffered by
  // iteration parity after the last B entry.
  localparam int DEC_ENTRIES = NWIN_MAX + 2;
  localparam int DEPTH = 2 * DEC_ENTRIES;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ENTRY_ALPHA = 0;
  localparam int ENTRY_NEXT = NWIN_MAX;

  function automatic logic [ADDR_W-1:0] entry(input htd_pass_e decoder,
                                              input logic [ADDR_W-1:0] index);
    return index + ((decoder == PASS_INT) ? ADDR_W'(DEC_ENTRIES) : '0);
  endfunction

  // ===========================================================================
  // Own vectors
  // ===========================================================================

  logic              word_valid;
  logic [   SMW-1:0] word;
  logic              word_alpha_r;
  logic [NWIN_W-1:0] word_window_r;

  htd_sm_compress #(
    .COMPRESS_EN(COMPRESS_EN)
  ) u_compress (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_vec_valid),
    .i_vec  (i_vec),
    .o_valid(word_valid),
    .o_word (word)
  );

  always_ff @(posedge i_clk) begin
    if (i_vec_valid) begin
      word_alpha_r  <= i_vec_alpha;
      word_window_r <= i_vec_window;
    end
  end

  // The beta at the start of window 0 and the alpha at the segment end go
  // to the neighbours; the other window betas stay here.
  logic own_wr_en;

  assign own_wr_en          = word_valid && !word_alpha_r && (word_window_r != '0);
  assign o_link_word        = word;
  assign o_link_beta_valid  = word_valid && !word_alpha_r && (word_window_r == '0);
  assign o_link_alpha_valid = word_valid && word_alpha_r;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [   SMW-1:0] wr_data;

  // Writes are held off during reset, so that flops not yet reset never
  // address the store.
  always_comb begin
    wr_en   = i_rst_n;
    wr_addr = entry(i_decoder, ADDR_W'(word_window_r));
    wr_data = word;
    if (i_link_beta_valid) begin
      wr_addr = entry(i_decoder, ADDR_W'(ENTRY_NEXT) + ADDR_W'(i_parity));
      wr_data = i_link_beta;
    end else if (i_link_alpha_valid) begin
      wr_addr = entry(i_decoder, ADDR_W'(ENTRY_ALPHA));
      wr_data = i_link_alpha;
    end else if (!own_wr_en) begin
      wr_en = 1'b0;
    end
  end

  // N is read from the buffer of the previous iteration while the neighbour
  // fills the other one.
  logic [ADDR_W-1:0] rd_addr[1];
  logic [   SMW-1:0] rd_word[1];

  always_comb begin
    if (i_rd_alpha) begin
      rd_addr[0] = entry(i_decoder, ADDR_W'(ENTRY_ALPHA));
    end else if (i_rd_next) begin
      rd_addr[0] = entry(i_decoder, ADDR_W'(ENTRY_NEXT) + ADDR_W'(!i_parity));
    end else begin
      rd_addr[0] = entry(i_decoder, ADDR_W'(i_rd_window));
    end
  end

  htd_regfile #(
    .DEPTH   (DEPTH),
    .WIDTH   (SMW),
    .RD_PORTS(1)
  ) u_store (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_addr),
    .i_wr_data(wr_data),
    .i_rd_addr(rd_addr),
    .o_rd_data(rd_word)
  );

  htd_sm_restore #(
    .COMPRESS_EN(COMPRESS_EN)
  ) u_restore (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rd_en),
    .i_word (rd_word[0]),
    .o_valid(o_rd_valid),
    .o_vec  (o_rd_vec)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {own_wr_en, i_link_beta_valid, i_link_alpha_valid}
  ))
  else $error("htd_bnd_mem: boundary writes collide");

  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_wr_en |-> (int'(word_window_r) < NWIN_MAX))
  else $error("htd_bnd_mem: window %0d has no boundary entry", word_window_r);

  a_read_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en && !i_rd_alpha && !i_rd_next |->
      (i_rd_window != '0 && int'(i_rd_window) < NWIN_MAX))
  else $error("htd_bnd_mem: read of window %0d has no boundary entry", i_rd_window);
`endif

endmodule
