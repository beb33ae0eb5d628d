// -----------------------------------------------------------------------------
// htd_fv_net.sv : address generator and bank network proof harness
// -----------------------------------------------------------------------------

module htd_fv_net
  import htd_pkg::*;
#(
  localparam int TERM_W = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // block size and QPP coefficients, fixed for the whole run
  input logic [K_W-1:0] i_k,
  input logic [K_W-1:0] i_f1,
  input logic [K_W-1:0] i_f2,

  // any schedule
  input logic                    i_half_start,
  input logic       [HALF_W-1:0] i_half,
  input htd_sched_t              i_rd_sched,
  input logic                    i_wr_valid,
  input htd_pass_e               i_wr_pass,

  // any memory and SISO data
  input logic          [      V_W-1:0] i_mem_rd_data[    2][P_MAX],
  input htd_siso_out_t                 i_siso_out   [P_MAX],
  input logic          [HD_LINE_W-1:0] i_hd_base
);

  // ===========================================================================
  // Segmentation of the block
  // ===========================================================================

  logic [P_LOG2_W-1:0] p_log2;
  logic [     L_W-1:0] l;
  logic [  NWIN_W-1:0] nwin;
  logic [ PAIRS_W-1:0] last_pairs;

  assign p_log2     = htd_fv_rules::siso_log2(i_k);
  assign l          = L_W'(i_k >> p_log2);
  assign nwin       = NWIN_W'((l + L_W'(WIN - 1)) >> $clog2(WIN));
  assign last_pairs = PAIRS_W'((l - L_W'(WIN) * L_W'(nwin - NWIN_W'(1))) >> 1);

  // ===========================================================================
  // Address generator and bank network, wired as in htd_dec_core
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // data paths and set-up state are not checked here
  logic                                     agu_ready;
  logic [               P_MAX-1:0]          mem_rd_en     [    2];
  logic [             APRI_AW-1:0]          mem_rd_addr   [    2];
  logic [                 V_W-1:0]          mem_wr_data   [    2] [P_MAX];
  logic [               P_MAX-1:0]          mem_wr_en     [    2];
  logic [             APRI_AW-1:0]          mem_wr_addr   [    2];
  logic [               P_MAX-1:0]          hd_wr_en      [    2];
  logic [           HD_LINE_W-1:0]          hd_wr_line    [    2];
  logic [$clog2(HD_LINE_ROWS)-1:0]          hd_wr_bit     [    2];
  logic [               P_MAX-1:0]          hd_wr_value   [    2];
  logic [                     1:0][V_W-1:0] apri          [P_MAX];
  logic                                     net_wr_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     rd_valid;
  logic                                     rd_natural;
  logic                                     rd_skip;
  logic [             APRI_AW-1:0]          rd_pair;
  logic [              BANK_W-1:0]          rd_bank       [    2];
  logic [                 L_W-1:0]          rd_offset     [    2];
  logic                                     wr_addr_valid;
  logic                                     wr_natural;
  logic [             APRI_AW-1:0]          wr_pair;
  logic [              BANK_W-1:0]          wr_bank       [    2];
  logic [                 L_W-1:0]          wr_offset     [    2];
  logic [              TERM_W-1:0]          term_base     [P_MAX];
  logic [                     2:0]          term_f2;

  htd_qpp_agu u_agu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_f1        (i_f1),
    .i_f2        (i_f2),
    .i_l         (l),
    .i_p_log2    (p_log2),
    .i_nwin      (nwin),
    .i_last_pairs(last_pairs),
    .i_half_start(i_half_start),
    .i_half      (i_half),
    .i_rd_sched  (i_rd_sched),
    .o_rd_valid  (rd_valid),
    .o_rd_natural(rd_natural),
    .o_rd_skip   (rd_skip),
    .o_rd_pair   (rd_pair),
    .o_rd_bank   (rd_bank),
    .o_rd_offset (rd_offset),
    .i_wr_valid  (i_wr_valid),
    .i_wr_pass   (i_wr_pass),
    .o_wr_valid  (wr_addr_valid),
    .o_wr_natural(wr_natural),
    .o_wr_pair   (wr_pair),
    .o_wr_bank   (wr_bank),
    .o_wr_offset (wr_offset),
    .o_term_base (term_base),
    .o_term_f2   (term_f2),
    .o_ready     (agu_ready)
  );

  htd_bank_net u_net (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_p_log2     (p_log2),
    .i_term_base  (term_base),
    .i_term_f2    (term_f2),
    .i_hd_base    (i_hd_base),
    .i_rd_valid   (rd_valid),
    .i_rd_natural (rd_natural),
    .i_rd_skip    (rd_skip),
    .i_rd_pair    (rd_pair),
    .i_rd_bank    (rd_bank),
    .i_rd_offset  (rd_offset),
    .o_mem_rd_en  (mem_rd_en),
    .o_mem_rd_addr(mem_rd_addr),
    .i_mem_rd_data(i_mem_rd_data),
    .o_apri       (apri),
    .i_wr_valid   (wr_addr_valid),
    .i_wr_natural (wr_natural),
    .i_wr_pair    (wr_pair),
    .i_wr_bank    (wr_bank),
    .i_wr_offset  (wr_offset),
    .i_siso_out   (i_siso_out),
    .o_mem_wr_en  (mem_wr_en),
    .o_mem_wr_addr(mem_wr_addr),
    .o_mem_wr_data(mem_wr_data),
    .o_hd_wr_en   (hd_wr_en),
    .o_hd_wr_line (hd_wr_line),
    .o_hd_wr_bit  (hd_wr_bit),
    .o_hd_wr_value(hd_wr_value),
    .o_wr_busy    (net_wr_busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic           init_r = 1'b1;
  logic [K_W-1:0] k_r;
  logic [K_W-1:0] f1_r;
  logic [K_W-1:0] f2_r;
  logic           setup_seen_r;
  logic           rd_interleaved;
  logic           wr_interleaved;
  logic           k_ok;
  logic           block_ok;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    k_r    <= i_k;
    f1_r   <= i_f1;
    f2_r   <= i_f2;
  end

  // The block starts with half-iteration 1, whose start loads the bank terms.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_seen_r <= 1'b0;
    end else if (i_half_start && (i_half == HALF_W'(1))) begin
      setup_seen_r <= 1'b1;
    end
  end

  assign k_ok     = htd_fv_rules::k_valid(i_k);
  assign block_ok = k_ok && i_f1[0] && !i_f2[0] && (i_f1 < i_k) && (i_f2 < i_k);
  // interleaved requests as they reach the read enables and write enables
  logic rd_interleaved_r;
  logic wr_interleaved_r;
  logic wr_interleaved_d_r;

  always_ff @(posedge i_clk) begin
    rd_interleaved_r   <= rd_interleaved && !rd_skip;
    wr_interleaved_r   <= wr_interleaved;
    wr_interleaved_d_r <= wr_interleaved_r;
  end

  assign rd_interleaved = i_rd_sched.bwd_valid && (i_rd_sched.pass == PASS_INT);
  assign wr_interleaved = i_wr_valid && (i_wr_pass == PASS_INT);

  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_valid_block :
  assume property (@(posedge i_clk) block_ok);
  u_fixed_block :
  assume property (@(posedge i_clk) init_r || ((i_k == k_r) && (i_f1 == f1_r) && (i_f2 == f2_r)));
  u_interleaved_after_setup :
  assume property (@(posedge i_clk)
    !i_rst_n || setup_seen_r || !(rd_interleaved || wr_interleaved));

  // The assumptions leave interleaved traffic possible.
  c_interleaved_read :
  cover property (@(posedge i_clk) i_rst_n && u_net.rd_live_r && rd_interleaved_r);
  c_interleaved_write :
  cover property (@(posedge i_clk) i_rst_n && (|mem_wr_en[0]) && wr_interleaved_d_r);

endmodule
