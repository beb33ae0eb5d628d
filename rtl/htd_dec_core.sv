// -----------------------------------------------------------------------------
// htd_dec_core.sv : decode core around the SISO array
// -----------------------------------------------------------------------------

module htd_dec_core
  import htd_pkg::*;
#(
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // loaded jobs
  input  logic     i_ready_valid,
  input  htd_ctx_t i_ready_ctx,
  output logic     o_ready_pop,

  // LLR buffer
  output logic                  o_llr_free,
  output logic [  LLR_ROW_AW:0] o_llr_free_rows,
  output logic                  o_llr_rd_en,
  output logic [LLR_ROW_AW-1:0] o_llr_rd_row,
  input  logic [     ROW_W-1:0] i_llr_rd_data  [P_MAX],

  // SISO array
  output htd_sched_t    o_sched,
  output htd_siso_in_t  o_siso_in [P_MAX],
  output sm_vec_t       o_tail,
  input  htd_siso_out_t i_siso_out[P_MAX],

  // drain records
  output logic       o_drain_valid,
  output htd_drain_t o_drain,
  input  logic       i_drain_ready,

  // hard-decision buffer
  input  logic                 i_hd_rd_en,
  input  logic [   BANK_W-1:0] i_hd_rd_bank,
  input  logic [HD_LINE_W-1:0] i_hd_rd_line,
  output logic [   WORD_W-1:0] o_hd_rd_data,
  input  logic                 i_hd_free,
  input  logic [  HD_LINE_W:0] i_hd_free_lines,

  // abort
  input  logic             i_abort,
  output logic             o_dec_active,
  output logic [TAG_W-1:0] o_dec_tag,

  // cycle counts
  output logic [31:0] o_switch_idle,
  output logic [31:0] o_starved_idle,
  output logic [31:0] o_decode_cycles
);

  // Stages of the schedule pipeline: the generator is at stage 0, the
  // a-priori addresses are formed at stage 2, the parity and systematic pairs
  // are picked at stages 3 and 4, and stage 5 reaches the SISO inputs.
  localparam int LEAD = 5;
  localparam int AGU_STAGE = 2;
  localparam int PAR_STAGE = 3;
  localparam int SYS_STAGE = 4;
  localparam int TERM_W = 4;
  localparam int HD_BIT_W = $clog2(HD_LINE_ROWS);
  localparam int DRAIN_W = $bits(htd_drain_t);
  localparam int DRAIN_LV_W = $clog2(DRAIN_DEPTH + 1);

  // ===========================================================================
  // Iteration control
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // some fields serve the controller only or the CRC
  htd_ctx_t                   ctx;
  logic                       crc_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [HD_LINE_W-1:0] hd_base;
  htd_sched_t                 sched_pipe   [LEAD+1];
  logic                       half_start;
  logic       [   HALF_W-1:0] half;
  logic                       wr_valid;
  htd_pass_e                  wr_pass;
  logic                       wr_pipe_busy;
  logic                       crc_ok;
  logic                       drain_push;
  htd_drain_t                 drain_rec;

  htd_iter_ctrl #(
    .EARLY_STOP_EN(EARLY_STOP_EN),
    .LEAD         (LEAD)
  ) u_iter (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ready_valid  (i_ready_valid),
    .i_ready_ctx    (i_ready_ctx),
    .o_ready_pop    (o_ready_pop),
    .o_ctx          (ctx),
    .o_hd_base      (hd_base),
    .o_llr_free     (o_llr_free),
    .o_llr_free_rows(o_llr_free_rows),
    .o_sched_pipe   (sched_pipe),
    .o_half_start   (half_start),
    .o_half         (half),
    .o_tail         (o_tail),
    .o_wr_valid     (wr_valid),
    .o_wr_pass      (wr_pass),
    .o_crc_step     (crc_step),
    .o_wr_pipe_busy (wr_pipe_busy),
    .i_crc_ok       (crc_ok),
    .i_abort        (i_abort),
    .o_dec_active   (o_dec_active),
    .o_dec_tag      (o_dec_tag),
    .o_drain_push   (drain_push),
    .o_drain_rec    (drain_rec),
    .i_drain_pop    (i_drain_ready),
    .i_hd_free      (i_hd_free),
    .i_hd_free_lines(i_hd_free_lines),
    .o_switch_idle  (o_switch_idle),
    .o_starved_idle (o_starved_idle),
    .o_decode_cycles(o_decode_cycles)
  );

  assign o_sched = sched_pipe[LEAD];

  // ===========================================================================
  // Channel LLRs
  // ===========================================================================

  logic [1:0][LLR_W-1:0] feed_sys[P_MAX];
  logic [1:0][LLR_W-1:0] feed_par[P_MAX];

  htd_llr_feed u_feed (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sched_gen  (sched_pipe[0]),
    .i_sched_par  (sched_pipe[PAR_STAGE]),
    .i_sched_sys  (sched_pipe[SYS_STAGE]),
    .i_llr_base   (ctx.llr_base),
    .i_l          (ctx.job.l),
    .o_llr_rd_en  (o_llr_rd_en),
    .o_llr_rd_row (o_llr_rd_row),
    .i_llr_rd_data(i_llr_rd_data),
    .o_sys        (feed_sys),
    .o_par        (feed_par)
  );

  // ===========================================================================
  // Address generation
  // ===========================================================================

  logic               agu_ready;
  logic               rd_valid;
  logic               rd_natural;
  logic               rd_skip;
  logic [APRI_AW-1:0] rd_pair;
  logic [ BANK_W-1:0] rd_bank       [    2];
  logic [    L_W-1:0] rd_offset     [    2];
  logic               wr_addr_valid;
  logic               wr_natural;
  logic [APRI_AW-1:0] wr_pair;
  logic [ BANK_W-1:0] wr_bank       [    2];
  logic [    L_W-1:0] wr_offset     [    2];
  logic [ TERM_W-1:0] term_base     [P_MAX];
  logic [        2:0] term_f2;

  htd_qpp_agu u_agu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_f1        (ctx.job.desc.f1),
    .i_f2        (ctx.job.desc.f2),
    .i_l         (ctx.job.l),
    .i_p_log2    (ctx.job.p_log2),
    .i_nwin      (ctx.job.nwin),
    .i_last_pairs(ctx.job.last_pairs),
    .i_half_start(half_start),
    .i_half      (half),
    .i_rd_sched  (sched_pipe[AGU_STAGE]),
    .o_rd_valid  (rd_valid),
    .o_rd_natural(rd_natural),
    .o_rd_skip   (rd_skip),
    .o_rd_pair   (rd_pair),
    .o_rd_bank   (rd_bank),
    .o_rd_offset (rd_offset),
    .i_wr_valid  (wr_valid),
    .i_wr_pass   (wr_pass),
    .o_wr_valid  (wr_addr_valid),
    .o_wr_natural(wr_natural),
    .o_wr_pair   (wr_pair),
    .o_wr_bank   (wr_bank),
    .o_wr_offset (wr_offset),
    .o_term_base (term_base),
    .o_term_f2   (term_f2),
    .o_ready     (agu_ready)
  );

  // ===========================================================================
  // Bank network and memories
  // ===========================================================================

  logic [    P_MAX-1:0]          mem_rd_en   [    2];
  logic [  APRI_AW-1:0]          mem_rd_addr [    2];
  logic [      V_W-1:0]          mem_rd_data [    2] [P_MAX];
  logic [    P_MAX-1:0]          mem_wr_en   [    2];
  logic [  APRI_AW-1:0]          mem_wr_addr [    2];
  logic [      V_W-1:0]          mem_wr_data [    2] [P_MAX];
  logic [    P_MAX-1:0]          hd_wr_en    [    2];
  logic [HD_LINE_W-1:0]          hd_wr_line  [    2];
  logic [ HD_BIT_W-1:0]          hd_wr_bit   [    2];
  logic [    P_MAX-1:0]          hd_wr_value [    2];
  logic [          1:0][V_W-1:0] net_apri    [P_MAX];
  logic                          net_wr_busy;

  htd_bank_net u_net (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_p_log2     (ctx.job.p_log2),
    .i_term_base  (term_base),
    .i_term_f2    (term_f2),
    .i_hd_base    (hd_base),
    .i_rd_valid   (rd_valid),
    .i_rd_natural (rd_natural),
    .i_rd_skip    (rd_skip),
    .i_rd_pair    (rd_pair),
    .i_rd_bank    (rd_bank),
    .i_rd_offset  (rd_offset),
    .o_mem_rd_en  (mem_rd_en),
    .o_mem_rd_addr(mem_rd_addr),
    .i_mem_rd_data(mem_rd_data),
    .o_apri       (net_apri),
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

  htd_apriori_mem u_apri (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_rd_en  (mem_rd_en),
    .i_rd_addr(mem_rd_addr),
    .o_rd_data(mem_rd_data),
    .i_wr_en  (mem_wr_en),
    .i_wr_addr(mem_wr_addr),
    .i_wr_data(mem_wr_data)
  );

  htd_hd_buf u_hd (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_en   (hd_wr_en),
    .i_wr_line (hd_wr_line),
    .i_wr_bit  (hd_wr_bit),
    .i_wr_value(hd_wr_value),
    .i_rd_en   (i_hd_rd_en),
    .i_rd_bank (i_hd_rd_bank),
    .i_rd_line (i_hd_rd_line),
    .o_rd_data (o_hd_rd_data)
  );

  for (genvar t = 0; t < P_MAX; t++) begin : g_siso_in
    assign o_siso_in[t].sys  = feed_sys[t];
    assign o_siso_in[t].par  = feed_par[t];
    assign o_siso_in[t].apri = net_apri[t];
  end

  // ===========================================================================
  // CRC early stop
  // ===========================================================================

  if (EARLY_STOP_EN) begin : g_crc
    logic [CRC_W-1:0] acc      [P_MAX];
    logic [CRC_W-1:0] total;
    logic             crc_ok_r;

    for (genvar t = 0; t < P_MAX; t++) begin : g_siso
      htd_crc_acc u_acc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_init (half_start && half[0]),
        .i_seed (ctx.crc_seed[t]),
        .i_poly (ctx.job.desc.crc_poly),
        .i_step (crc_step),
        .i_hd   (i_siso_out[t].hd),
        .o_acc  (acc[t])
      );
    end

    // partial sums of the active SISOs only
    always_comb begin
      total = '0;
      for (int t = 0; t < P_MAX; t++) begin
        if ((t >> ctx.job.p_log2) == 0) begin
          total = total ^ acc[t];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        crc_ok_r <= 1'b0;
      end else begin
        crc_ok_r <= (total == '0);
      end
    end

    assign crc_ok = crc_ok_r;
  end else begin : g_no_crc
    assign crc_ok = 1'b0;
  end

  // ===========================================================================
  // Drain records
  // ===========================================================================

  logic                  drain_full;
  logic                  drain_empty;
  logic [   DRAIN_W-1:0] drain_data;
  logic [DRAIN_LV_W-1:0] drain_level;

  htd_fifo #(
    .WIDTH(DRAIN_W),
    .DEPTH(DRAIN_DEPTH)
  ) u_drain (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (drain_push),
    .i_data (drain_rec),
    .o_full (drain_full),
    .i_pop  (i_drain_ready),
    .o_data (drain_data),
    .o_empty(drain_empty),
    .o_level(drain_level)
  );

  assign o_drain_valid = !drain_empty;
  assign o_drain       = htd_drain_t'(drain_data);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_push |-> !drain_full)
  else $error("htd_dec_core: drain record pushed into a full queue");

  a_drain_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(drain_level) <= DRAIN_DEPTH);

  a_drain_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_ready |-> o_drain_valid)
  else $error("htd_dec_core: drain pop without a record");

  a_drain_after_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_push |-> !wr_pipe_busy && !net_wr_busy)
  else $error("htd_dec_core: job handed to the drain with writes in flight");

  a_agu_ready_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_start && !half[0] |-> agu_ready)
  else $error("htd_dec_core: interleaved half-iteration before the QPP set-up");

  a_llr_reads_in_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_rd_en |-> o_dec_active)
  else $error("htd_dec_core: LLR read outside a decode");

  a_llr_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_free |=> !o_llr_free)
  else $error("htd_dec_core: LLR rows freed twice");
`endif

endmodule
