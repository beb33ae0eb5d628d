// -----------------------------------------------------------------------------
// htd_fv_dec.sv : decode core proof harness with free SISO outputs
// -----------------------------------------------------------------------------

module htd_fv_dec
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // loaded jobs
  input logic     i_ready_valid,
  input htd_ctx_t i_ready_ctx,

  // LLR rows and SISO results, any value
  input logic          [ROW_W-1:0] i_llr_rd_data[P_MAX],
  input htd_siso_out_t             i_siso_out   [P_MAX],

  // output packer: takes the head record and frees its lines in one cycle
  input logic                 i_drain_take,
  input logic                 i_hd_rd_en,
  input logic [   BANK_W-1:0] i_hd_rd_bank,
  input logic [HD_LINE_W-1:0] i_hd_rd_line,

  // abort of the job in decode
  input logic i_abort_req
);

  // ===========================================================================
  // Decode core
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // outputs checked by the bound checkers only
  logic                          ready_pop;
  logic                          llr_free;
  logic         [  LLR_ROW_AW:0] llr_free_rows;
  logic                          llr_rd_en;
  logic         [LLR_ROW_AW-1:0] llr_rd_row;
  htd_sched_t                    sched;
  htd_siso_in_t                  siso_in       [P_MAX];
  sm_vec_t                       tail;
  logic         [    WORD_W-1:0] hd_rd_data;
  logic         [          31:0] switch_idle;
  logic         [          31:0] starved_idle;
  logic         [          31:0] decode_cycles;
  logic         [     TAG_W-1:0] dec_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          drain_valid;
  htd_drain_t                    drain;
  logic                          drain_pop;
  logic                          dec_active;
  logic                          abort;

  assign drain_pop = i_drain_take && drain_valid;
  assign abort     = i_abort_req && dec_active;

  htd_dec_core #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_dec (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ready_valid  (i_ready_valid),
    .i_ready_ctx    (i_ready_ctx),
    .o_ready_pop    (ready_pop),
    .o_llr_free     (llr_free),
    .o_llr_free_rows(llr_free_rows),
    .o_llr_rd_en    (llr_rd_en),
    .o_llr_rd_row   (llr_rd_row),
    .i_llr_rd_data  (i_llr_rd_data),
    .o_sched        (sched),
    .o_siso_in      (siso_in),
    .o_tail         (tail),
    .i_siso_out     (i_siso_out),
    .o_drain_valid  (drain_valid),
    .o_drain        (drain),
    .i_drain_ready  (drain_pop),
    .i_hd_rd_en     (i_hd_rd_en),
    .i_hd_rd_bank   (i_hd_rd_bank),
    .i_hd_rd_line   (i_hd_rd_line),
    .o_hd_rd_data   (hd_rd_data),
    .i_hd_free      (drain_pop),
    .i_hd_free_lines((HD_LINE_W + 1)'(drain.job.nwin)),
    .i_abort        (abort),
    .o_dec_active   (dec_active),
    .o_dec_tag      (dec_tag),
    .o_switch_idle  (switch_idle),
    .o_starved_idle (starved_idle),
    .o_decode_cycles(decode_cycles)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init_r = 1'b1;
  logic desc_ok;
  logic shape_ok;

  assign desc_ok  = htd_fv_rules::desc_valid(i_ready_ctx.job.desc, EARLY_STOP_EN);
  assign shape_ok = htd_fv_rules::job_shape_ok(i_ready_ctx.job);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Loaded contexts hold a descriptor that passed the post checks and the
  // shape derived from it. Rows, tails and CRC seeds stay free.
  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_valid_job :
  assume property (@(posedge i_clk) !i_ready_valid || (desc_ok && shape_ok));

endmodule
