// -----------------------------------------------------------------------------
// htd_cover.sv : test-plan cover points bound into htd_top
// -----------------------------------------------------------------------------

module htd_cover
  import htd_pkg::*;
#(
  parameter bit COMPRESS_EN   = 1'b1,
  parameter bit EARLY_STOP_EN = 1'b1
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_psel,
  input logic              i_penable,
  input logic              i_pwrite,
  input logic [APB_AW-1:0] i_paddr,
  input logic [       3:0] i_pstrb,
  input logic              o_pslverr,
  input logic              i_llr_tvalid,
  input logic              o_llr_tready,
  input logic [BEAT_W-1:0] i_llr_tdata,
  input logic              i_llr_tlast,
  input logic              i_llr_tuser,
  input logic              o_hd_tvalid,
  input logic              i_hd_tready,
  input logic [WORD_W-1:0] o_hd_tdata,
  input logic              o_hd_tuser
);

  // The internal taps below are read-only references into the bound
  // htd_top. Ports and status fields are decoded as the interface
  // specification defines them, not from the design's own types.

  localparam int FULL_RATE_RUN = 64;

  localparam logic [1:0] CAUSE_FIELD_LIMIT = 2'd0;
  localparam logic [1:0] CAUSE_FIELD_EARLY = 2'd1;
  localparam logic [1:0] CAUSE_FIELD_ABORT = 2'd2;

  // ===========================================================================
  // Specification helpers
  // ===========================================================================

  // SISO count of a block, or 0 when no count fits
  function automatic int siso_count(input int k);
    for (int p = 16; p >= 1; p = p / 2) begin
      if (p <= P_MAX && (k % p) == 0 && ((k / p) % 2) == 0 && (k / p) >= L_MIN) return p;
    end
    return 0;
  endfunction

  function automatic int segment_length(input int k);
    int p;
    p = siso_count(k);
    return (p == 0) ? 0 : k / p;
  endfunction

  // a metric crosses the modulus between two consecutive steps
  function automatic logic wraps(input sm_vec_t old_vec, input sm_vec_t new_vec);
    logic [SM_W-1:0] change;
    logic            wrapped;
    wrapped = 1'b0;
    for (int s = 0; s < NSTATE; s++) begin
      change = new_vec[s] - old_vec[s];
      if (!change[SM_W-1] && (new_vec[s] < old_vec[s])) wrapped = 1'b1;
      if (change[SM_W-1] && (new_vec[s] > old_vec[s])) wrapped = 1'b1;
    end
    return wrapped;
  endfunction

  // ===========================================================================
  // Status word
  // ===========================================================================

  logic        status_sent;
  logic [ 4:0] st_halves;
  logic [ 1:0] st_cause;
  logic        st_crc_checked;
  logic        st_crc_pass;
  logic        st_framing;
  logic [12:0] st_k;
  int          st_p;
  int          st_l;

  assign status_sent    = o_hd_tvalid && i_hd_tready && o_hd_tuser;
  assign st_halves      = o_hd_tdata[12:8];
  assign st_cause       = o_hd_tdata[14:13];
  assign st_crc_checked = o_hd_tdata[15];
  assign st_crc_pass    = o_hd_tdata[16];
  assign st_framing     = o_hd_tdata[17];
  assign st_k           = o_hd_tdata[30:18];
  assign st_p           = siso_count(int'(st_k));
  assign st_l           = segment_length(int'(st_k));

  // end causes
  c_end_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_LIMIT);
  c_end_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_EARLY);
  c_end_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_ABORT);
  c_early_half1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_EARLY && st_halves == 5'd1);
  c_early_later :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_EARLY && st_halves > 5'd1);
  c_abort_half1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_ABORT && st_halves == 5'd1);
  c_limit_iter1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_LIMIT && st_halves == 5'd2);
  c_limit_iter8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_cause == CAUSE_FIELD_LIMIT && st_halves == 5'd16);

  // CRC fields
  c_crc_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_crc_checked && st_crc_pass);
  c_crc_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_crc_checked && !st_crc_pass);
  c_crc_pass_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_crc_checked && st_crc_pass && !st_halves[0]);
  c_crc_unchecked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && !st_crc_checked);
  c_status_framing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_framing);

  // block shapes
  c_siso_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_p == 1);
  c_siso_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_p == 2);
  c_siso_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_p == 4);
  c_siso_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_p == 8);
  c_siso_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_p == 16);
  c_k_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && int'(st_k) == K_MIN);
  c_k_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && int'(st_k) == K_MAX);
  c_one_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_l == WIN);
  c_short_last_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_sent && st_l > WIN && (st_l % WIN) != 0);
  c_partial_last_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status_sent && st_k[4:0] != '0);

  // ===========================================================================
  // Output stream
  // ===========================================================================

  int full_rate_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(o_hd_tvalid && i_hd_tready)) begin
      full_rate_count_r <= 0;
    end else if (full_rate_count_r < FULL_RATE_RUN) begin
      full_rate_count_r <= full_rate_count_r + 1;
    end
  end

  c_hd_status_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_tvalid && o_hd_tuser && !i_hd_tready);
  c_hd_data_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_tvalid && !o_hd_tuser && !i_hd_tready);
  c_hd_full_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full_rate_count_r == FULL_RATE_RUN - 1
    && o_hd_tvalid && i_hd_tready);

  // ===========================================================================
  // Input stream and framing
  // ===========================================================================

  logic beat_taken;
  logic beat_has_clip;
  logic block_zero_r;

  assign beat_taken = i_llr_tvalid && o_llr_tready;

  always_comb begin
    beat_has_clip = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_llr_tdata[LLR_W*lane+:LLR_W] == 6'b100000) beat_has_clip = 1'b1;
    end
  end

  // all LLRs of a block zero, from its first beat to its tail beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_zero_r <= 1'b0;
    end else if (beat_taken) begin
      block_zero_r <= (i_llr_tuser || block_zero_r) && (i_llr_tdata == '0);
    end
  end

  c_llr_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_tvalid && !o_llr_tready);
  c_llr_clip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat_taken && beat_has_clip);
  c_block_all_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_taken && i_llr_tlast && !i_llr_tuser && block_zero_r && (i_llr_tdata == '0));

  // framing rules of the input stream
  c_frame_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) htd_top.u_ingest.discard);
  c_frame_early_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.plain && i_llr_tlast && !htd_top.u_ingest.counted_end);
  c_frame_first_and_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.first_beat && i_llr_tlast);
  c_frame_early_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) htd_top.u_ingest.cut_now);
  c_frame_first_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.open_now && htd_top.u_ingest.carry_first_r);
  c_frame_missing_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.plain && htd_top.u_ingest.counted_end && !i_llr_tlast);
  c_frame_clean_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.plain && htd_top.u_ingest.counted_end && i_llr_tlast);

  // a loading job waits for room in the LLR buffer
  c_llr_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_ingest.next_ready_r && !htd_top.u_ingest.open_r && !htd_top.u_ingest.ring_room);

  // ===========================================================================
  // APB access rules
  // ===========================================================================

  logic apb_access;
  logic apb_aligned;
  logic reg_writable;
  logic reg_readable;
  logic reg_command;

  assign apb_access  = i_psel && i_penable;
  assign apb_aligned = (i_paddr[1:0] == 2'b00);

  always_comb begin
    case (i_paddr)
      REG_DESC_K, REG_DESC_F1, REG_DESC_F2, REG_DESC_CTRL, REG_DESC_POLY, REG_POST, REG_ABORT,
          REG_ERROR, REG_IRQ_ENABLE, REG_IRQ_STATUS:
      reg_writable = 1'b1;
      default: reg_writable = 1'b0;
    endcase
    case (i_paddr)
      REG_ID, REG_BUILD, REG_DESC_K, REG_DESC_F1, REG_DESC_F2, REG_DESC_CTRL, REG_DESC_POLY,
          REG_NEXT_TAG, REG_QUEUE, REG_ERROR, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_LAST_STATUS,
          REG_BLOCK_COUNT, REG_CYCLE_COUNT, REG_SWITCH_IDLE, REG_STARVED_IDLE, REG_DECODE_CYCLES:
      reg_readable = 1'b1;
      default: reg_readable = 1'b0;
    endcase
    reg_command = (i_paddr == REG_POST) || (i_paddr == REG_ABORT);
  end

  // PSLVERR causes
  c_err_misaligned_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && !i_pwrite && !apb_aligned && o_pslverr);
  c_err_misaligned_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && i_pwrite && !apb_aligned && o_pslverr);
  c_err_read_only_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && i_pwrite && reg_readable && !reg_writable && o_pslverr);
  c_err_unmapped_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && i_pwrite && apb_aligned && !reg_readable && !reg_writable && o_pslverr);
  c_err_post_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_job.o_post_invalid && o_pslverr);
  c_err_post_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) htd_top.u_job.o_post_full && o_pslverr);

  // accesses that end without an error
  c_read_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && !i_pwrite && apb_aligned && !reg_readable && !o_pslverr);
  c_partial_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && i_pwrite && apb_aligned && reg_writable && !reg_command && i_pstrb != 4'h0
      && i_pstrb != 4'hF);
  c_command_ignored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_access && i_pwrite && apb_aligned && reg_command
      && !htd_top.u_regs.o_post_req && !htd_top.u_regs.o_abort_req);

  // ===========================================================================
  // Post rules
  // ===========================================================================

  htd_desc_t desc;
  int        desc_k;
  logic      rule_k_range;
  logic      rule_k_step;
  logic      rule_segment;
  logic      rule_f1_even;
  logic      rule_f2_odd;
  logic      rule_f1_size;
  logic      rule_f2_size;
  logic      rule_iter;
  logic      rule_scale;
  logic      rule_poly;
  int        rules_broken;
  logic      post_req;

  assign desc     = htd_top.u_job.i_post_desc;
  assign post_req = htd_top.u_job.i_post_req;
  assign desc_k   = int'(desc.k);

  always_comb begin
    rule_k_range = desc_k < K_MIN || desc_k > K_MAX;
    rule_k_step = (desc_k % 8) != 0;
    rule_segment = !rule_k_range && !rule_k_step &&
        (siso_count(desc_k) == 0 || segment_length(desc_k) > L_MAX);
    rule_f1_even = !desc.f1[0];
    rule_f2_odd = desc.f2[0];
    rule_f1_size = desc.f1 >= desc.k;
    rule_f2_size = desc.f2 >= desc.k;
    rule_iter = desc.iter_limit == '0 || int'(desc.iter_limit) > ITER_MAX;
    rule_scale = desc.scale == '0 || int'(desc.scale) > SCALE_MAX;
    rule_poly = EARLY_STOP_EN && desc.es_en && !desc.crc_poly[0];
    rules_broken = int'(rule_k_range) + int'(rule_k_step) + int'(rule_segment) +
        int'(rule_f1_even) + int'(rule_f2_odd) + int'(rule_f1_size) + int'(rule_f2_size) +
        int'(rule_iter) + int'(rule_scale) + int'(rule_poly);
  end

  // each rule refused on its own
  c_post_bad_k_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_k_range && rules_broken == 1 && o_pslverr);
  c_post_bad_k_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_k_step && rules_broken == 1 && o_pslverr);
  c_post_bad_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_segment && rules_broken == 1 && o_pslverr);
  c_post_bad_f1_even :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_f1_even && rules_broken == 1 && o_pslverr);
  c_post_bad_f2_odd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_f2_odd && rules_broken == 1 && o_pslverr);
  c_post_bad_f1_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_f1_size && rules_broken == 1 && o_pslverr);
  c_post_bad_f2_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_f2_size && rules_broken == 1 && o_pslverr);
  c_post_bad_iter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_iter && rules_broken == 1 && o_pslverr);
  c_post_bad_scale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_scale && rules_broken == 1 && o_pslverr);
  c_post_bad_poly :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rule_poly && rules_broken == 1 && o_pslverr);

  // queue level and tags
  c_post_invalid_and_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_req && rules_broken != 0 && htd_top.u_job.queue_full);
  c_queue_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) htd_top.u_job.queue_level == 3'd4);
  c_full_while_popping :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_job.o_post_full && htd_top.u_job.pop);
  c_tag_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_job.push && htd_top.u_job.next_tag_r == 8'hFF);

  // ===========================================================================
  // Same-cycle events
  // ===========================================================================

  logic reg_read;

  assign reg_read = apb_access && !i_pwrite;

  c_w1c_error_meets_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(htd_top.u_regs.error_clear & htd_top.u_regs.error_set));
  c_w1c_irq_meets_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(htd_top.u_regs.irq_clear & htd_top.u_regs.irq_set));
  c_read_status_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reg_read && (i_paddr == REG_LAST_STATUS || i_paddr == REG_BLOCK_COUNT)
      && htd_top.u_regs.i_status_valid);
  c_read_queue_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reg_read && i_paddr == REG_QUEUE && htd_top.u_job.pop);

  // interrupt causes
  c_irq_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_regs.irq_status_r[0] && htd_top.u_regs.irq_enable_r[0]);
  c_irq_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_regs.irq_status_r[1] && htd_top.u_regs.irq_enable_r[1]);
  c_irq_error_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_regs.irq_set[1] && htd_top.u_regs.irq_status_r[1]);

  // ===========================================================================
  // Abort positions
  // ===========================================================================

  // Every tag is followed from post to the end of its decode, so a missed
  // abort can be sorted by where its job was in the access cycle.
  typedef enum logic [2:0] {
    TAG_UNKNOWN,
    TAG_QUEUED,
    TAG_LOADING,
    TAG_LOADED,
    TAG_DECODE,
    TAG_FINISHED
  } tag_state_e;

  tag_state_e             tag_state_r     [256];
  logic                   started_r;
  logic                   abort_req;
  logic                   abort_taken;
  logic       [TAG_W-1:0] abort_tag;
  tag_state_e             abort_tag_state;
  logic                   pending_other_k;
  logic       [  K_W-1:0] decode_k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tag = 0; tag < 256; tag++) tag_state_r[tag] <= TAG_UNKNOWN;
      started_r <= 1'b0;
    end else begin
      if (htd_top.u_job.push) tag_state_r[htd_top.u_job.next_tag_r] <= TAG_QUEUED;
      if (htd_top.u_job.pop) tag_state_r[htd_top.u_job.o_load_job.tag] <= TAG_LOADING;
      if (htd_top.u_ingest.push) tag_state_r[htd_top.u_ingest.fin_job_r.tag] <= TAG_LOADED;
      if (htd_top.u_dec.u_iter.o_drain_push)
        tag_state_r[htd_top.u_dec.u_iter.ctx_r.job.tag] <= TAG_FINISHED;
      if (htd_top.u_dec.u_iter.start)
        tag_state_r[htd_top.u_dec.u_iter.i_ready_ctx.job.tag] <= TAG_DECODE;
      started_r <= htd_top.u_dec.u_iter.start;
    end
  end

  assign abort_req = htd_top.u_job.i_abort_req;
  assign abort_taken = htd_top.u_job.o_abort;
  assign abort_tag = htd_top.u_job.i_abort_tag;
  assign abort_tag_state = tag_state_r[abort_tag];
  assign decode_k = htd_top.u_dec.u_iter.ctx_r.job.desc.k;

  // a job of another K waits in the queue, in ingest or loaded
  assign pending_other_k =
      (htd_top.u_job.o_load_valid && htd_top.u_job.o_load_job.desc.k != decode_k)
      || (htd_top.u_ingest.next_valid_r && htd_top.u_ingest.next_job_r.desc.k != decode_k)
      || (htd_top.u_ingest.o_ready_valid && htd_top.u_ingest.o_ready_ctx.job.desc.k != decode_k);

  // missed aborts
  c_abort_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_UNKNOWN);
  c_abort_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_QUEUED);
  c_abort_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_LOADING);
  c_abort_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_LOADED);
  c_abort_finished :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_FINISHED);
  c_abort_at_last_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_req && !abort_taken && abort_tag_state == TAG_DECODE);

  // accepted aborts
  c_abort_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_taken);
  c_abort_first_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_taken && started_r);
  c_abort_in_half1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_taken && htd_top.u_dec.u_iter.half_r == 5'd1);
  c_abort_other_k_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_taken && pending_other_k);
  c_abort_loses_to_early_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_dec.u_iter.deciding && htd_top.u_dec.u_iter.early_stop
      && (htd_top.u_dec.u_iter.abort_pending_r || htd_top.u_dec.u_iter.i_abort));
  c_abort_next_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_dec.u_iter.o_drain_push && htd_top.u_dec.u_iter.cause == CAUSE_ABORT
      && htd_top.u_dec.u_iter.i_ready_valid);

  // ===========================================================================
  // Block switch
  // ===========================================================================

  logic     switch_now;
  htd_job_t switch_from;
  htd_job_t switch_to;

  assign switch_now  = htd_top.u_dec.u_iter.start && htd_top.u_dec.u_iter.deciding;
  assign switch_from = htd_top.u_dec.u_iter.ctx_r.job;
  assign switch_to   = htd_top.u_dec.u_iter.i_ready_ctx.job;

  c_switch_loaded_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) switch_now);
  c_switch_new_k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now && switch_to.desc.k != switch_from.desc.k);
  c_switch_new_siso_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now && switch_to.p_log2 != switch_from.p_log2);
  c_switch_new_iter_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now && switch_to.desc.iter_limit != switch_from.desc.iter_limit);
  c_start_starved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_dec.u_iter.first_slot && htd_top.u_dec.u_iter.starved_gap_r != '0);
  c_start_waits_for_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    htd_top.u_dec.u_iter.i_ready_valid && !htd_top.u_dec.u_iter.job_active_r
      && !(htd_top.u_dec.u_iter.lines_ok && htd_top.u_dec.u_iter.slot_ok));

  // ===========================================================================
  // Decoding
  // ===========================================================================

  logic start_now;

  assign start_now = htd_top.u_dec.u_iter.start;

  c_scale_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now && switch_to.desc.scale == 5'd1);
  c_scale_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now && int'(switch_to.desc.scale) == SCALE_MAX);

  // Sixteen SISOs each report into one cover point per statement; the
  // report adds their counts.
  for (genvar t = 0; t < P_MAX; t++) begin : g_siso
    logic    forward_step;
    sm_vec_t forward_old;
    sm_vec_t forward_new;
    logic    backward_step;
    sm_vec_t backward_old;
    sm_vec_t backward_new;

    assign forward_step  = htd_top.g_siso[t].u_siso.u_fwd_acs.i_step;
    assign forward_old   = htd_top.g_siso[t].u_siso.u_fwd_acs.metric_r;
    assign forward_new   = htd_top.g_siso[t].u_siso.u_fwd_acs.o_next;
    assign backward_step = htd_top.g_siso[t].u_siso.u_bwd_acs.i_step;
    assign backward_old  = htd_top.g_siso[t].u_siso.u_bwd_acs.metric_r;
    assign backward_new  = htd_top.g_siso[t].u_siso.u_bwd_acs.o_next;

    c_metric_wrap_forward :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) forward_step && wraps(
        forward_old, forward_new
    ));
    c_metric_wrap_backward :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) backward_step && wraps(
        backward_old, backward_new
    ));

    // Shift 2 needs a metric spread above 255, beyond the 251 that the
    // metric bound program finds for any input, so only the compressor's
    // unit testbench reaches it.
    if (COMPRESS_EN) begin : g_shift
      logic                 window_valid;
      logic [SMW_CMP_W-1:0] window_word;
      logic [  SHIFT_W-1:0] window_shift;
      logic                 boundary_valid;
      logic [SMW_CMP_W-1:0] boundary_word;
      logic [  SHIFT_W-1:0] boundary_shift;

      assign window_valid   = htd_top.g_siso[t].u_siso.u_win_mem.u_compress.o_valid;
      assign window_word    = htd_top.g_siso[t].u_siso.u_win_mem.u_compress.o_word;
      assign window_shift   = window_word[SMW_CMP_W-1-:SHIFT_W];
      assign boundary_valid = htd_top.g_siso[t].u_siso.u_bnd_mem.u_compress.o_valid;
      assign boundary_word  = htd_top.g_siso[t].u_siso.u_bnd_mem.u_compress.o_word;
      assign boundary_shift = boundary_word[SMW_CMP_W-1-:SHIFT_W];

      c_shift_0 :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (window_valid && window_shift == 2'd0) || (boundary_valid && boundary_shift == 2'd0));
      c_shift_1 :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (window_valid && window_shift == 2'd1) || (boundary_valid && boundary_shift == 2'd1));
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n_r;
  logic first_after_reset;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  assign first_after_reset = i_rst_n && !rst_n_r;

  c_reset_queued :
  cover property (@(posedge i_clk) !i_rst_n && htd_top.u_job.queue_level != '0);
  c_reset_loading :
  cover property (@(posedge i_clk)
    !i_rst_n && htd_top.u_ingest.open_r && htd_top.u_ingest.started_r);
  c_reset_decoding :
  cover property (@(posedge i_clk) !i_rst_n && htd_top.u_dec.u_iter.job_active_r);
  c_reset_draining :
  cover property (@(posedge i_clk)
    !i_rst_n && (htd_top.u_pack.i_drain_valid || !htd_top.u_pack.out_empty));
  c_apb_first_cycle :
  cover property (@(posedge i_clk) first_after_reset && i_psel);
  c_llr_first_cycle :
  cover property (@(posedge i_clk) first_after_reset && i_llr_tvalid);

endmodule

bind htd_top htd_cover #(
  .COMPRESS_EN  (COMPRESS_EN),
  .EARLY_STOP_EN(EARLY_STOP_EN)
) u_cover (.*);
