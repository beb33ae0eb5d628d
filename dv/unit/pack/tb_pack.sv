// -----------------------------------------------------------------------------
// tb_pack.sv : output packer unit testbench
// -----------------------------------------------------------------------------

module tb_pack #(
  parameter bit EARLY_STOP_EN = 1'b1
);
  import htd_pkg::*;

  import "DPI-C" function void tb_report(
    input int passed,
    input int failed
  );

  // ===========================================================================
  // Seeds and sizes
  // ===========================================================================

  localparam int unsigned SEED_DIRECTED = 32'h9AC4_0001;
  localparam int unsigned SEED_RATE = 32'h9AC4_0002;
  localparam int unsigned SEED_BACKPRESS = 32'h9AC4_0003;
  localparam int unsigned SEED_SLOW_DRAIN = 32'h9AC4_0004;
  localparam int unsigned SEED_POLY_CHURN = 32'h9AC4_0005;
  localparam int unsigned SEED_RESET = 32'h9AC4_0006;

  localparam int RATE_BLOCKS = 120;
  localparam int BACKPRESS_BLOCKS = 600;
  localparam int SLOW_BLOCKS = 80;
  localparam int CHURN_BLOCKS = 80;
  localparam int RESET_ROUNDS = 40;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RUN_CYCLES_MAX = 2_000_000;

  localparam logic [23:0] CRC24A = 24'h864CFB;
  localparam logic [23:0] CRC24B = 24'h800063;

  // gap between the status word of one block and the first word of the next
  // when the next record is already waiting and its CRC table is ready
  localparam int BLOCK_GAP_BOUND = 2;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        drain_valid;
  htd_drain_t                  drain;
  logic                        drain_ready;
  logic                        hd_rd_en;
  logic        [   BANK_W-1:0] hd_rd_bank;
  logic        [HD_LINE_W-1:0] hd_rd_line;
  logic        [   WORD_W-1:0] hd_rd_data;
  logic                        hd_free;
  logic        [  HD_LINE_W:0] hd_free_lines;
  logic                        hd_tvalid;
  logic                        hd_tready;
  logic        [   WORD_W-1:0] hd_tdata;
  logic                        hd_tlast;
  logic                        hd_tuser;
  logic                        status_valid;
  htd_status_t                 status;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  htd_out_pack #(
    .EARLY_STOP_EN(EARLY_STOP_EN)
  ) u_pack (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_drain_valid  (drain_valid),
    .i_drain        (drain),
    .o_drain_ready  (drain_ready),
    .o_hd_rd_en     (hd_rd_en),
    .o_hd_rd_bank   (hd_rd_bank),
    .o_hd_rd_line   (hd_rd_line),
    .i_hd_rd_data   (hd_rd_data),
    .o_hd_free      (hd_free),
    .o_hd_free_lines(hd_free_lines),
    .o_hd_tvalid    (hd_tvalid),
    .i_hd_tready    (hd_tready),
    .o_hd_tdata     (hd_tdata),
    .o_hd_tlast     (hd_tlast),
    .o_hd_tuser     (hd_tuser),
    .o_status_valid (status_valid),
    .o_status       (status)
  );

  // ===========================================================================
  // Hard-decision buffer model
  // ===========================================================================

  logic [WORD_W-1:0] hd_mem[P_MAX][HD_LINES];

  // Read data arrives the cycle after the request and holds until the next.
  always @(posedge clk) begin
    if (hd_rd_en) begin
      hd_rd_data <= hd_mem[hd_rd_bank][hd_rd_line];
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int    passed;
  int    failed;
  string phase;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("[%0t] FAIL %s: %s", $time, phase, what);
      end
    end
  endfunction

  // ===========================================================================
  // Jobs and the independent packing
  // ===========================================================================

  typedef enum int {
    BITS_RANDOM,
    BITS_CRC_PASS,
    BITS_CRC_FLIP,
    BITS_ZERO,
    BITS_ONES
  } bits_kind_e;

  typedef struct {
    int unsigned k;
    int unsigned p;
    int unsigned l;
    int unsigned nwin;
    int unsigned last_pairs;
    int unsigned base;
    int unsigned tag;
    bit          es_en;
    logic [23:0] poly;
    bit          bits[];
    logic [31:0] words[$];
    htd_drain_t  record;
  } job_t;

  job_t               pending    [$];
  job_t               draining   [$];
  logic        [33:0] expected   [$];
  int unsigned        next_tag;
  int unsigned        alloc_line;
  int unsigned        used_lines;

  typedef struct {
    bit          ok;
    int unsigned p;
    int unsigned l;
  } shape_t;

  // segmentation of the specification, by division
  function automatic shape_t segment(input int unsigned k);
    for (int unsigned count = 16; count >= 1; count = count / 2) begin
      if (count <= P_MAX && k % count == 0 && (k / count) % 2 == 0 && k / count >= 32) begin
        return '{ok: (k / count) <= L_MAX, p: count, l: k / count};
      end
    end
    return '{ok: 1'b0, p: 0, l: 0};
  endfunction

  function automatic int unsigned random_k();
    int unsigned k;
    do begin
      case ($urandom_range(
          0, 4
      ))
        0:       k = 8 * $urandom_range(5, ((K_MAX < 512) ? K_MAX : 512) / 8);
        1:       k = 16 * $urandom_range(33, 64);
        2:       k = 32 * $urandom_range(33, 64);
        3:       k = 64 * $urandom_range(33, K_MAX / 64);
        default: k = 8 * $urandom_range(5, K_MAX / 8);
      endcase
    end while (!segment(
        k
    ).ok);
    return k;
  endfunction

  // remainder of sum b(k) x^(K-1-k) modulo x^24 + poly, one bit at a time
  function automatic logic [23:0] serial_remainder(input bit bits[], input int unsigned count,
                                                   input logic [23:0] poly);
    logic [23:0] remainder;
    remainder = '0;
    for (int unsigned index = 0; index < count; index++) begin
      bit top;
      top       = remainder[23];
      remainder = {remainder[22:0], bits[index]} ^ (top ? poly : 24'h0);
    end
    return remainder;
  endfunction

  function automatic job_t make_job(input int unsigned k, input bits_kind_e kind, input bit es_en,
                                    input logic [23:0] poly);
    job_t        job;
    logic [23:0] parity;
    job.k          = k;
    job.p          = segment(k).p;
    job.l          = segment(k).l;
    job.nwin       = (job.l + 31) / 32;
    job.last_pairs = (job.l - 32 * (job.nwin - 1)) / 2;
    job.es_en      = es_en;
    job.poly       = poly;
    job.bits       = new[k];
    foreach (job.bits[index]) begin
      case (kind)
        BITS_ZERO: job.bits[index] = 1'b0;
        BITS_ONES: job.bits[index] = 1'b1;
        default:   job.bits[index] = 1'($urandom());
      endcase
    end

    // append the parity that makes the whole block divisible by g
    if (kind == BITS_CRC_PASS || kind == BITS_CRC_FLIP) begin
      for (int index = 0; index < 24; index++) job.bits[k-24+index] = 1'b0;
      parity = serial_remainder(job.bits, k, poly);
      for (int index = 0; index < 24; index++) job.bits[k-24+index] = parity[23-index];
      if (kind == BITS_CRC_FLIP) begin
        int unsigned position;
        position           = $urandom_range(0, k - 1);
        job.bits[position] = !job.bits[position];
      end
    end

    // packing by position, independent of the line layout
    for (int unsigned word = 0; word < (k + 31) / 32; word++) begin
      logic [31:0] value;
      value = '0;
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        if (32 * word + bit_index < k) value[bit_index] = job.bits[32*word+bit_index];
      end
      job.words.push_back(value);
    end
    return job;
  endfunction

  function automatic logic [31:0] status_of(input job_t job);
    htd_status_t word;
    bit          checked;
    checked          = EARLY_STOP_EN && job.es_en;
    word             = '0;
    word.tag         = TAG_W'(job.tag);
    word.halves      = job.record.halves;
    word.cause       = job.record.cause;
    word.crc_checked = checked;
    word.crc_pass    = checked && (serial_remainder(job.bits, job.k, job.poly) == 24'h0);
    word.framing_err = job.record.framing_err;
    word.k           = K_W'(job.k);
    return 32'(word);
  endfunction

  // Lines of every bank, bits past the segment filled with noise; banks
  // above P get noise as well.
  task automatic load_lines(inout job_t job);
    for (int unsigned bank = 0; bank < P_MAX; bank++) begin
      for (int unsigned window = 0; window < job.nwin; window++) begin
        logic [31:0] line;
        line = $urandom();
        if (bank < job.p) begin
          for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
            if (32 * window + bit_index < job.l) begin
              line[bit_index] = job.bits[bank*job.l+32*window+bit_index];
            end
          end
        end
        hd_mem[bank][(job.base+window)%HD_LINES] = line;
      end
    end
  endtask

  task automatic scramble_lines(input int unsigned base, input int unsigned count);
    for (int unsigned bank = 0; bank < P_MAX; bank++) begin
      for (int unsigned window = 0; window < count; window++) begin
        hd_mem[bank][(base+window)%HD_LINES] = $urandom();
      end
    end
  endtask

  function automatic void queue_job(input int unsigned k, input bits_kind_e kind, input bit es_en,
                                    input logic [23:0] poly);
    job_t job;
    job                            = make_job(k, kind, es_en, poly);
    job.tag                        = next_tag;
    next_tag                       = (next_tag + 1) % 256;
    job.record                     = '0;
    job.record.job.tag             = TAG_W'(job.tag);
    job.record.job.desc.k          = K_W'(job.k);
    job.record.job.desc.f1         = K_W'($urandom());
    job.record.job.desc.f2         = K_W'($urandom());
    job.record.job.desc.iter_limit = ITER_W'($urandom_range(1, 8));
    job.record.job.desc.scale      = SCALE_W'($urandom_range(1, 16));
    job.record.job.desc.es_en      = es_en;
    job.record.job.desc.crc_poly   = poly;
    job.record.job.p_log2          = P_LOG2_W'($clog2(job.p));
    job.record.job.l               = L_W'(job.l);
    job.record.job.nwin            = NWIN_W'(job.nwin);
    job.record.job.last_pairs      = PAIRS_W'(job.last_pairs);
    job.record.halves              = HALF_W'($urandom_range(1, 16));
    job.record.cause               = htd_cause_e'($urandom_range(0, 2));
    job.record.framing_err         = ($urandom_range(0, 7) == 0);
    pending.push_back(job);
  endfunction

  function automatic logic [23:0] random_poly();
    case ($urandom_range(
        0, 3
    ))
      0:       return CRC24A;
      1:       return CRC24B;
      default: return 24'($urandom()) | 24'h1;
    endcase
  endfunction

  function automatic bits_kind_e random_kind();
    case ($urandom_range(
        0, 9
    ))
      0:       return BITS_ZERO;
      1:       return BITS_ONES;
      2, 3:    return BITS_CRC_FLIP;
      4, 5, 6: return BITS_CRC_PASS;
      default: return BITS_RANDOM;
    endcase
  endfunction

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  // traffic knobs, changed between phases
  int unsigned        ready_percent;
  int unsigned        burst_cycles;
  int unsigned        record_delay_max;
  bit                 hold_reset;

  int unsigned        record_wait;
  int unsigned        cycle_count;
  bit                 prev_stall;
  logic        [33:0] prev_word;

  // rate measurement
  bit                 measuring;
  int unsigned        block_first_cycle;
  bit                 block_started;
  int unsigned        last_status_cycle;
  bit                 next_waiting;
  bit                 next_table_ready;
  int unsigned        measured_words;
  int unsigned        measured_cycles;
  int unsigned        extra_cycles;
  int unsigned        extra_bound;
  int unsigned        gap_max;
  int unsigned        gaps;

  // polynomial whose power table the packer holds
  bit                 table_valid;
  logic        [23:0] table_poly;

  int unsigned        cycles_requested;
  int unsigned        cycles_done;

  // Test code asks for cycles and waits for them. A single driver process
  // runs them, so the cycle body is compiled once and not at every call.
  task automatic cycle();
    int unsigned ticket;
    cycles_requested++;
    ticket = cycles_requested;
    wait (cycles_done == ticket);
  endtask

  initial begin
    cycles_requested = 0;
    cycles_done      = 0;
    forever begin
      wait (cycles_requested != cycles_done);
      run_cycle();
      cycles_done++;
    end
  end

  task automatic run_cycle();
    bit          ready;
    int unsigned head_p;
    int unsigned head_base;
    int unsigned head_nwin;

    @(negedge clk);
    rst_n = !hold_reset;

    // decoder side: a record joins the drain queue once its lines are free
    if (pending.size() != 0 && draining.size() < DRAIN_DEPTH &&
        used_lines + pending[0].nwin <= HD_LINES) begin
      if (record_wait == 0) begin
        job_t job;
        job                = pending.pop_front();
        job.base           = alloc_line;
        job.record.hd_base = HD_LINE_W'(alloc_line);
        alloc_line         = (alloc_line + job.nwin) % HD_LINES;
        used_lines += job.nwin;
        load_lines(job);
        draining.push_back(job);
        foreach (job.words[index]) expected.push_back({2'b00, job.words[index]});
        expected.push_back({2'b11, status_of(job)});
        record_wait = $urandom_range(0, record_delay_max);
      end else begin
        record_wait--;
      end
    end
    drain_valid = (draining.size() != 0);
    drain       = (draining.size() != 0) ? draining[0].record : htd_drain_t'($urandom());

    // backpressure
    if (burst_cycles != 0) begin
      ready = ((cycle_count / burst_cycles) % 2 == 0) || ($urandom_range(0, 99) < ready_percent);
    end else begin
      ready = ($urandom_range(0, 99) < ready_percent);
    end
    hd_tready = ready;
    #4;

    if (!rst_n) begin
      check(!hd_tvalid, "o_hd_tvalid low in reset");
      check(!drain_ready && !hd_free && !status_valid, "no completion in reset");
      prev_stall = 1'b0;
      @(posedge clk);
      #1;
      return;
    end

    // stream stability
    if (prev_stall) begin
      check(hd_tvalid, "o_hd_tvalid fell under backpressure");
      check({hd_tuser, hd_tlast, hd_tdata} == prev_word, "word changed under backpressure");
    end
    prev_stall = hd_tvalid && !hd_tready;
    prev_word  = {hd_tuser, hd_tlast, hd_tdata};

    // reads stay inside the head job's lines
    if (hd_rd_en) begin
      check(draining.size() != 0, "read without a drain record");
      if (draining.size() != 0) begin
        head_p    = draining[0].p;
        head_base = draining[0].base;
        head_nwin = draining[0].nwin;
        check(hd_rd_bank < head_p, $sformatf("read of bank %0d with P = %0d", hd_rd_bank, head_p));
        check((hd_rd_line + HD_LINES - head_base) % HD_LINES < head_nwin, $sformatf(
              "read of line %0d outside %0d + %0d", hd_rd_line, head_base, head_nwin));
      end
    end

    // output words against the independent packing
    if (hd_tvalid && hd_tready) begin
      check(expected.size() != 0, "word with nothing expected");
      if (expected.size() != 0) begin
        logic [33:0] want;
        want = expected.pop_front();
        check(hd_tuser == want[33] && hd_tlast == want[32], $sformatf(
              "TUSER/TLAST %0b%0b, expected %0b%0b", hd_tuser, hd_tlast, want[33], want[32]));
        check(hd_tdata == want[31:0], $sformatf(
              "%s 0x%08h, expected 0x%08h", want[33] ? "status" : "word", hd_tdata, want[31:0]));
      end
      if (measuring) begin
        if (!hd_tuser && !block_started) begin
          block_started     = 1'b1;
          block_first_cycle = cycle_count;
          if (next_waiting && next_table_ready) begin
            int unsigned gap;
            gap = cycle_count - last_status_cycle - 1;
            gaps++;
            if (gap > gap_max) gap_max = gap;
            check(gap <= BLOCK_GAP_BOUND, $sformatf("gap of %0d cycles between blocks", gap));
          end
        end
      end
    end

    // completion
    check(status_valid == (hd_tvalid && hd_tready && hd_tuser),
          "o_status_valid with the status word");
    check(drain_ready == status_valid, "o_drain_ready with the status word");
    check(hd_free == status_valid, "o_hd_free with the status word");
    if (status_valid) begin
      job_t job;
      check(draining.size() != 0, "status without a record");
      if (draining.size() != 0) begin
        job = draining.pop_front();
        check(32'(status) == status_of(job), "o_status matches the status word");
        check(hd_free_lines == job.nwin, $sformatf(
              "freed %0d lines, job holds %0d", hd_free_lines, job.nwin));
        if (measuring && block_started) begin
          int unsigned spent;
          int unsigned words;
          int unsigned allowed;
          spent   = cycle_count - block_first_cycle + 1;
          words   = job.words.size() + 1;
          allowed = (job.l % 32 != 0) ? job.p : 0;
          measured_words += words;
          measured_cycles += spent;
          extra_cycles += spent - words;
          extra_bound += allowed;
          check(spent <= words + allowed, $sformatf(
                "K = %0d took %0d cycles for %0d words", job.k, spent, words));
        end
        block_started     = 1'b0;
        last_status_cycle = cycle_count;
        next_waiting      = (draining.size() != 0);
        if (EARLY_STOP_EN && job.es_en) begin
          table_valid = 1'b1;
          table_poly  = job.poly;
        end
        next_table_ready = (draining.size() != 0) &&
                           (!EARLY_STOP_EN || !draining[0].es_en ||
                            (table_valid && table_poly == draining[0].poly));
        used_lines -= job.nwin;
        @(posedge clk);
        #1;
        scramble_lines(job.base, job.nwin);
        cycle_count++;
        return;
      end
    end

    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  task automatic run_until_idle();
    int unsigned limit;
    limit = 0;
    while ((pending.size() != 0 || draining.size() != 0 || expected.size() != 0) &&
           limit < WATCHDOG_CYCLES) begin
      cycle();
      limit++;
    end
    check(limit < WATCHDOG_CYCLES, "traffic did not drain");
    repeat (3) cycle();
  endtask

  task automatic do_reset(input int unsigned cycles);
    hold_reset = 1'b1;
    repeat (cycles) cycle();
    pending.delete();
    draining.delete();
    expected.delete();
    next_tag      = 0;
    alloc_line    = 0;
    used_lines    = 0;
    block_started = 1'b0;
    table_valid   = 1'b0;
    record_wait   = 0;
    hold_reset    = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every segment shape that matters, at full rate and under backpressure
  task automatic test_directed();
    int unsigned sizes[$] = '{
        40,
        48,
        56,
        64,
        72,
        96,
        104,
        128,
        136,
        504,
        512,
        528,
        544,
        1008,
        1024,
        1056,
        2016,
        2048,
        2112,
        4096,
        6080,
        6112,
        6144
    };
    phase = "directed";
    void'($urandom(SEED_DIRECTED));
    foreach (sizes[index]) begin
      if (!segment(sizes[index]).ok) continue;
      queue_job(sizes[index], BITS_CRC_PASS, 1'b1, CRC24A);
      queue_job(sizes[index], BITS_RANDOM, 1'b1, CRC24A);
      queue_job(sizes[index], BITS_ONES, 1'b0, CRC24B);
    end
    ready_percent    = 100;
    burst_cycles     = 0;
    record_delay_max = 0;
    run_until_idle();

    foreach (sizes[index]) begin
      if (!segment(sizes[index]).ok) continue;
      queue_job(sizes[index], BITS_CRC_FLIP, 1'b1, CRC24B);
      queue_job(sizes[index], BITS_ZERO, 1'b1, CRC24A);
    end
    ready_percent = 40;
    run_until_idle();
  endtask

  // output rate with the output always ready and records waiting
  task automatic test_rate();
    logic [23:0] poly;
    phase = "rate";
    void'($urandom(SEED_RATE));
    poly = random_poly();
    repeat (RATE_BLOCKS) begin
      queue_job(random_k(), random_kind(), ($urandom_range(0, 3) != 0), poly);
    end
    ready_percent    = 100;
    burst_cycles     = 0;
    record_delay_max = 0;
    measuring        = 1'b1;
    measured_words   = 0;
    measured_cycles  = 0;
    extra_cycles     = 0;
    extra_bound      = 0;
    gap_max          = 0;
    gaps             = 0;
    next_waiting     = 1'b0;
    run_until_idle();
    measuring = 1'b0;
    $display("rate: %0d words in %0d cycles inside blocks (%0d.%03d words per cycle)",
             measured_words, measured_cycles, measured_words / measured_cycles,
             (1000 * measured_words / measured_cycles) % 1000);
    $display(
        "rate: %0d cycles above one word per cycle, bound %0d (one per segment when L mod 32 != 0)",
        extra_cycles, extra_bound);
    $display("rate: largest gap between blocks %0d cycles over %0d block changes", gap_max, gaps);
    check(gaps > RATE_BLOCKS / 2, "rate phase measured back-to-back blocks");
  endtask

  // random backpressure patterns
  task automatic test_backpressure();
    phase = "backpressure";
    void'($urandom(SEED_BACKPRESS));
    for (int round = 0; round < 5; round++) begin
      repeat (BACKPRESS_BLOCKS / 5) begin
        queue_job(random_k(), random_kind(), $urandom_range(0, 1), random_poly());
      end
      case (round)
        0: begin
          ready_percent = 50;
          burst_cycles  = 0;
        end
        1: begin
          ready_percent = 10;
          burst_cycles  = 0;
        end
        2: begin
          ready_percent = 0;
          burst_cycles  = 7;
        end
        3: begin
          ready_percent = 30;
          burst_cycles  = 40;
        end
        default: begin
          ready_percent = 90;
          burst_cycles  = 0;
        end
      endcase
      record_delay_max = 3;
      run_until_idle();
    end
    burst_cycles = 0;
  endtask

  // records arrive slowly, so the packer often idles between blocks
  task automatic test_slow_drain();
    phase = "slow records";
    void'($urandom(SEED_SLOW_DRAIN));
    repeat (SLOW_BLOCKS) queue_job(random_k(), random_kind(), $urandom_range(0, 1), random_poly());
    ready_percent    = 80;
    record_delay_max = 60;
    run_until_idle();
    record_delay_max = 0;
  endtask

  // a new polynomial on nearly every block, mostly short blocks
  task automatic test_poly_churn();
    phase = "polynomial churn";
    void'($urandom(SEED_POLY_CHURN));
    repeat (CHURN_BLOCKS) begin
      queue_job(8 * $urandom_range(5, 40), ($urandom_range(0, 1
                ) == 1) ? BITS_CRC_PASS : BITS_CRC_FLIP, 1'b1, ($urandom_range(0, 3
                ) == 0) ? CRC24A : random_poly());
    end
    ready_percent = 100;
    run_until_idle();
  endtask

  // reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    phase = "reset under traffic";
    void'($urandom(SEED_RESET));
    repeat (RESET_ROUNDS) begin
      repeat ($urandom_range(
          1, 6
      ))
      queue_job(random_k(), random_kind(), $urandom_range(0, 1), random_poly());
      ready_percent = $urandom_range(20, 100);
      repeat ($urandom_range(1, 400)) cycle();
      do_reset($urandom_range(1, 3));
      queue_job(random_k(), random_kind(), 1'b1, random_poly());
      queue_job(random_k(), random_kind(), 1'b1, random_poly());
      run_until_idle();
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A hang ends the run as a failure.
  initial begin
    repeat (RUN_CYCLES_MAX) @(posedge clk);
    $display("[%0t] FAIL watchdog: no end after %0d cycles", $time, RUN_CYCLES_MAX);
    tb_report(passed, failed + 1);
    $finish;
  end

  initial begin
    passed           = 0;
    failed           = 0;
    phase            = "start";
    rst_n            = 1'b0;
    hold_reset       = 1'b1;
    drain_valid      = 1'b0;
    drain            = '0;
    hd_tready        = 1'b0;
    ready_percent    = 100;
    burst_cycles     = 0;
    record_delay_max = 0;
    record_wait      = 0;
    cycle_count      = 0;
    prev_stall       = 1'b0;
    prev_word        = '0;
    measuring        = 1'b0;
    block_started    = 1'b0;
    table_valid      = 1'b0;
    table_poly       = '0;
    next_tag         = 0;
    alloc_line       = 0;
    used_lines       = 0;
    foreach (hd_mem[bank, line]) hd_mem[bank][line] = $urandom();
    repeat (3) cycle();
    hold_reset = 1'b0;

    test_directed();
    test_rate();
    test_backpressure();
    test_slow_drain();
    test_poly_churn();
    test_reset();

    $display("%0d cycles", cycle_count);
    tb_report(passed, failed);
    $finish;
  end

endmodule
