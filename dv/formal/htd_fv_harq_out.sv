// -----------------------------------------------------------------------------
// htd_fv_harq_out.sv : HARQ output block framing proof harness
// -----------------------------------------------------------------------------

`include "htd_fv_check.svh"

module htd_fv_harq_out
  import htd_harq_pkg::*;
#(
  parameter int WBUF_N    = 2,
  parameter bit FAIR      = 1'b1,
  parameter int READY_GAP = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // next job of the output stage and its abort flag
  input logic                   i_start,
  input harq_desc_t             i_desc,
  input logic       [BUF_W-1:0] i_buffer,
  input logic                   i_abort,

  // working-buffer read data, any value
  input val_t [LANES-1:0] i_outr_data[SB_N],

  input logic i_llr_tready
);

  localparam int BEAT_W = OUT_LANES * SOFT_W;
  localparam int BEATS_MAX = 3 * ((K_MAX + OUT_LANES - 1) / OUT_LANES) + 1;
  localparam int SENT_W = $clog2(BEATS_MAX + 1);
  localparam int TAIL_LANES = 12;
  localparam int LOW_W = $clog2(READY_GAP + 1);

  // Priming takes a read latency and the gearbox, and every beat waits at
  // most READY_GAP cycles for TREADY.
  localparam int DONE_BOUND = 2 * WBUF_RD_LAT + 12 + READY_GAP * BEATS_MAX;
  localparam int WAIT_W = $clog2(DONE_BOUND + 2);

  // ===========================================================================
  // Output former
  // ===========================================================================

  logic                    start_r;
  harq_ctx_t               ctx_r;
  logic                    abort_r;
  logic                    out_first;
  logic                    out_done;
  /* verilator lint_off UNUSEDSIGNAL */  // read addresses are checked by the working-buffer tests
  logic       [ BUF_W-1:0] outr_buffer;
  harq_half_t              outr_half   [SB_N];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    llr_tvalid;
  logic       [BEAT_W-1:0] llr_tdata;
  logic                    llr_tlast;
  logic                    llr_tuser;

  htd_harq_out u_out (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_out_start  (start_r),
    .i_out_ctx    (ctx_r),
    .i_out_abort  (abort_r),
    .o_out_first  (out_first),
    .o_out_done   (out_done),
    .o_outr_buffer(outr_buffer),
    .o_outr_half  (outr_half),
    .i_outr_data  (i_outr_data),
    .o_llr_tvalid (llr_tvalid),
    .i_llr_tready (i_llr_tready),
    .o_llr_tdata  (llr_tdata),
    .o_llr_tlast  (llr_tlast),
    .o_llr_tuser  (llr_tuser)
  );

  // ===========================================================================
  // Output stage of the job controller
  // ===========================================================================

  // The controller starts an idle former with a context held until the next
  // start. Its abort flag can rise until the first beat is shown and holds
  // from then on.
  logic init_r = 1'b1;
  logic busy_r;
  logic shown_r;
  logic start_ok;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign start_ok = i_rst_n && i_start && !busy_r && !start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      busy_r  <= 1'b0;
      shown_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      start_r <= start_ok;
      busy_r  <= start_r || (busy_r && !out_done);
      shown_r <= !start_r && (shown_r || out_first);
      if (start_ok) begin
        abort_r <= i_abort;
      end else if (!shown_r && !out_first) begin
        abort_r <= abort_r || i_abort;
      end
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
  ) && (i_desc.mode != MODE_DISCARD) && (32'(i_buffer) < WBUF_N)));

  logic [LOW_W-1:0] low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_llr_tready) begin
      low_r <= '0;
    end else if (low_r != '1) begin
      low_r <= low_r + LOW_W'(1);
    end
  end

  // Fairness for the bound: TREADY is high at least once in every READY_GAP
  // cycles.
  if (FAIR) begin : g_fair
    u_ready_fair :
    assume property (@(posedge i_clk) !i_rst_n || i_llr_tready || (32'(low_r) < READY_GAP - 1));
  end

  // ===========================================================================
  // Beats of the block
  // ===========================================================================

  logic [SENT_W-1:0] sent_r;
  logic [SENT_W-1:0] section_beat_r;
  logic [       1:0] section_r;
  logic              tail_sent_r;
  logic              zero_block_r;
  logic              transfer;
  logic [SENT_W-1:0] block_last;
  logic [SENT_W-1:0] section_last;

  assign transfer     = llr_tvalid && i_llr_tready;
  assign block_last   = SENT_W'(htd_fv_harq_rules::block_beats(ctx_r.job.desc.k)) - SENT_W'(1);
  assign section_last = SENT_W'((K_W'(ctx_r.job.desc.k) + K_W'(OUT_LANES - 1)) >> 4) - SENT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_r) begin
      sent_r         <= '0;
      section_beat_r <= '0;
      section_r      <= '0;
      tail_sent_r    <= 1'b0;
    end else if (transfer) begin
      sent_r <= llr_tlast ? '0 : sent_r + SENT_W'(1);
      if (section_beat_r == section_last) begin
        section_beat_r <= '0;
        section_r      <= section_r + 2'd1;
      end else begin
        section_beat_r <= section_beat_r + SENT_W'(1);
      end
      if (llr_tlast) begin
        tail_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_first) begin
      zero_block_r <= abort_r;
    end
  end

  // lanes past K in the last beat of a section, and the unused tail lanes
  logic [BEAT_W-1:0] pad_mask;

  always_comb begin
    pad_mask = '0;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      if ((section_r == 2'd3) ? (lane >= TAIL_LANES)
          : ({(K_W - 4)'(section_beat_r), 4'(lane)} >= ctx_r.job.desc.k)) begin
        pad_mask[lane*SOFT_W+:SOFT_W] = '1;
      end
    end
  end

  // the beat waiting for TREADY
  logic              wait_r;
  logic [BEAT_W-1:0] tdata_r;
  logic              tlast_r;
  logic              tuser_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= llr_tvalid && !i_llr_tready;
    end
    tdata_r <= llr_tdata;
    tlast_r <= llr_tlast;
    tuser_r <= llr_tuser;
  end

  logic [WAIT_W-1:0] job_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_r) begin
      job_wait_r <= '0;
    end else if (busy_r && (job_wait_r != '1)) begin
      job_wait_r <= job_wait_r + WAIT_W'(1);
    end
  end

  logic flags_ok;
  logic held_ok;
  logic padded_ok;
  logic zero_now;
  logic zero_ok;

  assign flags_ok  = !llr_tvalid || ((llr_tuser == (sent_r == '0)) && (llr_tlast == (sent_r == block_last)));
  assign held_ok   = !wait_r || (llr_tvalid && (llr_tdata == tdata_r) && (llr_tlast == tlast_r)
                                 && (llr_tuser == tuser_r));
  assign padded_ok = !llr_tvalid || ((llr_tdata & pad_mask) == '0);
  assign zero_now = out_first ? abort_r : zero_block_r;
  assign zero_ok = !llr_tvalid || !zero_now || (llr_tdata == '0);

  // ===========================================================================
  // Former state against the block
  // ===========================================================================

  // Every beat the former has issued sits in one place on its way to the
  // port, oldest first: the output register, the beat queue, the gearbox
  // stage and the slot delay. Its index in the block fixes its flags and its
  // zero lanes, which makes the flags and padding checks inductive.
  localparam int INDEX_W = SENT_W + 2;

  // depth of the beat queue and sequencer states of the former
  localparam int QUEUE_N = 8;
  localparam int QUEUE_AW = $clog2(QUEUE_N);
  localparam logic [2:0] FORMER_IDLE = 3'd0;
  localparam logic [2:0] FORMER_BEATS = 3'd2;
  localparam logic [2:0] FORMER_TAIL = 3'd3;
  localparam logic [2:0] FORMER_DRAIN = 3'd4;

  typedef logic [INDEX_W-1:0] index_t;

  // zero lanes of a beat, by its index in the block
  function automatic logic [BEAT_W-1:0] zero_lanes(input index_t index, input index_t beats,
                                                   input logic upper_zero);
    logic [BEAT_W-1:0] mask;
    mask = '0;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      if ((index == 3 * beats) ? (lane >= TAIL_LANES)
          : (upper_zero && (lane >= OUT_LANES / 2)
             && ((index == beats - 1) || (index == 2 * beats - 1) || (index == 3 * beats - 1)))) begin
        mask[lane*SOFT_W+:SOFT_W] = '1;
      end
    end
    return mask;
  endfunction

  function automatic logic beat_ok(input index_t index, input index_t beats, input logic upper_zero,
                                   input logic first, input logic last,
                                   input logic [BEAT_W-1:0] data);
    return (first == (index == '0)) && (last == (index == 3 * beats)) &&
        ((data & zero_lanes(index, beats, upper_zero)) == '0);
  endfunction

  index_t              beats;
  logic                upper_zero;
  index_t              issued;
  index_t              section_start;
  logic   [SENT_W-1:0] harness_index;
  logic                params_ok;
  logic                sequencer_ok;
  logic                fill_ok;
  logic                credits_ok;
  logic                count_ok;
  logic                idle_ok;
  logic                slots_ok;
  logic                gear_ok;
  logic                queue_ok;
  logic                register_ok;
  logic                section_ok;
  logic                shown_ok;

  assign beats      = INDEX_W'(u_out.beats_r);
  assign upper_zero = u_out.upper_zero_r;

  // beats issued so far, by the sequencer state
  always_comb begin
    section_start = (u_out.section_r == 2'd0) ? '0 : (u_out.section_r == 2'd1) ? beats : 2 * beats;
    case (u_out.state_r)
      FORMER_BEATS: issued = section_start + INDEX_W'(u_out.beat_r);
      FORMER_TAIL:  issued = 3 * beats;
      FORMER_DRAIN: issued = 3 * beats + INDEX_W'(1);
      default:      issued = '0;
    endcase
  end

  // registered job fields against the context
  assign params_ok = (!(start_r || busy_r) || ((ctx_r.job.desc.k >= K_W'(K_MIN))
                                               && (32'(ctx_r.job.desc.k) <= K_MAX)
                                               && (ctx_r.job.desc.k[2:0] == 3'd0)
                                               && (K_W'(ctx_r.job.desc.f) + K_W'(K_MIN)
                                                   <= ctx_r.job.desc.k)))
                     && (!busy_r || (((ctx_r.job.desc.k + K_W'(OUT_LANES - 1)) >> 4
                                      == K_W'(u_out.beats_r))
                                     && (upper_zero == ctx_r.job.desc.k[3])
                                     && (u_out.fill_r == ctx_r.job.desc.f)));

  assign sequencer_ok = !busy_r || (u_out.state_r != FORMER_BEATS)
                        || ((u_out.section_r != 2'd3) && (u_out.beat_r < u_out.beats_r));

  // Filler lanes run out before the last beat of a section, so they never
  // meet the zero upper half of that beat.
  always_comb begin
    logic [K_W-1:0] used;
    used = {u_out.beat_r[K_W-5:0], 4'd0};
    fill_ok = !busy_r || (u_out.state_r != FORMER_BEATS)
              || (u_out.fill_left_r == (((u_out.section_r == 2'd2) || (used >= K_W'(u_out.fill_r)))
                                        ? '0 : F_W'(K_W'(u_out.fill_r) - used)));
  end

  // slots in flight hold the credits the queue has not returned
  always_comb begin
    int slot_count;
    slot_count = 0;
    for (int stage = 0; stage < WBUF_RD_LAT; stage++) begin
      slot_count += int'(u_out.slot_r[stage].beat || u_out.slot_r[stage].tail);
    end
    credits_ok = (32'(u_out.pending_r) <= QUEUE_N)
                 && (32'(u_out.pending_r) == 32'(u_out.u_queue.level_r) + 32'(u_out.gear_valid_r) + slot_count);
  end

  assign count_ok = !busy_r || (INDEX_W'(sent_r) + INDEX_W'(u_out.out_valid_r) + INDEX_W'(u_out.pending_r)
                                == issued);
  assign idle_ok  = busy_r ? (!start_r && (tail_sent_r == (u_out.state_r == FORMER_IDLE)))
                  : ((u_out.state_r == FORMER_IDLE) && !u_out.out_valid_r && (u_out.pending_r == '0)
                     && !u_out.done_r);

  // beats in flight, youngest last
  always_comb begin
    index_t index;
    index = INDEX_W'(sent_r) + INDEX_W'(u_out.out_valid_r);
    register_ok = !busy_r || !u_out.out_valid_r || beat_ok(
        INDEX_W'(sent_r), beats, upper_zero, u_out.out_first_r, u_out.out_last_r, u_out.out_data_r);

    queue_ok = u_out.u_queue.wr_ptr_r == u_out.u_queue.rd_ptr_r + QUEUE_AW'(u_out.u_queue.level_r);
    for (int entry = 0; entry < QUEUE_N; entry++) begin
      logic [QUEUE_AW-1:0] address;
      logic [  BEAT_W+1:0] word;
      address = u_out.u_queue.rd_ptr_r + QUEUE_AW'(entry);
      word    = u_out.u_queue.u_store.mem_r[address];
      if (busy_r && (entry < int'(u_out.u_queue.level_r))) begin
        queue_ok = queue_ok && beat_ok(index + INDEX_W'(entry), beats, upper_zero, word[BEAT_W+1],
                                       word[BEAT_W], word[BEAT_W-1:0]);
      end
    end
    index = index + INDEX_W'(u_out.u_queue.level_r);

    gear_ok = !busy_r || !u_out.gear_valid_r ||
        beat_ok(index, beats, upper_zero, u_out.gear_first_r, u_out.gear_last_r, u_out.scaled);
    index = index + INDEX_W'(u_out.gear_valid_r);

    // A beat slot with a zero upper half carries no filler lanes there.
    slots_ok = 1'b1;
    for (int stage = WBUF_RD_LAT - 1; stage >= 0; stage--) begin
      logic beat;
      logic tail;
      logic upper_ok;
      beat = u_out.slot_r[stage].beat;
      tail = u_out.slot_r[stage].tail;
      upper_ok = u_out.slot_r[stage].upper_zero
                 && (32'(u_out.slot_r[stage].fill_n) <= OUT_LANES / 2);
      if (beat || tail) begin
        slots_ok = slots_ok && busy_r && !(beat && tail)
                   && (u_out.slot_r[stage].first == (index == '0)) && (tail == (index == 3 * beats))
                   && (tail || upper_ok || (zero_lanes(index, beats, upper_zero) == '0));
        index = index + INDEX_W'(1);
      end
    end
  end

  // the checker's section counters follow the beats sent
  always_comb begin
    harness_index = (section_r == 2'd0) ? section_beat_r
                  : (section_r == 2'd1) ? SENT_W'(beats) + section_beat_r
                  : (section_r == 2'd2) ? SENT_W'(2 * beats) + section_beat_r
                  : SENT_W'(3 * beats) + section_beat_r;
    section_ok = !busy_r || tail_sent_r
                 || ((harness_index == sent_r)
                     && ((section_r == 2'd3) ? (section_beat_r == '0)
                         : (INDEX_W'(section_beat_r) < beats)));
  end

  // The first beat is reported in the cycle it shows, and only then.
  assign shown_ok = (!wait_r || !u_out.out_new_r)
                    && (!busy_r || (shown_r == (tail_sent_r || (sent_r != '0)
                                                || (u_out.out_valid_r && !u_out.out_new_r))))
                    && (out_done == (busy_r && tail_sent_r));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  string scope;

  initial begin
    scope = $sformatf("%m");
    htd_sva_tally::expect_property({scope, ".a_block_flags"});
    htd_sva_tally::expect_property({scope, ".a_beats_in_job"});
    htd_sva_tally::expect_property({scope, ".a_one_block"});
    htd_sva_tally::expect_property({scope, ".a_done_after_tail"});
    htd_sva_tally::expect_property({scope, ".a_first_mark"});
    htd_sva_tally::expect_property({scope, ".a_beat_held"});
    htd_sva_tally::expect_property({scope, ".a_padding"});
    htd_sva_tally::expect_property({scope, ".a_zero_block"});
    htd_sva_tally::expect_property({scope, ".a_inv_params"});
    htd_sva_tally::expect_property({scope, ".a_inv_sequencer"});
    htd_sva_tally::expect_property({scope, ".a_inv_fill"});
    htd_sva_tally::expect_property({scope, ".a_inv_credits"});
    htd_sva_tally::expect_property({scope, ".a_inv_count"});
    htd_sva_tally::expect_property({scope, ".a_inv_idle"});
    htd_sva_tally::expect_property({scope, ".a_inv_slots"});
    htd_sva_tally::expect_property({scope, ".a_inv_gear"});
    htd_sva_tally::expect_property({scope, ".a_inv_queue"});
    htd_sva_tally::expect_property({scope, ".a_inv_register"});
    htd_sva_tally::expect_property({scope, ".a_inv_sections"});
    htd_sva_tally::expect_property({scope, ".a_inv_shown"});
    htd_sva_tally::expect_property({scope, ".s_block_flags"});
    htd_sva_tally::expect_property({scope, ".s_one_block"});
    htd_sva_tally::expect_property({scope, ".s_done_after_tail"});
    htd_sva_tally::expect_property({scope, ".s_beat_held"});
    htd_sva_tally::expect_property({scope, ".s_padding"});
    if (FAIR) begin
      htd_sva_tally::expect_property({scope, ".a_inv_pace"});
      htd_sva_tally::expect_property({scope, ".a_done_bound"});
      htd_sva_tally::expect_property({scope, ".s_done_bound"});
      $display("%s: done bound %0d cycles after the start", scope, DONE_BOUND);
    end
  end
`endif

  // 3 ceil(K/16) + 1 beats, TUSER on the first and TLAST on the last
  a_block_flags :
  assert property (@(posedge i_clk) init_r || !i_rst_n || flags_ok) `HTD_FV_COUNT(".a_block_flags");
  a_beats_in_job :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !llr_tvalid || busy_r)
    `HTD_FV_COUNT(".a_beats_in_job");
  a_one_block :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !(llr_tvalid && tail_sent_r))
    `HTD_FV_COUNT(".a_one_block");
  a_done_after_tail :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !out_done || (busy_r && tail_sent_r))
    `HTD_FV_COUNT(".a_done_after_tail");
  a_first_mark :
  assert property (@(posedge i_clk)
    init_r || !i_rst_n || (out_first == (llr_tvalid && llr_tuser && !wait_r && busy_r && !shown_r)))
    `HTD_FV_COUNT(".a_first_mark");

  // stream rules and lane contents that need no data model
  a_beat_held :
  assert property (@(posedge i_clk) init_r || !i_rst_n || held_ok) `HTD_FV_COUNT(".a_beat_held");
  a_padding :
  assert property (@(posedge i_clk) init_r || !i_rst_n || padded_ok) `HTD_FV_COUNT(".a_padding");
  a_zero_block :
  assert property (@(posedge i_clk) init_r || !i_rst_n || zero_ok) `HTD_FV_COUNT(".a_zero_block");

  // invariants that make the flags, padding and bound inductive
  a_inv_params :
  assert property (@(posedge i_clk) init_r || !i_rst_n || params_ok) `HTD_FV_COUNT(".a_inv_params");
  a_inv_sequencer :
  assert property (@(posedge i_clk) init_r || !i_rst_n || sequencer_ok)
    `HTD_FV_COUNT(".a_inv_sequencer");
  a_inv_fill :
  assert property (@(posedge i_clk) init_r || !i_rst_n || fill_ok) `HTD_FV_COUNT(".a_inv_fill");
  a_inv_credits :
  assert property (@(posedge i_clk) init_r || !i_rst_n || credits_ok)
    `HTD_FV_COUNT(".a_inv_credits");
  a_inv_count :
  assert property (@(posedge i_clk) init_r || !i_rst_n || count_ok) `HTD_FV_COUNT(".a_inv_count");
  a_inv_idle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || idle_ok) `HTD_FV_COUNT(".a_inv_idle");
  a_inv_slots :
  assert property (@(posedge i_clk) init_r || !i_rst_n || slots_ok) `HTD_FV_COUNT(".a_inv_slots");
  a_inv_gear :
  assert property (@(posedge i_clk) init_r || !i_rst_n || gear_ok) `HTD_FV_COUNT(".a_inv_gear");
  a_inv_queue :
  assert property (@(posedge i_clk) init_r || !i_rst_n || queue_ok) `HTD_FV_COUNT(".a_inv_queue");
  a_inv_register :
  assert property (@(posedge i_clk) init_r || !i_rst_n || register_ok)
    `HTD_FV_COUNT(".a_inv_register");
  a_inv_sections :
  assert property (@(posedge i_clk) init_r || !i_rst_n || section_ok)
    `HTD_FV_COUNT(".a_inv_sections");
  a_inv_shown :
  assert property (@(posedge i_clk) init_r || !i_rst_n || shown_ok) `HTD_FV_COUNT(".a_inv_shown");

  if (FAIR) begin : g_bound
    // The first beat can show WBUF_RD_LAT + 4 cycles into the job, and every
    // later one follows within READY_GAP cycles, because the sequencer runs
    // ahead of the port.
    localparam int SHOW_WAIT = WBUF_RD_LAT + 4;

    logic pace_ok;
    int   due;

    assign due = SHOW_WAIT + READY_GAP * int'(sent_r);
    assign pace_ok = !busy_r || tail_sent_r
                     || ((int'(job_wait_r) < due + READY_GAP)
                         && ((int'(job_wait_r) < due) || u_out.out_valid_r)
                         && ((int'(job_wait_r) < due + READY_GAP - 1) || (32'(low_r) == READY_GAP - 1)));

    a_inv_pace :
    assert property (@(posedge i_clk) init_r || !i_rst_n || pace_ok) `HTD_FV_COUNT(".a_inv_pace");
    a_done_bound :
    assert property (@(posedge i_clk)
      init_r || !i_rst_n || !busy_r || (32'(job_wait_r) < DONE_BOUND))
      `HTD_FV_COUNT(".a_done_bound");
  end

  // The assumptions leave whole blocks, zeroed blocks and stalls possible.
  c_block :
  cover property (@(posedge i_clk) !init_r && i_rst_n && out_done && (ctx_r.job.desc.k == K_W'(40)));
  c_block_full :
  cover property (@(posedge i_clk) !init_r && i_rst_n && out_done && (32'(ctx_r.job.desc.k) == K_MAX));
  c_zero_block :
  cover property (@(posedge i_clk) !init_r && i_rst_n && out_done && zero_block_r);
  c_stall :
  cover property (@(posedge i_clk) !init_r && i_rst_n && wait_r && llr_tlast);

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Concurrent form
  // ---------------------------------------------------------------------------

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); s_block_flags :
  assert property (llr_tvalid |-> busy_r && (llr_tuser == (sent_r == '0))
                                  && (llr_tlast == (sent_r == block_last)))
  else htd_sva_tally::fail({scope, ".s_block_flags"});
  c_block_flags :
  cover property (transfer && llr_tlast) htd_sva_tally::hit({scope, ".s_block_flags"});

  s_one_block :
  assert property (transfer && llr_tlast |=> !llr_tvalid until start_r)
  else htd_sva_tally::fail({scope, ".s_one_block"});
  c_one_block :
  cover property (transfer && llr_tlast) htd_sva_tally::hit({scope, ".s_one_block"});

  s_done_after_tail :
  assert property (out_done |-> tail_sent_r)
  else htd_sva_tally::fail({scope, ".s_done_after_tail"});
  c_done_after_tail :
  cover property (out_done) htd_sva_tally::hit({scope, ".s_done_after_tail"});

  s_beat_held :
  assert property (llr_tvalid && !i_llr_tready |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tlast
  ) && $stable(
      llr_tuser
  ))
  else htd_sva_tally::fail({scope, ".s_beat_held"});
  c_beat_held :
  cover property (llr_tvalid && !i_llr_tready) htd_sva_tally::hit({scope, ".s_beat_held"});

  s_padding :
  assert property (llr_tvalid |-> (llr_tdata & pad_mask) == '0 && (!zero_now || (llr_tdata == '0)))
  else htd_sva_tally::fail({scope, ".s_padding"});
  c_padding :
  cover property (llr_tvalid && llr_tlast) htd_sva_tally::hit({scope, ".s_padding"});

  if (FAIR) begin : g_bound_sva
    s_done_bound :
    assert property (start_r |=> ##[0:DONE_BOUND-1] out_done)
    else htd_sva_tally::fail({scope, ".s_done_bound"});
    c_done_bound :
    cover property (start_r) htd_sva_tally::hit({scope, ".s_done_bound"});
  end
`endif

endmodule
