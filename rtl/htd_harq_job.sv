// -----------------------------------------------------------------------------
// htd_harq_job.sv : HARQ job queue, stage contexts and status
// -----------------------------------------------------------------------------

module htd_harq_job
  import htd_harq_pkg::*;
#(
  parameter int WBUF_N = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // posts and aborts
  input  harq_desc_t             i_post_desc,
  input  logic                   i_post_req,
  output logic                   o_post_accept,
  output logic                   o_post_invalid,
  output logic                   o_post_full,
  input  logic                   i_abort_req,
  input  logic       [TAG_W-1:0] i_abort_tag,
  output logic                   o_abort_missed,
  output logic       [TAG_W-1:0] o_next_tag,
  output logic       [      2:0] o_queue_level,

  // prefill stage
  output logic      o_pre_start,
  output harq_ctx_t o_pre_ctx,
  input  logic      i_pre_done,

  // accumulate stage
  output logic             o_acc_start,
  output harq_ctx_t        o_acc_ctx,
  input  logic             i_acc_done,
  input  harq_acc_result_t i_acc_result,

  // output stage
  output logic      o_out_start,
  output harq_ctx_t o_out_ctx,
  output logic      o_out_abort,
  input  logic      i_out_first,
  input  logic      i_out_done,

  // write-back stage
  output logic      o_wb_start,
  output harq_ctx_t o_wb_ctx,
  input  logic      i_wb_done,

  // status words
  output logic         o_status_push,
  output harq_status_t o_status,
  input  logic         i_status_full
);

  localparam int JOB_BITS = $bits(harq_job_t);
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);
  localparam int REGION_W = BASE_W + 1;
  localparam bit WB_YIELDS = (WBUF_N < 3);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // An abort records its case once, and a second abort changes nothing.
  function automatic harq_abort_e abort_update(input harq_abort_e current, input logic hit,
                                               input harq_abort_e cause);
    return (hit && (current == ABORT_NONE)) ? cause : current;
  endfunction

  function automatic logic [REGION_W-1:0] region_end(input logic [BASE_W-1:0] base,
                                                     input logic [JOB_GROUPS_W-1:0] groups);
    return REGION_W'(base) + REGION_W'(groups);
  endfunction

  function automatic logic regions_overlap(
      input logic [BASE_W-1:0] base_a, input logic [REGION_W-1:0] end_a,
      input logic [BASE_W-1:0] base_b, input logic [REGION_W-1:0] end_b);
    return (REGION_W'(base_a) < end_b) && (REGION_W'(base_b) < end_a);
  endfunction

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  logic                    invalid;
  logic [         R_W-1:0] derived_r;
  logic [        ND_W-1:0] derived_nd;
  logic [       NCB_W-1:0] derived_k0;
  logic [JOB_GROUPS_W-1:0] derived_groups;

  htd_harq_desc_check u_check (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_desc   (i_post_desc),
    .o_invalid(invalid),
    .o_r      (derived_r),
    .o_nd     (derived_nd),
    .o_k0     (derived_k0),
    .o_groups (derived_groups)
  );

  // ===========================================================================
  // Queue and tags
  // ===========================================================================

  harq_job_t               job_in;
  harq_job_t               head_job;
  logic                    queue_full;
  logic                    queue_empty;
  logic                    queue_take;
  logic      [LEVEL_W-1:0] queue_level;
  logic      [  TAG_W-1:0] next_tag_r;
  logic      [  TAG_W-1:0] head_tag_r;
  logic                    tag_busy;

  // A job that ends out of order can leave an older job in flight when the
  // tags wrap, so a post whose tag is still held by a stage is refused as
  // full. The queue itself never holds that tag.
  assign o_post_invalid = i_post_req && invalid;
  assign o_post_full    = i_post_req && !invalid && (queue_full || tag_busy);
  assign o_post_accept  = i_post_req && !invalid && !queue_full && !tag_busy;

  always_comb begin
    job_in        = '0;
    job_in.tag    = next_tag_r;
    job_in.desc   = i_post_desc;
    job_in.r      = derived_r;
    job_in.nd     = derived_nd;
    job_in.k0     = derived_k0;
    job_in.groups = derived_groups;
  end

  htd_fifo #(
    .WIDTH(JOB_BITS),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (o_post_accept),
    .i_data (job_in),
    .o_full (queue_full),
    .i_pop  (queue_take),
    .o_data (head_job),
    .o_empty(queue_empty),
    .o_level(queue_level)
  );

  // Queued jobs carry consecutive tags from the head's on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_tag_r <= '0;
      head_tag_r <= '0;
    end else begin
      if (o_post_accept) begin
        next_tag_r <= next_tag_r + TAG_W'(1);
      end
      if (queue_take) begin
        head_tag_r <= head_tag_r + TAG_W'(1);
      end
    end
  end

  assign o_next_tag    = next_tag_r;
  assign o_queue_level = 3'(queue_level);

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  // prefill
  logic                            pre_valid_r;
  harq_ctx_t                       pre_ctx_r;
  harq_abort_e                     pre_abort_r;
  logic             [REGION_W-1:0] pre_region_end_r;
  logic                            pre_started_r;
  logic                            pre_done_r;

  // accumulate
  logic                            acc_valid_r;
  harq_ctx_t                       acc_ctx_r;
  harq_abort_e                     acc_abort_r;
  logic             [REGION_W-1:0] acc_region_end_r;
  logic                            acc_start_r;
  logic                            acc_done_r;
  harq_acc_result_t                acc_result_r;

  // output
  logic                            out_valid_r;
  harq_ctx_t                       out_ctx_r;
  harq_abort_e                     out_abort_r;
  logic             [REGION_W-1:0] out_region_end_r;
  logic                            out_start_r;
  logic                            out_first_r;
  logic                            out_done_r;
  harq_acc_result_t                out_result_r;

  // write-back
  logic                            wb_valid_r;
  harq_ctx_t                       wb_ctx_r;
  harq_abort_e                     wb_abort_r;
  logic             [REGION_W-1:0] wb_region_end_r;
  logic                            wb_start_r;
  logic                            wb_started_r;
  logic                            wb_done_r;
  harq_acc_result_t                wb_result_r;

  logic                            head_discard;
  logic                            pre_combine;
  logic                            acc_discard;
  logic                            pre_finished;
  logic                            acc_finished;
  logic                            out_finished;
  logic                            wb_finished;
  harq_acc_result_t                acc_result_now;

  assign head_discard   = (head_job.desc.mode == MODE_DISCARD);
  assign pre_combine    = (pre_ctx_r.job.desc.mode == MODE_COMBINE);
  assign acc_discard    = (acc_ctx_r.job.desc.mode == MODE_DISCARD);

  // A done pulse moves its job on in the same cycle.
  assign pre_finished   = pre_done_r || i_pre_done;
  assign acc_finished   = acc_done_r || i_acc_done;
  assign out_finished   = out_done_r || i_out_done;
  assign wb_finished    = wb_done_r || i_wb_done;
  assign acc_result_now = i_acc_done ? i_acc_result : acc_result_r;

  // ===========================================================================
  // Job ends and status arbitration
  // ===========================================================================

  logic acc_ends;
  logic out_writes;
  logic out_ends;
  logic wb_skipped;
  logic wb_ends;
  logic acc_push;
  logic out_push;
  logic wb_push;

  // A job that ends waits for room in the status FIFO and holds its stage.
  // Of jobs ending together the oldest goes first, which is the one furthest
  // down the pipeline.
  assign acc_ends   = acc_valid_r && acc_finished && acc_discard;
  assign out_writes = out_ctx_r.job.desc.store && (out_abort_r == ABORT_NONE);
  assign out_ends   = out_valid_r && out_finished && !out_writes;
  assign wb_skipped = !wb_started_r && (wb_abort_r != ABORT_NONE);
  assign wb_ends    = wb_valid_r && ((wb_started_r && wb_finished) || wb_skipped);

  assign wb_push    = !i_status_full && wb_ends;
  assign out_push   = !i_status_full && out_ends && !wb_ends;
  assign acc_push   = !i_status_full && acc_ends && !wb_ends && !out_ends;

  always_comb begin
    o_status       = '0;
    o_status.valid = 1'b1;
    if (wb_ends) begin
      o_status.tag        = wb_ctx_r.job.tag;
      o_status.mode       = wb_ctx_r.job.desc.mode;
      o_status.abort_case = wb_abort_r;
      o_status.framing    = wb_result_r.framing;
      o_status.sat        = wb_result_r.sat;
      o_status.received   = wb_result_r.received;
    end else if (out_ends) begin
      o_status.tag        = out_ctx_r.job.tag;
      o_status.mode       = out_ctx_r.job.desc.mode;
      o_status.abort_case = out_abort_r;
      o_status.framing    = out_result_r.framing;
      o_status.sat        = out_result_r.sat;
      o_status.received   = out_result_r.received;
    end else begin
      o_status.tag        = acc_ctx_r.job.tag;
      o_status.mode       = acc_ctx_r.job.desc.mode;
      o_status.abort_case = acc_abort_r;
      o_status.framing    = acc_result_now.framing;
      o_status.received   = acc_result_now.received;
    end
  end

  assign o_status_push = wb_push || out_push || acc_push;

  // ===========================================================================
  // Abort matching
  // ===========================================================================

  logic        [      TAG_W-1:0] queue_offset;
  logic                          abort_queue;
  logic                          abort_pre;
  logic                          abort_acc;
  logic                          abort_out;
  logic                          abort_wb;
  logic        [QUEUE_DEPTH-1:0] queue_abort_r;
  logic        [QUEUE_DEPTH-1:0] queue_abort_now;
  logic        [QUEUE_DEPTH-1:0] queue_abort_nxt;
  harq_abort_e                   out_abort_cause;
  harq_abort_e                   wb_abort_cause;
  harq_abort_e                   pre_abort_now;
  harq_abort_e                   acc_abort_now;
  harq_abort_e                   out_abort_now;
  harq_abort_e                   wb_abort_now;

  // A job is in flight until its status is pushed, so an abort in the push
  // cycle is missed.
  assign queue_offset = i_abort_tag - head_tag_r;
  assign abort_queue = i_abort_req && (queue_offset < TAG_W'(queue_level));
  assign abort_pre = i_abort_req && pre_valid_r && (pre_ctx_r.job.tag == i_abort_tag);
  assign abort_acc = i_abort_req && acc_valid_r && (acc_ctx_r.job.tag == i_abort_tag) && !acc_push;
  assign abort_out = i_abort_req && out_valid_r && (out_ctx_r.job.tag == i_abort_tag) && !out_push;
  assign abort_wb = i_abort_req && wb_valid_r && (wb_ctx_r.job.tag == i_abort_tag) && !wb_push;

  assign o_abort_missed = i_abort_req &&
      !(abort_queue || abort_pre || abort_acc || abort_out || abort_wb);

  // The output former samples o_out_abort in the cycle it reports on
  // i_out_first, so an abort in that cycle no longer zeroes the block.
  assign out_abort_cause = (out_first_r || i_out_first) ? ABORT_OUTPUT : ABORT_BEFORE;
  assign wb_abort_cause = wb_started_r ? ABORT_WRITEBACK : ABORT_OUTPUT;

  assign pre_abort_now = abort_update(pre_abort_r, abort_pre, ABORT_BEFORE);
  assign acc_abort_now = abort_update(acc_abort_r, abort_acc, ABORT_BEFORE);
  assign out_abort_now = abort_update(out_abort_r, abort_out, out_abort_cause);
  assign wb_abort_now = abort_update(wb_abort_r, abort_wb, wb_abort_cause);

  // Queue flags sit by position from the head and shift with every take.
  always_comb begin
    queue_abort_now = queue_abort_r;
    if (abort_queue) begin
      queue_abort_now[queue_offset[SLOT_W-1:0]] = 1'b1;
    end
    queue_abort_nxt = queue_take ? (queue_abort_now >> 1) : queue_abort_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_abort_r <= '0;
    end else begin
      queue_abort_r <= queue_abort_nxt;
    end
  end

  // next tag still held by a stage
  assign tag_busy = (pre_valid_r && (pre_ctx_r.job.tag == next_tag_r))
      || (acc_valid_r && (acc_ctx_r.job.tag == next_tag_r))
      || (out_valid_r && (out_ctx_r.job.tag == next_tag_r))
      || (wb_valid_r && (wb_ctx_r.job.tag == next_tag_r));

  // ===========================================================================
  // Stage moves
  // ===========================================================================

  logic wb_free;
  logic out_move;
  logic out_free;
  logic acc_move;
  logic acc_free;
  logic pre_move;
  logic pre_free;
  logic buffer_available;

  // An abort in the cycle a job would enter write-back keeps it in output,
  // where it ends with case 2.
  assign wb_free    = !wb_valid_r || wb_push;
  assign out_move   = out_valid_r && out_finished && out_writes && !abort_out && wb_free;
  assign out_free   = !out_valid_r || out_push || out_move;
  assign acc_move   = acc_valid_r && acc_finished && !acc_discard && out_free;
  assign acc_free   = !acc_valid_r || acc_push || acc_move;
  assign pre_move   = pre_valid_r && pre_finished && acc_free;
  assign pre_free   = !pre_valid_r || pre_move;
  assign queue_take = !queue_empty && pre_free && (head_discard || buffer_available);

  // ===========================================================================
  // Working buffers
  // ===========================================================================

  logic [WBUF_N-1:0] buffer_used_r;
  logic [WBUF_N-1:0] buffer_used_nxt;
  logic [WBUF_N-1:0] buffer_release;
  logic [ BUF_W-1:0] buffer_pick;

  // A buffer is free once the write-back has read it or, for a job without
  // write-back, once the job has ended. It can be taken in the same cycle.
  always_comb begin
    for (int b = 0; b < WBUF_N; b++) begin
      buffer_release[b] = (i_wb_done && (wb_ctx_r.buffer == BUF_W'(b))) ||
                          (wb_push && wb_skipped && (wb_ctx_r.buffer == BUF_W'(b))) ||
                          (out_push && (out_ctx_r.buffer == BUF_W'(b)));
    end
  end

  always_comb begin
    buffer_available = 1'b0;
    buffer_pick      = '0;
    for (int b = WBUF_N - 1; b >= 0; b--) begin
      if (!buffer_used_r[b] || buffer_release[b]) begin
        buffer_available = 1'b1;
        buffer_pick      = BUF_W'(b);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < WBUF_N; b++) begin
      buffer_used_nxt[b] = (buffer_used_r[b] && !buffer_release[b]) ||
                           (queue_take && !head_discard && (buffer_pick == BUF_W'(b)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_used_r <= '0;
    end else begin
      buffer_used_r <= buffer_used_nxt;
    end
  end

  // ===========================================================================
  // Store hazard and store use
  // ===========================================================================

  logic acc_pending;
  logic out_pending;
  logic wb_pending;
  logic overlap_acc;
  logic overlap_out;
  logic overlap_wb;
  logic pre_overlap;
  logic pre_go;
  logic pre_reading;
  logic wb_go;

  // Jobs ahead of the prefill whose write-back is still to come or running.
  // The set only shrinks while the prefill waits, because every job that
  // enters accumulate comes through prefill.
  assign acc_pending = acc_valid_r && !acc_discard && acc_ctx_r.job.desc.store &&
                       (acc_abort_r == ABORT_NONE);
  assign out_pending = out_valid_r && out_ctx_r.job.desc.store && (out_abort_r == ABORT_NONE);
  assign wb_pending = wb_valid_r && !wb_done_r && !wb_skipped;

  assign overlap_acc = regions_overlap(
      pre_ctx_r.job.desc.base, pre_region_end_r, acc_ctx_r.job.desc.base, acc_region_end_r
  );
  assign overlap_out = regions_overlap(
      pre_ctx_r.job.desc.base, pre_region_end_r, out_ctx_r.job.desc.base, out_region_end_r
  );
  assign overlap_wb = regions_overlap(
      pre_ctx_r.job.desc.base, pre_region_end_r, wb_ctx_r.job.desc.base, wb_region_end_r
  );
  assign pre_overlap = (acc_pending && overlap_acc) || (out_pending && overlap_out) ||
                       (wb_pending && overlap_wb);

  // A NEW prefill reads nothing from the store and never waits.
  assign pre_go = pre_valid_r && !pre_started_r && !(pre_combine && pre_overlap);

  // With two buffers a write-back does not start while a COMBINE prefill
  // reads the store or is about to. The prefill leads to the next accumulate
  // and output, while the write-back only frees its buffer, and sharing the
  // store between them costs about 350 cycles per block at K = 6144. With
  // three buffers the store itself is the limit, and sharing it is faster.
  assign pre_reading = WB_YIELDS &&
      ((pre_valid_r && pre_combine && (pre_go || (pre_started_r && !pre_finished))) ||
       (queue_take && (head_job.desc.mode == MODE_COMBINE)));

  assign wb_go = wb_valid_r && !wb_started_r && (wb_abort_r == ABORT_NONE) && !abort_wb &&
                 !pre_reading;

  // ===========================================================================
  // Prefill stage
  // ===========================================================================

  // DISCARD jobs pass through without a start, so they keep their place in
  // the order of the accumulate stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r      <= 1'b0;
      pre_ctx_r        <= '0;
      pre_abort_r      <= ABORT_NONE;
      pre_region_end_r <= '0;
      pre_started_r    <= 1'b0;
      pre_done_r       <= 1'b0;
    end else if (queue_take) begin
      pre_valid_r      <= 1'b1;
      pre_ctx_r.job    <= head_job;
      pre_ctx_r.buffer <= head_discard ? '0 : buffer_pick;
      pre_abort_r      <= queue_abort_now[0] ? ABORT_BEFORE : ABORT_NONE;
      pre_region_end_r <= region_end(head_job.desc.base, head_job.groups);
      pre_started_r    <= head_discard;
      pre_done_r       <= head_discard;
    end else begin
      if (pre_move) begin
        pre_valid_r <= 1'b0;
      end
      pre_abort_r <= pre_abort_now;
      if (pre_go) begin
        pre_started_r <= 1'b1;
      end
      if (i_pre_done) begin
        pre_done_r <= 1'b1;
      end
    end
  end

  assign o_pre_start = pre_go;
  assign o_pre_ctx   = pre_ctx_r;

  // ===========================================================================
  // Accumulate stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r      <= 1'b0;
      acc_ctx_r        <= '0;
      acc_abort_r      <= ABORT_NONE;
      acc_region_end_r <= '0;
      acc_start_r      <= 1'b0;
      acc_done_r       <= 1'b0;
      acc_result_r     <= '0;
    end else if (pre_move) begin
      acc_valid_r      <= 1'b1;
      acc_ctx_r        <= pre_ctx_r;
      acc_abort_r      <= pre_abort_now;
      acc_region_end_r <= pre_region_end_r;
      acc_start_r      <= 1'b1;
      acc_done_r       <= 1'b0;
    end else begin
      if (acc_push || acc_move) begin
        acc_valid_r <= 1'b0;
      end
      acc_abort_r <= acc_abort_now;
      acc_start_r <= 1'b0;
      if (i_acc_done) begin
        acc_done_r   <= 1'b1;
        acc_result_r <= i_acc_result;
      end
    end
  end

  assign o_acc_start = acc_start_r;
  assign o_acc_ctx   = acc_ctx_r;

  // ===========================================================================
  // Output stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r      <= 1'b0;
      out_ctx_r        <= '0;
      out_abort_r      <= ABORT_NONE;
      out_region_end_r <= '0;
      out_start_r      <= 1'b0;
      out_first_r      <= 1'b0;
      out_done_r       <= 1'b0;
      out_result_r     <= '0;
    end else if (acc_move) begin
      out_valid_r      <= 1'b1;
      out_ctx_r        <= acc_ctx_r;
      out_abort_r      <= acc_abort_now;
      out_region_end_r <= acc_region_end_r;
      out_start_r      <= 1'b1;
      out_first_r      <= 1'b0;
      out_done_r       <= 1'b0;
      out_result_r     <= acc_result_now;
    end else begin
      if (out_push || out_move) begin
        out_valid_r <= 1'b0;
      end
      out_abort_r <= out_abort_now;
      out_start_r <= 1'b0;
      if (i_out_first) begin
        out_first_r <= 1'b1;
      end
      if (i_out_done) begin
        out_done_r <= 1'b1;
      end
    end
  end

  assign o_out_start = out_start_r;
  assign o_out_ctx   = out_ctx_r;
  assign o_out_abort = (out_abort_r == ABORT_BEFORE);

  // ===========================================================================
  // Write-back stage
  // ===========================================================================

  // The start pulse is registered, so an abort in the cycle the start is
  // decided still cancels it (case 2), and one in the pulse cycle or later
  // finds the write-back started (case 3).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r      <= 1'b0;
      wb_ctx_r        <= '0;
      wb_abort_r      <= ABORT_NONE;
      wb_region_end_r <= '0;
      wb_start_r      <= 1'b0;
      wb_started_r    <= 1'b0;
      wb_done_r       <= 1'b0;
      wb_result_r     <= '0;
    end else if (out_move) begin
      wb_valid_r      <= 1'b1;
      wb_ctx_r        <= out_ctx_r;
      wb_abort_r      <= out_abort_now;
      wb_region_end_r <= out_region_end_r;
      wb_start_r      <= !pre_reading;
      wb_started_r    <= !pre_reading;
      wb_done_r       <= 1'b0;
      wb_result_r     <= out_result_r;
    end else begin
      if (wb_push) begin
        wb_valid_r <= 1'b0;
      end
      wb_abort_r <= wb_abort_now;
      wb_start_r <= wb_go;
      if (wb_go) begin
        wb_started_r <= 1'b1;
      end
      if (i_wb_done) begin
        wb_done_r <= 1'b1;
      end
    end
  end

  assign o_wb_start = wb_start_r;
  assign o_wb_ctx   = wb_ctx_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int TAGS = 1 << TAG_W;
  localparam int FLIGHT_W = 4;

  // Unit occupancy and live tags as plain registers, so the proofs can bind
  // to them as well.
  logic                pre_busy_r;
  logic                acc_busy_r;
  logic                out_busy_r;
  logic                wb_busy_r;
  logic [    TAGS-1:0] tag_live_r;
  logic [FLIGHT_W-1:0] live_count_r;
  logic [FLIGHT_W-1:0] held_count;
  logic [   TAG_W-1:0] acc_tag_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_busy_r       <= 1'b0;
      acc_busy_r       <= 1'b0;
      out_busy_r       <= 1'b0;
      wb_busy_r        <= 1'b0;
      tag_live_r       <= '0;
      live_count_r     <= '0;
      acc_tag_expect_r <= '0;
    end else begin
      pre_busy_r <= (pre_busy_r && !i_pre_done) || o_pre_start;
      acc_busy_r <= (acc_busy_r && !i_acc_done) || o_acc_start;
      out_busy_r <= (out_busy_r && !i_out_done) || o_out_start;
      wb_busy_r  <= (wb_busy_r && !i_wb_done) || o_wb_start;
      if (o_post_accept) begin
        tag_live_r[next_tag_r] <= 1'b1;
      end
      if (o_status_push) begin
        tag_live_r[o_status.tag] <= 1'b0;
      end
      live_count_r <= live_count_r + FLIGHT_W'(o_post_accept) - FLIGHT_W'(o_status_push);
      if (o_acc_start) begin
        acc_tag_expect_r <= acc_tag_expect_r + TAG_W'(1);
      end
    end
  end

  assign held_count = FLIGHT_W'(queue_level) + FLIGHT_W'(pre_valid_r) + FLIGHT_W'(acc_valid_r) +
                      FLIGHT_W'(out_valid_r) + FLIGHT_W'(wb_valid_r);

  // buffers held by stages that still address them
  logic pre_holds;
  logic acc_holds;
  logic out_holds;
  logic wb_holds;

  assign pre_holds = pre_valid_r && (pre_ctx_r.job.desc.mode != MODE_DISCARD);
  assign acc_holds = acc_valid_r && !acc_discard;
  assign out_holds = out_valid_r;
  assign wb_holds  = wb_valid_r && !wb_done_r && !wb_skipped;

  // prefill region against pending write-backs, from the job fields alone
  logic pre_conflict;

  assign pre_conflict = (acc_pending && regions_overlap(
      pre_ctx_r.job.desc.base,
      region_end(
          pre_ctx_r.job.desc.base, pre_ctx_r.job.groups
      ),
      acc_ctx_r.job.desc.base,
      region_end(
          acc_ctx_r.job.desc.base, acc_ctx_r.job.groups)
  )) || (out_pending && regions_overlap(
      pre_ctx_r.job.desc.base,
      region_end(
          pre_ctx_r.job.desc.base, pre_ctx_r.job.groups
      ),
      out_ctx_r.job.desc.base,
      region_end(
          out_ctx_r.job.desc.base, out_ctx_r.job.groups)
  )) || (wb_pending && regions_overlap(
      pre_ctx_r.job.desc.base,
      region_end(
          pre_ctx_r.job.desc.base, pre_ctx_r.job.groups
      ),
      wb_ctx_r.job.desc.base,
      region_end(
          wb_ctx_r.job.desc.base, wb_ctx_r.job.groups)
  ));

  // exactly one status per accepted job
  a_tag_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_post_accept && tag_live_r[next_tag_r]))
  else $error("htd_harq_job: tag %0d accepted while still in flight", next_tag_r);

  a_status_of_live_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_status_push && !tag_live_r[o_status.tag]))
  else $error("htd_harq_job: status for tag %0d, which is not in flight", o_status.tag);

  a_no_job_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_count_r == held_count)
  else $error("htd_harq_job: %0d jobs accepted and open, %0d held", live_count_r, held_count);

  a_status_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_status_push && i_status_full));

  // store hazard
  a_no_prefill_over_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_pre_start && (pre_ctx_r.job.desc.mode == MODE_COMBINE) && pre_conflict))
  else
    $error("htd_harq_job: prefill of tag %0d started over a pending write-back", pre_ctx_r.job.tag);

  a_region_end_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pre_valid_r || (pre_region_end_r == region_end(
      pre_ctx_r.job.desc.base, pre_ctx_r.job.groups
  )));

  // one stage per buffer
  a_buffer_pre_acc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pre_holds && acc_holds && (pre_ctx_r.buffer == acc_ctx_r.buffer)));

  a_buffer_pre_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pre_holds && out_holds && (pre_ctx_r.buffer == out_ctx_r.buffer)));

  a_buffer_pre_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pre_holds && wb_holds && (pre_ctx_r.buffer == wb_ctx_r.buffer)));

  a_buffer_acc_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(acc_holds && out_holds && (acc_ctx_r.buffer == out_ctx_r.buffer)));

  a_buffer_acc_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(acc_holds && wb_holds && (acc_ctx_r.buffer == wb_ctx_r.buffer)));

  a_buffer_out_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_holds && wb_holds && (out_ctx_r.buffer == wb_ctx_r.buffer)));

  a_buffer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(queue_take && !head_discard) || (32'(buffer_pick) < WBUF_N));

  // start only idle units, done only from busy ones
  a_pre_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pre_start && pre_busy_r));

  a_acc_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_acc_start && acc_busy_r));

  a_out_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_out_start && out_busy_r));

  a_wb_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_start && wb_busy_r));

  a_pre_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pre_done && !pre_busy_r))
  else $error("htd_harq_job: prefill done without a job");

  a_acc_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_acc_done && !acc_busy_r))
  else $error("htd_harq_job: accumulate done without a job");

  a_out_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_out_done && !out_busy_r))
  else $error("htd_harq_job: output done without a job");

  a_out_first_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_out_first && !out_busy_r))
  else $error("htd_harq_job: first output beat without a job");

  a_wb_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wb_done && !wb_busy_r))
  else $error("htd_harq_job: write-back done without a job");

  // contexts hold while their unit runs
  a_pre_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_busy_r |-> $stable(o_pre_ctx));

  a_acc_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_busy_r |-> $stable(o_acc_ctx));

  a_out_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_busy_r |-> $stable(o_out_ctx));

  a_wb_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_busy_r |-> $stable(o_wb_ctx));

  // order and queue
  a_acc_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_acc_start && (o_acc_ctx.job.tag != acc_tag_expect_r)))
  else
    $error(
        "htd_harq_job: accumulate got tag %0d, expected %0d", o_acc_ctx.job.tag, acc_tag_expect_r
    );

  a_queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_level) <= QUEUE_DEPTH);

  a_queue_flags_in_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(queue_abort_r) >> queue_level) == 0);

  a_head_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_empty || (head_job.tag == head_tag_r));

  // the verdict register was computed from this descriptor
  a_check_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_post_req |-> $stable(i_post_desc))
  else $error("htd_harq_job: post in the cycle after a shadow write");

  a_post_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_post_req |-> $onehot(
      {o_post_accept, o_post_invalid, o_post_full}
  ));

  // DISCARD jobs stay out of the buffer stages
  a_discard_no_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_valid_r && (out_ctx_r.job.desc.mode == MODE_DISCARD)));

  a_writeback_abort_case :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(wb_valid_r && ((wb_abort_r == ABORT_BEFORE) ||
                     (wb_started_r && (wb_abort_r == ABORT_OUTPUT)) ||
                     (!wb_started_r && (wb_abort_r == ABORT_WRITEBACK)))));

  a_writeback_after_prefill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_start && $past(pre_reading)))
  else $error("htd_harq_job: write-back started beside a COMBINE prefill");
`endif

endmodule
