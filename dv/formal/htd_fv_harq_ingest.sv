// -----------------------------------------------------------------------------
// htd_fv_harq_ingest.sv : HARQ accumulate port proof harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_harq_ingest
  import htd_harq_pkg::*;
#(
  parameter int WBUF_N = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // input stream, any framing
  input logic                       i_soft_tvalid,
  input logic [IN_LANES*SOFT_W-1:0] i_soft_tdata,
  input logic                       i_soft_tlast,
  input logic                       i_soft_tuser,

  // next job of the accumulate stage
  input logic                   i_start,
  input harq_desc_t             i_desc,
  input logic       [BUF_W-1:0] i_buffer,

  // saturation flags of the working buffer
  input logic i_acc_sat
);

  localparam int COUNT_W = E_W + 1;

  // ===========================================================================
  // Ingest
  // ===========================================================================

  logic                         acc_start_r;
  harq_ctx_t                    ctx_r;
  logic                         soft_tready;
  logic                         acc_done;
  harq_acc_result_t             acc_result;
  logic                         acc_valid;
  logic             [BUF_W-1:0] acc_buffer;
  harq_run_t                    acc_run       [SB_N];
  /* verilator lint_off UNUSEDSIGNAL */  // soft values and error events are checked by the unit tests
  soft_t            [LANES-1:0] acc_soft      [SB_N];
  logic                         framing_event;
  logic                         discard_event;
  /* verilator lint_on UNUSEDSIGNAL */

  htd_harq_ingest u_ingest (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_soft_tvalid  (i_soft_tvalid),
    .o_soft_tready  (soft_tready),
    .i_soft_tdata   (i_soft_tdata),
    .i_soft_tlast   (i_soft_tlast),
    .i_soft_tuser   (i_soft_tuser),
    .i_acc_start    (acc_start_r),
    .i_acc_ctx      (ctx_r),
    .o_acc_done     (acc_done),
    .o_acc_result   (acc_result),
    .o_acc_valid    (acc_valid),
    .o_acc_buffer   (acc_buffer),
    .o_acc_run      (acc_run),
    .o_acc_soft     (acc_soft),
    .i_acc_sat      (i_acc_sat),
    .o_framing_event(framing_event),
    .o_discard_event(discard_event)
  );

  // ===========================================================================
  // Accumulate stage of the job controller
  // ===========================================================================

  // The controller pulses the start of an idle unit with a context derived
  // from a valid descriptor and holds that context until the next start.
  logic init_r = 1'b1;
  logic busy_r;
  logic start_ok;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign start_ok = i_rst_n && i_start && !busy_r && !acc_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_start_r <= 1'b0;
      busy_r      <= 1'b0;
    end else begin
      acc_start_r <= start_ok;
      busy_r      <= acc_start_r || (busy_r && !acc_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_ok) begin
      ctx_r.job    <= htd_fv_harq_rules::job_of(i_desc, '0);
      ctx_r.buffer <= i_buffer;
    end
  end

  u_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  u_valid_job :
  assume property (@(posedge i_clk) !start_ok || (htd_fv_harq_rules::desc_valid(
      i_desc
  ) && (32'(i_buffer) < WBUF_N)));

  // AXI4-Stream source holds a waiting beat
  logic                       wait_r;
  logic [IN_LANES*SOFT_W-1:0] wait_data_r;
  logic                       wait_user_r;
  logic                       wait_last_r;

  always_ff @(posedge i_clk) begin
    wait_r      <= i_rst_n && i_soft_tvalid && !soft_tready;
    wait_data_r <= i_soft_tdata;
    wait_user_r <= i_soft_tuser;
    wait_last_r <= i_soft_tlast;
  end

  u_stream_held :
  assume property (@(posedge i_clk) init_r || !i_rst_n || !wait_r
                   || (i_soft_tvalid && (i_soft_tdata == wait_data_r)
                       && (i_soft_tuser == wait_user_r) && (i_soft_tlast == wait_last_r)));

  // ===========================================================================
  // Positions of the enabled lanes
  // ===========================================================================

  localparam int POS_W = NCB_W + 2;
  localparam int BANK_W = $clog2(BANKS);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BANK_W-1:0] bank_t;

  int   lanes_now;
  logic banks_apart;
  logic runs_in_rows;
  logic runs_placed;
  logic words_shared;

  // Lane l of sub-block i is element (row + l, column) of that matrix, and
  // the column is P(j) of its circular-buffer column j.
  always_comb begin
    pos_t rows;
    pos_t k_pi;
    pos_t dummies;
    pos_t threshold;
    rows         = pos_t'(ctx_r.job.r);
    k_pi         = rows << COL_W;
    dummies      = pos_t'(ctx_r.job.nd);
    threshold    = dummies + pos_t'(ctx_r.job.desc.f);
    lanes_now    = 0;
    banks_apart  = 1'b1;
    runs_in_rows = 1'b1;
    runs_placed  = 1'b1;
    for (int sb = 0; sb < SB_N; sb++) begin
      logic [COL_W+R_W-1:0] column_start;
      column_start = (COL_W + R_W)'(column_perm(acc_run[sb].column)) * (COL_W + R_W)'(ctx_r.job.r);
      for (int lane = 0; lane < LANES; lane++) begin
        pos_t  row;
        pos_t  y;
        pos_t  p;
        bank_t bank;
        row  = pos_t'(acc_run[sb].row) + pos_t'(lane);
        y    = (row << COL_W) | pos_t'(acc_run[sb].column);
        bank = bank_t'(row) + bank_t'(acc_run[sb].column);
        p    = pos_t'(column_start) + row;
        if (sb != 0) begin
          p = k_pi + (p << 1) + pos_t'(sb - 1);
        end
        if (acc_run[sb].en[lane]) begin
          lanes_now++;
          runs_in_rows &= (row < rows);
          runs_placed &= (p < pos_t'(ctx_r.job.desc.ncb));
          if (sb == 2) begin
            // y + 1 is at most K_Pi here, so the wrap needs no divide
            runs_placed &= ((y + 1 == k_pi) ? (dummies == '0) : (y + 1 >= dummies));
          end else begin
            runs_placed &= (y >= threshold);
          end
          for (int other = lane + 1; other < LANES; other++) begin
            if (acc_run[sb].en[other]
                && (bank == bank_t'(pos_t'(acc_run[sb].row) + pos_t'(other) + pos_t'(acc_run[sb].column)))) begin
              banks_apart = 1'b0;
            end
          end
        end
      end
    end
  end

  // Sub-blocks 1 and 2 share each bank's macro word, so where both reach
  // one bank they must reach the same row and column half. Bank b holds
  // lane (b - row - column) mod 16 of a run.
  always_comb begin
    words_shared = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_t lane1;
      bank_t lane2;
      lane1 = bank_t'(bank) - bank_t'(acc_run[1].row) - bank_t'(acc_run[1].column);
      lane2 = bank_t'(bank) - bank_t'(acc_run[2].row) - bank_t'(acc_run[2].column);
      if (acc_run[1].en[lane1] && acc_run[2].en[lane2]
          && (((pos_t'(acc_run[1].row) + pos_t'(lane1)) != (pos_t'(acc_run[2].row) + pos_t'(lane2)))
              || (acc_run[1].column[COL_W-1] != acc_run[2].column[COL_W-1]))) begin
        words_shared = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Values placed per job
  // ===========================================================================

  logic [COUNT_W-1:0] placed_r;
  logic [COUNT_W-1:0] placed_now;
  logic               discard_job;
  logic               result_ok;

  assign discard_job = (ctx_r.job.desc.mode == MODE_DISCARD);
  assign placed_now = placed_r + (acc_valid ? COUNT_W'(lanes_now) : '0);
  assign result_ok   = discard_job ? (placed_now == '0)
                                   : (placed_now == COUNT_W'(acc_result.received));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || acc_start_r) begin
      placed_r <= '0;
    end else begin
      placed_r <= placed_now;
    end
  end

  // ===========================================================================
  // Ingest state against the placed count
  // ===========================================================================

  // Values of a beat enter the walk over one or more cycles and are counted
  // as received only when its last value is placed. Every lane the checker
  // counts is therefore either received or part of the beat being placed,
  // which makes the count check inductive.
  logic [COUNT_W-1:0] in_walk;
  logic [COUNT_W-1:0] partial;
  logic               job_ok;
  logic               partial_ok;
  logic               lanes_ok;
  logic               count_ok;

  always_comb begin
    in_walk = '0;
    if (u_ingest.u_walk.op_valid_r) begin
      in_walk = in_walk + COUNT_W'(u_ingest.u_walk.op_take_r);
    end
    if (u_ingest.u_walk.s1_valid_r) begin
      in_walk = in_walk + COUNT_W'($countones(u_ingest.u_walk.s1_in_r));
    end
    if (acc_valid) begin
      in_walk = in_walk + COUNT_W'(lanes_now);
    end
  end

  assign partial = COUNT_W'(u_ingest.u_walk.offset_r);

  // the job flags of the unit follow the controller's start and done
  assign job_ok = (busy_r == (u_ingest.open_r || u_ingest.drain_r))
                  && !(u_ingest.open_r && u_ingest.drain_r)
                  && (!busy_r || ((u_ingest.discard_job_r == discard_job)
                                  && (u_ingest.e_r == ctx_r.job.desc.e)
                                  && (32'(u_ingest.last_beat_r)
                                      == (32'(ctx_r.job.desc.e) - 1) / IN_LANES)
                                  && (32'(u_ingest.last_count_r)
                                      == (32'(ctx_r.job.desc.e) - 1) % IN_LANES + 1)
                                  && (ctx_r.job.desc.e != '0)))
                  && (!u_ingest.open_r || ((u_ingest.beats_r <= u_ingest.last_beat_r)
                                           && (u_ingest.counted_end_r
                                               == (u_ingest.beats_r == u_ingest.last_beat_r))
                                           && (u_ingest.started_r == (u_ingest.beats_r != '0))
                                           && (32'(u_ingest.received_r)
                                               == IN_LANES * 32'(u_ingest.beats_r))))
                  && (!u_ingest.drain_r || (u_ingest.received_r <= u_ingest.e_r))
                  && (!u_ingest.carry_valid_r || !(u_ingest.open_r && u_ingest.started_r));

  // A beat in the middle of its placement is still offered, unchanged.
  assign partial_ok = (u_ingest.u_walk.offset_r == '0)
                      || (u_ingest.open_r && !u_ingest.discard_job_r
                          && (32'(u_ingest.u_walk.offset_r) < 32'(u_ingest.beat_count))
                          && (u_ingest.carry_valid_r
                              || (wait_r && (u_ingest.started_r ? !wait_user_r : wait_user_r))));

  assign lanes_ok = !u_ingest.u_walk.op_valid_r
                    || ((u_ingest.u_walk.op_take_r != '0)
                        && (32'(u_ingest.u_walk.op_offset_r) + 32'(u_ingest.u_walk.op_take_r)
                            <= IN_LANES));

  // A DISCARD job places nothing, and an idle walk holds nothing.
  always_comb begin
    if (!busy_r) begin
      count_ok = !u_ingest.u_walk.op_valid_r && !u_ingest.u_walk.s1_valid_r && !acc_valid
                 && (partial == '0);
    end else if (discard_job) begin
      count_ok = (placed_r == '0) && (in_walk == '0) && (partial == '0);
    end else begin
      count_ok = (placed_r + in_walk == COUNT_W'(acc_result.received) + partial);
    end
  end

  // ===========================================================================
  // Walk state against the placed positions
  // ===========================================================================

  // Every column the planner has issued, and the one the head is placing,
  // holds only placed positions, numbered as the head numbers its values.
  // With the planner's place in the circular buffer this makes the position
  // check inductive.
  localparam int COLUMN_VALUES = 2 * R_MAX;
  localparam int COL_QUEUE_N = 4;
  localparam int COL_PTR_W = $clog2(COL_QUEUE_N);

  // non-NULL position below N_cb inside the job's matrices
  function automatic logic lane_placed(input harq_job_t job, input int sb,
                                       input logic [ROW_W-1:0] row, input logic [COL_W-1:0] column);
    pos_t                 rows;
    pos_t                 k_pi;
    pos_t                 dummies;
    pos_t                 y;
    pos_t                 p;
    logic [COL_W+R_W-1:0] column_start;
    logic                 placed;
    rows         = pos_t'(job.r);
    k_pi         = rows << COL_W;
    dummies      = pos_t'(job.nd);
    y            = (pos_t'(row) << COL_W) | pos_t'(column);
    column_start = (COL_W + R_W)'(column_perm(column)) * (COL_W + R_W)'(job.r);
    p            = pos_t'(column_start) + pos_t'(row);
    if (sb != 0) begin
      p = k_pi + (p << 1) + pos_t'(sb - 1);
    end
    placed = (pos_t'(row) < rows) && (p < pos_t'(job.desc.ncb));
    if (sb == 2) begin
      placed &= (y + 1 == k_pi) ? (dummies == '0) : (y + 1 >= dummies);
    end else begin
      placed &= (y >= dummies + pos_t'(job.desc.f));
    end
    return placed;
  endfunction

  // every value of a planned column, numbered as the walk head numbers it
  function automatic logic column_placed(input harq_job_t job, input harq_col_t col);
    logic placed;
    placed = (32'(col.count) <= COLUMN_VALUES);
    for (int value = 0; value < COLUMN_VALUES; value++) begin
      int position;
      int row_step;
      int sb;
      position = value - (col.region ? int'(col.only_rows) : 0);
      if (!col.region) begin
        sb       = 0;
        row_step = position;
      end else if (position < 0) begin
        sb       = 2;
        row_step = position;
      end else begin
        sb       = position[0] ? 2 : 1;
        row_step = position >>> 1;
      end
      if (value < int'(col.count)) begin
        placed &= lane_placed(job, sb, ROW_W'(row_step + int'(col.null_rows)), col.column);
      end
    end
    return placed;
  endfunction

  logic context_valid;
  logic context_derived;
  logic head_placed;
  logic context_ok;
  logic planner_ok;
  logic columns_ok;
  logic head_ok;

  assign context_valid   = htd_fv_harq_rules::desc_valid(ctx_r.job.desc);
  assign context_derived = htd_fv_harq_rules::job_derived(ctx_r.job);
  assign context_ok      = !(acc_start_r || busy_r) || (context_valid && context_derived);

  // the planner's column starts at position R j, or K_Pi + 2 R j in region 1
  always_comb begin
    int rows;
    int threshold;
    int base;
    rows = int'(ctx_r.job.r);
    threshold = int'(ctx_r.job.nd) + int'(ctx_r.job.desc.f);
    base      = u_ingest.u_walk.u_cols.region_r
                ? COLUMNS * rows + 2 * rows * int'(u_ingest.u_walk.u_cols.j_r)
                : rows * int'(u_ingest.u_walk.u_cols.j_r);
    planner_ok = !busy_r
                 || (u_ingest.u_walk.u_cols.on_r
                     && (u_ingest.u_walk.u_cols.r_r == ctx_r.job.r)
                     && (32'(u_ingest.u_walk.u_cols.r2_r) == 2 * rows)
                     && (u_ingest.u_walk.u_cols.ncb_r == ctx_r.job.desc.ncb)
                     && (u_ingest.u_walk.u_cols.nd_r == ctx_r.job.nd)
                     && (int'(u_ingest.u_walk.u_cols.thr_r) == threshold)
                     && (int'(u_ingest.u_walk.u_cols.first_null_rows_r)
                         == 1 + int'(threshold > COLUMNS) + int'(threshold > 2 * COLUMNS))
                     && (int'(u_ingest.u_walk.u_cols.base_r) == base)
                     && (u_ingest.u_walk.u_cols.base_r < ctx_r.job.desc.ncb));
  end

  // planned and queued columns
  always_comb begin
    columns_ok = (32'(u_ingest.u_walk.u_cols.level_r) <= COL_QUEUE_N)
                 && (u_ingest.u_walk.u_cols.wr_ptr_r
                     == u_ingest.u_walk.u_cols.rd_ptr_r + COL_PTR_W'(u_ingest.u_walk.u_cols.level_r));
    if (busy_r && u_ingest.u_walk.u_cols.p1_valid_r) begin
      columns_ok &= column_placed(ctx_r.job, u_ingest.u_walk.u_cols.planned);
    end
    for (int entry = 0; entry < COL_QUEUE_N; entry++) begin
      harq_col_t queued;
      queued = harq_col_t'(u_ingest.u_walk.u_cols.u_queue.mem_r[u_ingest.u_walk.u_cols.rd_ptr_r
                                                                 + COL_PTR_W'(entry)]);
      if (busy_r && (entry < int'(u_ingest.u_walk.u_cols.level_r))) begin
        columns_ok &= column_placed(ctx_r.job, queued);
      end
    end
  end

  // the column being placed
  assign head_placed = column_placed(ctx_r.job, u_ingest.u_walk.cur_r);
  assign head_ok = !busy_r || !u_ingest.u_walk.cur_valid_r
                   || (((32'(u_ingest.u_walk.cur_taken_r) + 32'(u_ingest.u_walk.cur_avail_r))
                        == 32'(u_ingest.u_walk.cur_r.count)) && head_placed);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_banks_apart"});
    htd_sva_tally::expect_property({scope, ".a_runs_in_rows"});
    htd_sva_tally::expect_property({scope, ".a_runs_placed"});
    htd_sva_tally::expect_property({scope, ".a_words_shared"});
    htd_sva_tally::expect_property({scope, ".a_lanes_per_cycle"});
    htd_sva_tally::expect_property({scope, ".a_run_buffer"});
    htd_sva_tally::expect_property({scope, ".a_in_job"});
    htd_sva_tally::expect_property({scope, ".a_values_placed"});
    htd_sva_tally::expect_property({scope, ".a_inv_job"});
    htd_sva_tally::expect_property({scope, ".a_inv_partial"});
    htd_sva_tally::expect_property({scope, ".a_inv_lanes"});
    htd_sva_tally::expect_property({scope, ".a_inv_count"});
    htd_sva_tally::expect_property({scope, ".a_inv_context"});
    htd_sva_tally::expect_property({scope, ".a_inv_planner"});
    htd_sva_tally::expect_property({scope, ".a_inv_columns"});
    htd_sva_tally::expect_property({scope, ".a_inv_head"});
    htd_sva_tally::expect_property({scope, ".s_run"});
    htd_sva_tally::expect_property({scope, ".s_in_job"});
    htd_sva_tally::expect_property({scope, ".s_values_placed"});
  end
`endif

  // conflict-free banks and runs inside the job's matrices
  a_banks_apart :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || banks_apart)
    `HTD_FV_COUNT(".a_banks_apart");
  a_runs_in_rows :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || runs_in_rows)
    `HTD_FV_COUNT(".a_runs_in_rows");
  a_runs_placed :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || runs_placed)
    `HTD_FV_COUNT(".a_runs_placed");
  a_words_shared :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || words_shared)
    `HTD_FV_COUNT(".a_words_shared");
  a_lanes_per_cycle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || (lanes_now <= IN_LANES))
    `HTD_FV_COUNT(".a_lanes_per_cycle");
  a_run_buffer :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_valid || (acc_buffer == ctx_r.buffer))
    `HTD_FV_COUNT(".a_run_buffer");

  // traffic only inside a job
  a_in_job :
  assert property (@(posedge i_clk) init_r || !i_rst_n || busy_r || !(acc_valid || soft_tready || acc_done))
    `HTD_FV_COUNT(".a_in_job");

  // every received value reaches exactly one lane, none merged or dropped
  a_values_placed :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !acc_done || result_ok)
    `HTD_FV_COUNT(".a_values_placed");

  // invariants that make the count and position checks inductive
  a_inv_job :
  assert property (@(posedge i_clk) init_r || !i_rst_n || job_ok) `HTD_FV_COUNT(".a_inv_job");
  a_inv_partial :
  assert property (@(posedge i_clk) init_r || !i_rst_n || partial_ok)
    `HTD_FV_COUNT(".a_inv_partial");
  a_inv_lanes :
  assert property (@(posedge i_clk) init_r || !i_rst_n || lanes_ok) `HTD_FV_COUNT(".a_inv_lanes");
  a_inv_count :
  assert property (@(posedge i_clk) init_r || !i_rst_n || count_ok) `HTD_FV_COUNT(".a_inv_count");

  a_inv_context :
  assert property (@(posedge i_clk) init_r || !i_rst_n || context_ok)
    `HTD_FV_COUNT(".a_inv_context");
  a_inv_planner :
  assert property (@(posedge i_clk) init_r || !i_rst_n || planner_ok)
    `HTD_FV_COUNT(".a_inv_planner");
  a_inv_columns :
  assert property (@(posedge i_clk) init_r || !i_rst_n || columns_ok)
    `HTD_FV_COUNT(".a_inv_columns");
  a_inv_head :
  assert property (@(posedge i_clk) init_r || !i_rst_n || head_ok) `HTD_FV_COUNT(".a_inv_head");

  // The assumptions leave both regions, column ends and whole jobs possible.
  c_region_one :
  cover property (@(posedge i_clk)
    !init_r && i_rst_n && acc_valid && (acc_run[1].en != '0) && (acc_run[2].en != '0));
  c_split_beat :
  cover property (@(posedge i_clk) !init_r && i_rst_n && busy_r && i_soft_tvalid && !soft_tready
                  && (placed_r != '0));
  c_job_done :
  cover property (@(posedge i_clk)
    !init_r && i_rst_n && acc_done && !discard_job && (32'(acc_result.received) > 2 * IN_LANES));
  c_wrap :
  cover property (@(posedge i_clk)
    !init_r && i_rst_n && acc_done && !discard_job
    && (32'(acc_result.received) > 32'(ctx_r.job.desc.ncb) - 32'(ctx_r.job.k0)));

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_run :
  assert property (acc_valid |-> banks_apart && runs_in_rows && runs_placed && words_shared
                                 && (lanes_now <= IN_LANES) && (acc_buffer == ctx_r.buffer))
  else htd_sva_tally::fail({scope, ".s_run"});
  c_run :
  cover property (acc_valid) htd_sva_tally::hit({scope, ".s_run"});

  s_in_job :
  assert property (acc_valid || soft_tready || acc_done |-> busy_r)
  else htd_sva_tally::fail({scope, ".s_in_job"});
  c_in_job :
  cover property (soft_tready) htd_sva_tally::hit({scope, ".s_in_job"});

  s_values_placed :
  assert property (acc_done |-> result_ok)
  else htd_sva_tally::fail({scope, ".s_values_placed"});
  c_values_placed :
  cover property (acc_done && !discard_job) htd_sva_tally::hit({scope, ".s_values_placed"});
`endif

endmodule
