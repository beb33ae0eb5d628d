// -----------------------------------------------------------------------------
// htd_job_ctrl.sv : descriptor validation, job queue and abort matching
// -----------------------------------------------------------------------------

module htd_job_ctrl
  import htd_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // post from the register file
  input  logic      i_post_req,
  input  htd_desc_t i_post_desc,
  output logic      o_post_accept,
  output logic      o_post_invalid,
  output logic      o_post_full,

  // abort from the register file
  input  logic             i_abort_req,
  input  logic [TAG_W-1:0] i_abort_tag,
  output logic             o_abort_missed,
  output logic             o_abort,

  // job in decode
  input logic             i_dec_active,
  input logic [TAG_W-1:0] i_dec_tag,

  // queue state
  output logic [TAG_W-1:0] o_next_tag,
  output logic [      2:0] o_queue_level,

  // queue head to ingest
  output logic     o_load_valid,
  output htd_job_t o_load_job,
  input  logic     i_load_ready
);

  localparam int P_MAX_LOG2 = (P_MAX > 1) ? $clog2(P_MAX) : 0;
  localparam int P_TOP = (P_MAX_LOG2 < 4) ? P_MAX_LOG2 : 4;
  localparam int CANDIDATES = P_TOP + 1;
  localparam int JOB_W = $bits(htd_job_t);
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int WIN_LOG2 = $clog2(WIN);

  // ===========================================================================
  // SISO count and segment length
  // ===========================================================================

  logic [       K_W-1:0] k;
  logic [CANDIDATES-1:0] fits;
  logic [CANDIDATES-1:0] length_ok;
  logic [  P_LOG2_W-1:0] p_log2;
  logic                  p_found;
  logic                  segment_ok;

  assign k = i_post_desc.k;

  // P = 2^p divides K into even segments of at least L_MIN when K has p + 1
  // trailing zeros and K >= L_MIN * 2^p.
  always_comb begin
    for (int p = 0; p < CANDIDATES; p++) begin
      fits[p]      = ((32'(k) & ((2 << p) - 1)) == 0) && (32'(k) >= (L_MIN << p));
      length_ok[p] = (32'(k) <= (L_MAX << p));
    end
  end

  always_comb begin
    p_log2     = '0;
    p_found    = 1'b0;
    segment_ok = 1'b0;
    for (int p = 0; p < CANDIDATES; p++) begin
      if (fits[p]) begin
        p_log2     = P_LOG2_W'(p);
        p_found    = 1'b1;
        segment_ok = length_ok[p];
      end
    end
  end

  // ===========================================================================
  // Windows of one segment
  // ===========================================================================

  logic [    L_W-1:0] l;
  logic [ NWIN_W-1:0] nwin;
  logic [PAIRS_W-1:0] last_pairs;
  logic               l_partial;

  assign l          = L_W'(k >> p_log2);
  assign l_partial  = (l[WIN_LOG2-1:0] != '0);
  assign nwin       = NWIN_W'(l[L_W-1:WIN_LOG2]) + NWIN_W'(l_partial);
  assign last_pairs = l_partial ? PAIRS_W'(l[WIN_LOG2-1:1]) : PAIRS_W'(WIN_PAIRS);

  // ===========================================================================
  // Validation
  // ===========================================================================

  logic k_bad;
  logic qpp_bad;
  logic ctrl_bad;
  logic crc_bad;
  logic invalid;

  always_comb begin
    k_bad = (32'(k) < K_MIN) || (32'(k) > K_MAX) || (k[2:0] != '0) || !p_found || !segment_ok;

    qpp_bad = !i_post_desc.f1[0] || i_post_desc.f2[0] || (i_post_desc.f1 >= k) ||
              (i_post_desc.f2 >= k);

    ctrl_bad = (i_post_desc.iter_limit == '0) || (32'(i_post_desc.iter_limit) > ITER_MAX) ||
               (i_post_desc.scale == '0) || (32'(i_post_desc.scale) > SCALE_MAX);

    crc_bad = i_post_desc.es_en && !i_post_desc.crc_poly[0];

    invalid = k_bad || qpp_bad || ctrl_bad || crc_bad;
  end

  // ===========================================================================
  // Queue and tag
  // ===========================================================================

  logic                   queue_full;
  logic                   queue_empty;
  logic     [LEVEL_W-1:0] queue_level;
  logic                   push;
  logic                   pop;
  htd_job_t               job_in;
  logic     [  TAG_W-1:0] next_tag_r;
  logic     [  TAG_W-1:0] next_tag_nxt;

  assign o_post_invalid = i_post_req && invalid;
  assign o_post_full    = i_post_req && !invalid && queue_full;
  assign o_post_accept  = i_post_req && !invalid && !queue_full;

  assign push           = o_post_accept;
  assign pop            = i_load_ready && !queue_empty;

  always_comb begin
    job_in            = '0;
    job_in.tag        = next_tag_r;
    job_in.desc       = i_post_desc;
    job_in.p_log2     = p_log2;
    job_in.l          = l;
    job_in.nwin       = nwin;
    job_in.last_pairs = last_pairs;
  end

  assign next_tag_nxt = push ? next_tag_r + TAG_W'(1) : next_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_tag_r <= '0;
    end else begin
      next_tag_r <= next_tag_nxt;
    end
  end

  htd_fifo #(
    .WIDTH(JOB_W),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (push),
    .i_data (job_in),
    .o_full (queue_full),
    .i_pop  (pop),
    .o_data (o_load_job),
    .o_empty(queue_empty),
    .o_level(queue_level)
  );

  assign o_load_valid  = !queue_empty;
  assign o_queue_level = 3'(queue_level);
  assign o_next_tag    = next_tag_r;

  // ===========================================================================
  // Abort matching
  // ===========================================================================

  logic abort_hit;

  assign abort_hit      = i_abort_req && i_dec_active && (i_dec_tag == i_abort_tag);
  assign o_abort        = abort_hit;
  assign o_abort_missed = i_abort_req && !abort_hit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [TAG_W-1:0] pop_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_tag_r <= '0;
    end else if (pop) begin
      pop_tag_r <= pop_tag_r + TAG_W'(1);
    end
  end

  a_post_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_post_req |-> $onehot(
      {o_post_accept, o_post_invalid, o_post_full}
  ))
  else $error("htd_job_ctrl: post without exactly one outcome");

  a_post_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_post_req |-> !(o_post_accept || o_post_invalid || o_post_full));

  a_abort_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_req |-> $onehot(
      {o_abort, o_abort_missed}
  ))
  else $error("htd_job_ctrl: abort without exactly one outcome");

  a_abort_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_abort_req |-> !(o_abort || o_abort_missed));

  a_abort_in_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_abort |-> i_dec_active && (i_dec_tag == i_abort_tag));

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_ready |-> o_load_valid)
  else $error("htd_job_ctrl: ingest popped an empty queue");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load_job
  ))
  else $error("htd_job_ctrl: queue head changed before it was taken");

  a_tags_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (o_load_job.tag == pop_tag_r))
  else $error("htd_job_ctrl: job tag %0d out of order", o_load_job.tag);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_queue_level) <= QUEUE_DEPTH);

  a_accepted_geometry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_post_accept |-> (32'(l) << p_log2) == 32'(k) && !l[0] && (32'(l) >= L_MIN) &&
                      (32'(l) <= L_MAX) && ((1 << p_log2) <= P_MAX));
`endif

endmodule
