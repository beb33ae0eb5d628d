// -----------------------------------------------------------------------------
// htd_llr_feed.sv : LLR row read-ahead and pair selection
// -----------------------------------------------------------------------------

module htd_llr_feed
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // schedule at the generator, parity-select and systematic-select stages
  /* verilator lint_off UNUSEDSIGNAL */  // each stage needs a few slot fields
  input htd_sched_t i_sched_gen,
  input htd_sched_t i_sched_par,
  input htd_sched_t i_sched_sys,
  /* verilator lint_on UNUSEDSIGNAL */

  // rows of the decoding job
  input logic [LLR_ROW_AW-1:0] i_llr_base,
  input logic [       L_W-1:0] i_l,

  // LLR buffer read port
  output logic                  o_llr_rd_en,
  output logic [LLR_ROW_AW-1:0] o_llr_rd_row,
  input  logic [     ROW_W-1:0] i_llr_rd_data[P_MAX],

  // channel LLRs at the SISO inputs
  output logic [1:0][LLR_W-1:0] o_sys[P_MAX],
  output logic [1:0][LLR_W-1:0] o_par[P_MAX]
);

  localparam int ROW_PAIRS = LANES / 2;
  localparam int PAIR_W = 2 * LLR_W;
  localparam int SEG_ROW_W = PERIOD_W + 1;

  // ===========================================================================
  // Row reads
  // ===========================================================================

  // A window reads its upper row for cycles 0-7 and its lower row for cycles
  // 8-15. Both are fetched at those fixed boundaries even when the last window
  // starts later, which keeps at most two reads in any eight cycles.
  logic                  row_run;
  logic                  upper_used;
  logic                  par_req;
  logic [ SEG_ROW_W-1:0] seg_row;
  logic [LLR_ROW_AW-1:0] section_rows;
  logic [LLR_ROW_AW-1:0] par_section;

  assign row_run      = i_sched_gen.active && !i_sched_gen.prologue
                     && (i_sched_gen.period < PERIOD_W'(i_sched_gen.nwin));
  assign upper_used   = (i_sched_gen.period != PERIOD_W'(i_sched_gen.nwin - NWIN_W'(1)))
                     || (i_sched_gen.last_pairs > PAIRS_W'(ROW_PAIRS));
  assign par_req      = row_run && (((i_sched_gen.cycle == '0) && upper_used)
                                 || (i_sched_gen.cycle == CYCLE_W'(ROW_PAIRS)));
  assign seg_row = {i_sched_gen.period, i_sched_gen.cycle == '0};
  assign section_rows = LLR_ROW_AW'((i_l + L_W'(LANES - 1)) >> $clog2(LANES));
  assign par_section = (i_sched_gen.pass == PASS_NAT) ? section_rows : section_rows << 1;

  logic                  rd_en_r;
  logic [LLR_ROW_AW-1:0] rd_row_r;
  logic                  rd_par_r;
  logic                  sys_pending_r;
  logic [ SEG_ROW_W-1:0] sys_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r       <= 1'b0;
      rd_par_r      <= 1'b0;
      sys_pending_r <= 1'b0;
    end else begin
      rd_en_r       <= par_req || sys_pending_r;
      rd_par_r      <= par_req;
      sys_pending_r <= par_req && (i_sched_gen.pass == PASS_NAT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (par_req) begin
      rd_row_r  <= i_llr_base + par_section + LLR_ROW_AW'(seg_row);
      sys_row_r <= seg_row;
    end else if (sys_pending_r) begin
      rd_row_r <= i_llr_base + LLR_ROW_AW'(sys_row_r);
    end
  end

  assign o_llr_rd_en  = rd_en_r;
  assign o_llr_rd_row = rd_row_r;

  // ===========================================================================
  // Row registers
  // ===========================================================================

  logic             load_r;
  logic             load_par_r;
  logic [ROW_W-1:0] par_row_r     [P_MAX];
  logic [ROW_W-1:0] sys_row_data_r[P_MAX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r     <= 1'b0;
      load_par_r <= 1'b0;
    end else begin
      load_r     <= rd_en_r;
      load_par_r <= rd_par_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < P_MAX; b++) begin
      if (load_r && load_par_r) begin
        par_row_r[b] <= i_llr_rd_data[b];
      end
      if (load_r && !load_par_r) begin
        sys_row_data_r[b] <= i_llr_rd_data[b];
      end
    end
  end

  // ===========================================================================
  // Pair selection
  // ===========================================================================

  // pair j = 15 - cycle sits in lanes 2(j mod 8) and 2(j mod 8) + 1
  logic [$clog2(ROW_PAIRS)-1:0] par_lane;
  logic [$clog2(ROW_PAIRS)-1:0] sys_lane;
  logic                         par_take;
  logic                         sys_take;

  assign par_lane = ~i_sched_par.cycle[$clog2(ROW_PAIRS)-1:0];
  assign sys_lane = ~i_sched_sys.cycle[$clog2(ROW_PAIRS)-1:0];
  assign par_take = i_sched_par.bwd_valid;
  assign sys_take = i_sched_sys.bwd_valid && (i_sched_sys.pass == PASS_NAT);

  logic [PAIR_W-1:0] par_mid_r[P_MAX];
  logic [PAIR_W-1:0] par_out_r[P_MAX];
  logic [PAIR_W-1:0] sys_out_r[P_MAX];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < P_MAX; b++) begin
      par_mid_r[b] <= par_take ? par_row_r[b][par_lane*PAIR_W+:PAIR_W] : '0;
      par_out_r[b] <= par_mid_r[b];
      sys_out_r[b] <= sys_take ? sys_row_data_r[b][sys_lane*PAIR_W+:PAIR_W] : '0;
    end
  end

  for (genvar b = 0; b < P_MAX; b++) begin : g_out
    assign o_par[b] = par_out_r[b];
    assign o_sys[b] = sys_out_r[b];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_read_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(par_req && sys_pending_r))
  else $error("htd_llr_feed: parity and systematic reads in one cycle");

  a_two_reads_in_eight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) par_req |-> !$past(
      par_req, 1
  ) && !$past(
      par_req, 2
  ) && !$past(
      par_req, 3
  ))
  else $error("htd_llr_feed: row reads closer than the schedule allows");
`endif

endmodule
