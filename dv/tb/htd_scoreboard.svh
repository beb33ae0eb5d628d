// -----------------------------------------------------------------------------
// htd_scoreboard.svh : input framing, model runs and output checks
// -----------------------------------------------------------------------------

typedef struct {
  bit [95:0] data;
  bit        user;
  bit        last;
  longint    cycle;
} beat_t;

class htd_scoreboard;

  htd_sys_driver                sys;

  // accepted jobs in post order, waiting for output and for input
  htd_job                       pending          [$];
  htd_job                       load_q           [$];
  htd_job                       done             [$];

  // framing state of the job being loaded
  htd_job                       loading;
  bit                           seeking               = 1'b1;
  bit            [        95:0] view             [$];
  beat_t                        backlog          [$];
  bit                           kept_first            = 1'b0;

  // ERROR bits that must be set and bits that may be set
  bit            [ERR_BITS-1:0] error_must;
  bit            [ERR_BITS-1:0] error_may;
  int unsigned                  discards              = 0;

  int unsigned                  outputs               = 0;
  status_t                      last_status;
  bit                           have_status           = 1'b0;
  longint                       last_output_cycle     = 0;
  int unsigned                  bit_errors            = 0;
  int unsigned                  frame_errors          = 0;
  int unsigned                  decoded_frames        = 0;
  int unsigned                  causes           [4];
  int unsigned                  framed                = 0;

  function new(htd_sys_driver system);
    sys = system;
    clear_errors();
  endfunction

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  function void clear_errors();
    error_must = '0;
    error_may  = '0;
  endfunction

  function void expect_error(int bit_index, bit surely);
    error_may[bit_index] = 1'b1;
    if (surely) error_must[bit_index] = 1'b1;
  endfunction

  function void add_job(htd_job job);
    pending.push_back(job);
    load_q.push_back(job);
    process_backlog();
  endfunction

  // reset loses every job in flight and clears the registers
  function void flush();
    foreach (pending[i]) pending[i].release_block();
    pending.delete();
    load_q.delete();
    backlog.delete();
    loading    = null;
    seeking    = 1'b1;
    kept_first = 1'b0;
    view.delete();
    clear_errors();
    have_status = 1'b0;
    outputs     = 0;
  endfunction

  function bit awaiting_input();
    return loading != null || load_q.size() > 0;
  endfunction

  function int outstanding();
    return pending.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Input framing (rules of the input-stream framing section)
  // ---------------------------------------------------------------------------

  function void take_beat(bit [95:0] data, bit user, bit last, longint cycle);
    beat_t b;
    b.data  = data;
    b.user  = user;
    b.last  = last;
    b.cycle = cycle;
    backlog.push_back(b);
    process_backlog();
  endfunction

  // A first beat that ended a block under rule 3 waits for the next post.
  // Any other beat taken with no job waiting is an error.
  function void process_backlog();
    while (backlog.size() > 0) begin
      if (loading == null) begin
        if (load_q.size() == 0) begin
          if (kept_first) break;
          note_fail($sformatf(
                    "input beat accepted at cycle %0d with no posted job waiting", backlog[0].cycle
                    ));
          void'(backlog.pop_front());
          continue;
        end
        loading = load_q.pop_front();
        seeking = 1'b1;
        view.delete();
      end
      kept_first = 1'b0;
      if (frame_beat(backlog[0])) void'(backlog.pop_front());
      else kept_first = 1'b1;
    end
  endfunction

  // returns 0 when the beat is left for the next job
  function bit frame_beat(beat_t b);
    int beats;
    beats = block_beats(loading.k);

    if (seeking) begin
      if (!b.user) begin
        discards++;
        expect_error(ERR_DISCARD, 1'b1);
        return 1'b1;
      end
      seeking                  = 1'b0;
      loading.first_beat_cycle = b.cycle;
    end else if (b.user) begin
      // a new first beat ends this block before it
      close_block(1'b1, b.cycle);
      return 1'b0;
    end

    view.push_back(b.data);
    loading.last_beat_cycle = b.cycle;
    if (b.last && view.size() < beats) close_block(1'b1, b.cycle);
    else if (view.size() == beats) close_block(!b.last, b.cycle);
    return 1'b1;
  endfunction

  // hands the model exactly the beats the decoder sees, zero-filled
  function void close_block(bit framing, longint cycle);
    int beats;
    beats = block_beats(loading.k);
    while (view.size() < beats) view.push_back('0);
    for (int i = 0; i < beats; i++) htd_blk_set_beat(loading.model_id, i, view[i]);
    loading.framing   = framing;
    loading.view_done = 1'b1;
    if (framing) expect_error(ERR_FRAMING, 1'b1);
    if (verbose)
      info($sformatf("job %0d loaded at cycle %0d, framing %0d", loading.index, cycle, framing));
    loading = null;
    view.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  function void take_output(bit [31:0] words[$], status_t status, longint first_cycle,
                            longint cycle);
    htd_job job;
    outputs++;
    last_status       = status;
    have_status       = 1'b1;
    last_output_cycle = cycle;
    if (pending.size() == 0) begin
      note_fail($sformatf(
                "status word with no job outstanding at cycle %0d: %s", cycle, status_str(status)));
      return;
    end
    job       = pending.pop_front();
    job.words = words;
    causes[status.cause]++;
    if (status.framing) framed++;
    job.status           = status;
    job.first_word_cycle = first_cycle;
    job.status_cycle     = cycle;
    check_job(job);
    done.push_back(job);
  endfunction

  function string case_head(htd_job job);
    return $sformatf("case seed=%s job %0d tag %0d [%s]", seed_name, job.index, job.tag,
                     job.desc_str());
  endfunction

  function void check_job(htd_job job);
    string          errs           [$];
    status_t        s;
    bit             delivered      [$];
    int             words_expected;
    int             model_halves;
    int             model_cause;
    int             model_checked;
    int             model_pass;
    bit             tb_crc_pass;
    bit             aborted;
    int             halves;
    bit      [31:0] model_word;
    int             first_bad_word;
    int             bad_words;

    s              = job.status;
    halves         = int'(s.halves);
    words_expected = block_words(job.k);
    job.checked    = 1'b1;

    // framing of the output record
    if (job.words.size() != words_expected)
      errs.push_back($sformatf("data words: expected %0d got %0d", words_expected, job.words.size()
                     ));
    if (!job.view_done) errs.push_back("output arrived before the block was fully received");

    // status fields the specification fixes without the model
    if (s.tag != 8'(job.tag))
      errs.push_back($sformatf("TAG: expected %0d got %0d", job.tag, s.tag));
    if (s.k != 13'(job.k)) errs.push_back($sformatf("K: expected %0d got %0d", job.k, s.k));
    if (s.reserved) errs.push_back("reserved bit 31 set");
    if (s.framing != job.framing)
      errs.push_back($sformatf("FRAMING: expected %0d got %0d", job.framing, s.framing));
    if (s.crc_checked != (build_early_stop & job.esen))
      errs.push_back(
          $sformatf("CRC_CHECKED: expected %0d got %0d", build_early_stop && job.esen, s.crc_checked
          ));
    if (s.cause == 2'd3) errs.push_back("CAUSE 3 is not defined");
    if (halves < 1 || halves > 2 * job.iter)
      errs.push_back($sformatf("HALVES %0d outside 1 to %0d", s.halves, 2 * job.iter));
    if (s.cause == CAUSE_LIMIT && halves != 2 * job.iter)
      errs.push_back($sformatf("CAUSE limit with HALVES %0d, ITER %0d", s.halves, job.iter));
    if (s.cause == CAUSE_EARLY && (!s.crc_checked || !s.crc_pass || halves % 2 == 0))
      errs.push_back("CAUSE early stop without a CRC pass after a natural half-iteration");
    aborted = s.cause == CAUSE_ABORT;
    if (aborted && job.abort_cycles.size() == 0)
      errs.push_back("CAUSE abort but no abort was written for this tag");

    // delivered bits and padding
    for (int w = 0; w < job.words.size(); w++) begin
      for (int b = 0; b < 32; b++) begin
        if (32 * w + b < job.k) delivered.push_back(job.words[w][b]);
        else if (job.words[w][b]) begin
          errs.push_back($sformatf("bit %0d past K in word %0d is set", b, w));
          break;
        end
      end
    end
    if (delivered.size() == job.k) begin
      tb_crc_pass = s.crc_checked && crc24_remainder(delivered, job.poly) == 0;
      if (s.crc_pass != tb_crc_pass)
        errs.push_back($sformatf(
                       "CRC_PASS: delivered bits give %0d, status has %0d", tb_crc_pass, s.crc_pass
                       ));
    end

    // the model on the beats the decoder saw
    if (job.view_done && job.data_defined()) begin
      htd_model_run(job.model_id, job.iter, job.scale, int'(job.esen), int'(job.poly), 0,
                    int'(build_compress), int'(build_early_stop), build_p_max, build_l_max);
      if (aborted && job.abort_cycles.size() > 0) begin
        int natural_halves;
        natural_halves = htd_model_halves(job.model_id);
        if (halves > natural_halves)
          errs.push_back(
              $sformatf(
              "abort at HALVES %0d, but the job ends after %0d without it", s.halves, natural_halves
              ));
        htd_model_run(job.model_id, job.iter, job.scale, int'(job.esen), int'(job.poly), halves,
                      int'(build_compress), int'(build_early_stop), build_p_max, build_l_max);
      end
      if (verbose)
        info($sformatf("model run %s: word 0 %08h", job.desc_str(), htd_model_word(job.model_id, 0)
             ));
      model_halves  = htd_model_halves(job.model_id);
      model_cause   = htd_model_cause(job.model_id);
      model_checked = htd_model_crc_checked(job.model_id);
      model_pass    = htd_model_crc_pass(job.model_id);
      if (halves != model_halves)
        errs.push_back($sformatf("HALVES: model %0d RTL %0d", model_halves, s.halves));
      if (int'(s.cause) != model_cause)
        errs.push_back($sformatf("CAUSE: model %0d RTL %0d", model_cause, s.cause));
      if (int'(s.crc_checked) != model_checked)
        errs.push_back($sformatf("CRC_CHECKED: model %0d RTL %0d", model_checked, s.crc_checked));
      if (int'(s.crc_pass) != model_pass)
        errs.push_back($sformatf("CRC_PASS: model %0d RTL %0d", model_pass, s.crc_pass));
      first_bad_word = -1;
      bad_words      = 0;
      for (int w = 0; w < words_expected && w < job.words.size(); w++) begin
        model_word = htd_model_word(job.model_id, w);
        if (model_word != job.words[w]) begin
          bad_words++;
          if (first_bad_word < 0) begin
            first_bad_word = w;
            errs.push_back($sformatf(
                           "data word %0d: model %08h RTL %08h", w, model_word, job.words[w]));
          end
        end
      end
      if (bad_words > 1) errs.push_back($sformatf("%0d data words differ in all", bad_words));
    end

    // abort timing, where the test could bound the half-iteration in progress
    if (job.abort_expect_missed && aborted)
      errs.push_back("abort accepted although the job was not in decode when it was written");
    if (job.abort_expect_taken && s.cause == CAUSE_LIMIT)
      errs.push_back("abort written during decode was missed (CAUSE limit)");
    if (job.abort_expect_taken && job.abort_h_hi > 0 && halves > job.abort_h_hi)
      errs.push_back(
          $sformatf(
          "HALVES %0d after an abort written by half-iteration %0d", s.halves, job.abort_h_hi));
    if (aborted && job.abort_h_lo > 0 && halves < job.abort_h_lo)
      errs.push_back(
          $sformatf(
          "HALVES %0d below half-iteration %0d in progress at the abort", s.halves, job.abort_h_lo
          ));

    if (errs.size() == 0) begin
      note_pass();
      if (verbose) info($sformatf("job %0d ok: %s", job.index, status_str(s)));
    end else begin
      string text;
      text = {case_head(job), "\n      got ", status_str(s)};
      foreach (errs[i]) text = {text, "\n      ", errs[i]};
      note_fail(text);
    end

    // error-rate bookkeeping against the transmitted information bits
    if (job.chan_mode == CHAN_AWGN && job.data_defined() && job.fault == FAULT_NONE &&
        delivered.size() == job.k) begin
      int errors = 0;
      for (int i = 0; i < job.k; i++) begin
        if (int'(delivered[i]) != htd_blk_info_bit(job.model_id, i)) errors++;
      end
      decoded_frames++;
      bit_errors += errors;
      if (errors > 0) frame_errors++;
    end
    job.release_block();
  endfunction

endclass
