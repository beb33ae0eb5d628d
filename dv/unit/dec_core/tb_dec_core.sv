// -----------------------------------------------------------------------------
// tb_dec_core.sv : decode core unit testbench
// -----------------------------------------------------------------------------

module tb_dec_core #(
  parameter bit ES = 1'b1
);
  import htd_pkg::*;

  // ===========================================================================
  // Seeds, constants and test-wide counters
  // ===========================================================================

  localparam int unsigned SEED_FIXED_SIZES = 32'hDEC0_0001;
  localparam int unsigned SEED_RANDOM_JOBS = 32'hDEC0_0002;
  localparam int unsigned SEED_CRC_CASES = 32'hDEC0_0003;
  localparam int unsigned SEED_ABORT_CASES = 32'hDEC0_0004;
  localparam int unsigned SEED_BACKPRESSURE = 32'hDEC0_0005;
  localparam int unsigned SEED_RESET = 32'hDEC0_0006;
  localparam int unsigned SEED_FULL_SIZE = 32'hDEC0_0007;

  localparam int RANDOM_JOBS = 24;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int ERROR_PRINT_LIMIT = 40;

  // The stop of a half-iteration is decided this many cycles after its last
  // forward slot reaches the SISO inputs (results plus write and CRC combine).
  localparam int DECIDE_AFTER_SLOT = SISO_FWD_LAT + 2;

  localparam int unsigned CRC24A = 32'h0086_4CFB;
  localparam int unsigned CRC24B = 32'h0080_0063;

  // abort plans
  localparam int ABORT_NONE = 0;
  localparam int ABORT_MID_HALF = 1;  // offset cycles after the first slot of a half
  localparam int ABORT_IN_GAP = 2;  // offset cycles after the last slot of a half
  localparam int ABORT_WRONG = 3;  // another tag, mid-half

  // Pass and fail counts live in an object, whose methods the simulator keeps
  // out of line; the many call sites stay small that way.
  class tb_tally;
    int passed;
    int failed;
    int printed;

    function void check(input bit ok, input string what, input int cycle);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (printed < ERROR_PRINT_LIMIT) begin
          $display("FAIL [cycle %0d] %s", cycle, what);
          printed++;
        end
      end
    endfunction

    // errors inside one item (a job or a half-iteration) are collected and
    // reported by one check at its end
    function void note(inout int errors, input bit ok, input string what, input int cycle);
      if (!ok) begin
        errors++;
        if (printed < ERROR_PRINT_LIMIT) begin
          $display("  error [cycle %0d] %s", cycle, what);
          printed++;
        end
      end
    endfunction
  endclass

  tb_tally tally;
  bit      verbose;
  int      cyc;

  task automatic check(input bit ok, input string what);
    tally.check(ok, what, cyc);
  endtask

  task automatic note(inout int errors, input bit ok, input string what);
    tally.note(errors, ok, what, cyc);
  endtask

  // ===========================================================================
  // Pseudo-random numbers
  // ===========================================================================

  class tb_rng;
    int unsigned state;

    function new(input int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // uniform in lo..hi
    function int range(input int lo, input int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction
  endclass

  tb_rng rng;

  function automatic int unsigned mix(input int unsigned value);
    int unsigned h;
    h = value;
    h ^= h >> 16;
    h *= 32'h7FEB_352D;
    h ^= h >> 15;
    h *= 32'h846C_A68B;
    h ^= h >> 16;
    return h;
  endfunction

  // ===========================================================================
  // Reference arithmetic: segmentation, QPP, CRC
  // ===========================================================================

  function automatic int siso_count(input int k);
    for (int p = P_MAX; p >= 1; p = p / 2) begin
      if ((k % p == 0) && ((k / p) % 2 == 0) && (k / p >= L_MIN)) begin
        return p;
      end
    end
    return 0;
  endfunction

  function automatic int qpp(input int k, input int f1, input int f2, input int x);
    longint value;
    value = (longint'(f1) * x + longint'(f2) * x * x) % longint'(k);
    return int'(value);
  endfunction

  function automatic bit is_permutation(input int k, input int f1, input int f2);
    /*verilator no_inline_task*/
    bit seen[];
    seen = new[k];
    for (int x = 0; x < k; x++) begin
      int v;
      v = qpp(k, f1, f2, x);
      if (seen[v]) begin
        return 1'b0;
      end
      seen[v] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int r;
      r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  // product of the distinct prime factors of k
  function automatic int radical(input int k);
    int r;
    int n;
    r = 1;
    n = k;
    for (int f = 2; f * f <= n; f++) begin
      if (n % f == 0) begin
        r *= f;
        while (n % f == 0) begin
          n /= f;
        end
      end
    end
    if (n > 1) begin
      r *= n;
    end
    return r;
  endfunction

  // a random QPP that is a permutation, checked by enumeration
  function automatic void random_qpp(input tb_rng r, input int k, output int f1, output int f2);
    int step;
    step = radical(k);
    if (step % 2 != 0) begin
      step *= 2;
    end
    for (int tries = 0; tries < 1000; tries++) begin
      f1 = 2 * r.range(0, k / 2 - 1) + 1;
      f2 = step * r.range(1, (k - 1) / step);
      if ((gcd(f1, k) == 1) && (f2 < k) && is_permutation(k, f1, f2)) begin
        return;
      end
    end
    $fatal(1, "tb: no permutation QPP found for K = %0d", k);
  endfunction

  // remainder of sum b(i) x^(n-1-i) modulo g, bit-serial long division
  function automatic logic [CRC_W-1:0] crc_remainder(input bit bits[], input int n,
                                                     input logic [CRC_W-1:0] poly);
    /*verilator no_inline_task*/
    logic [CRC_W:0] r;
    r = '0;
    for (int i = 0; i < n; i++) begin
      r = {r[CRC_W-1:0], bits[i]};
      if (r[CRC_W]) begin
        r ^= {1'b1, poly};
      end
    end
    return r[CRC_W-1:0];
  endfunction

  function automatic logic [CRC_W-1:0] x_power_mod(input int e, input logic [CRC_W-1:0] poly);
    /*verilator no_inline_task*/
    logic [CRC_W:0] r;
    r = 1;
    for (int i = 0; i < e; i++) begin
      r = r << 1;
      if (r[CRC_W]) begin
        r ^= {1'b1, poly};
      end
    end
    return r[CRC_W-1:0];
  endfunction

  function automatic logic [CRC_W-1:0] divide_x(input logic [CRC_W-1:0] c,
                                                input logic [CRC_W-1:0] poly);
    logic [CRC_W:0] v;
    v = {1'b0, c};
    if (c[0]) begin
      v ^= {1'b1, poly};
    end
    return v[CRC_W:1];
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================

  class tb_job;
    string               name;
    int                  k;
    int                  f1;
    int                  f2;
    int                  p;
    int                  l;
    int                  nwin;
    int                  last_pairs;
    int                  iter;
    int                  scale;
    bit                  es_en;
    logic    [CRC_W-1:0] poly;
    int                  tag;
    bit                  framing;
    bit                  perm;
    bit                  non_perm_case;
    bit                  zero_seeds;
    int                  good_half;
    int                  salt;
    int                  feed_delay;
    int                  abort_mode;
    int                  abort_half;
    int                  abort_offset;

    int                  pi            [];
    int                  sys           [];
    int                  par1          [];
    int                  par2          [];
    bit                  good          [];
    logic    [CRC_W-1:0] seed          [P_MAX];
    sm_vec_t             tail          [2    ];

    // allocation and observations
    int                  llr_base;
    int                  llr_rows;
    int                  hd_base;
    int                  pop_cycle;
    int                  abort_cycle;
    int                  decide_cycle  [32   ];
    int                  apri_ref      [];
    int                  apri_next     [];
    int                  hd_cur        [];
    int                  hd_done       [];
    int                  halves_done;
    int                  exp_halves;
    int                  exp_cause;
    bit                  stopped;

    function new(input string job_name, input int job_k, input int job_f1, input int job_f2);
      name        = job_name;
      k           = job_k;
      f1          = job_f1;
      f2          = job_f2;
      p           = siso_count(k);
      l           = (p == 0) ? 0 : k / p;
      nwin        = (l + WIN - 1) / WIN;
      last_pairs  = (l - WIN * (nwin - 1)) / 2;
      iter        = 2;
      scale       = 12;
      es_en       = 1'b0;
      poly        = CRC_W'(CRC24A);
      good_half   = 0;
      abort_mode  = ABORT_NONE;
      abort_cycle = -1;
      pi          = new[k];
      for (int x = 0; x < k; x++) begin
        pi[x] = qpp(k, f1, f2, x);
      end
      perm = is_permutation(k, f1, f2);
    endfunction

    // channel data, CRC seeds and the CRC-good word
    function void fill(input tb_rng r);
      logic [CRC_W-1:0] rem;
      salt = int'(r.next());
      sys  = new[k];
      par1 = new[k];
      par2 = new[k];
      for (int i = 0; i < k; i++) begin
        sys[i]  = r.range(-31, 31);
        par1[i] = r.range(-31, 31);
        par2[i] = r.range(-31, 31);
      end
      for (int d = 0; d < 2; d++) begin
        for (int s = 0; s < NSTATE; s++) begin
          tail[d][s] = SM_W'(r.next());
        end
      end
      good = new[k];
      for (int i = 0; i < k - CRC_W; i++) begin
        good[i] = r.next() % 2 == 1;
      end
      for (int i = k - CRC_W; i < k; i++) begin
        good[i] = 1'b0;
      end
      rem = crc_remainder(good, k, poly);
      for (int j = 0; j < CRC_W; j++) begin
        good[k-1-j] = rem[j];
      end
      // seeds past the active SISOs are undefined, so they get noise
      for (int t = 0; t < P_MAX; t++) begin
        if (t >= p) begin
          seed[t] = CRC_W'(r.next());
        end else begin
          seed[t] = (es_en && !zero_seeds) ? x_power_mod(k - 1 - t * l, poly) : '0;
        end
      end
      apri_ref  = new[k];
      apri_next = new[k];
      hd_cur    = new[k];
      hd_done   = new[k];
    endfunction

    function htd_ctx_t ctx();
      htd_ctx_t c;
      c                     = '0;
      c.job.tag             = TAG_W'(tag);
      c.job.desc.k          = K_W'(k);
      c.job.desc.f1         = K_W'(f1);
      c.job.desc.f2         = K_W'(f2);
      c.job.desc.iter_limit = ITER_W'(iter);
      c.job.desc.scale      = SCALE_W'(scale);
      c.job.desc.es_en      = es_en;
      c.job.desc.crc_poly   = poly;
      c.job.p_log2          = P_LOG2_W'($clog2(p));
      c.job.l               = L_W'(l);
      c.job.nwin            = NWIN_W'(nwin);
      c.job.last_pairs      = PAIRS_W'(last_pairs);
      c.llr_base            = LLR_ROW_AW'(llr_base);
      c.llr_rows            = (LLR_ROW_AW + 1)'(llr_rows);
      c.framing_err         = framing;
      c.tail[0]             = tail[0];
      c.tail[1]             = tail[1];
      for (int t = 0; t < P_MAX; t++) begin
        c.crc_seed[t] = seed[t];
      end
      return c;
    endfunction
  endclass

  // SISO model outputs: an extrinsic word and a hard decision that depend on
  // every input seen in the backward slot, so a wrong input shows up later
  function automatic int ext_value(input int salt, input int half, input int k, input int sys,
                                   input int par, input int apri);
    int unsigned h;
    h = mix(
        salt ^ mix(half * 65537 + k) ^ mix((sys + 64) | ((par + 64) << 8) | ((apri + 128) << 16)));
    return int'(h % 127) - 63;
  endfunction

  function automatic bit hd_hash(input int salt, input int half, input int k, input int ext);
    return mix(salt * 3 + half * 7919 + k * 104729 + ext) % 2 == 1;
  endfunction

  // CRC decision as the engine defines it: seed stepping and partial sums
  function automatic bit crc_decision(input tb_job job);
    /*verilator no_inline_task*/
    logic [CRC_W-1:0] acc;
    logic [CRC_W-1:0] c;
    acc = '0;
    for (int t = 0; t < job.p; t++) begin
      c = job.seed[t];
      for (int o = 0; o < job.l; o++) begin
        if (job.hd_cur[t*job.l+o] == 1) begin
          acc ^= c;
        end
        c = divide_x(c, job.poly);
      end
    end
    return acc == '0;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           ready_valid;
  htd_ctx_t                       ready_ctx;
  logic                           ready_pop;
  logic                           llr_free;
  logic          [  LLR_ROW_AW:0] llr_free_rows;
  logic                           llr_rd_en;
  logic          [LLR_ROW_AW-1:0] llr_rd_row;
  logic          [     ROW_W-1:0] llr_rd_data   [P_MAX];
  htd_sched_t                     sched;
  htd_siso_in_t                   siso_in       [P_MAX];
  sm_vec_t                        tail;
  htd_siso_out_t                  siso_out      [P_MAX];
  logic                           drain_valid;
  htd_drain_t                     drain;
  logic                           drain_ready;
  logic                           hd_rd_en;
  logic          [    BANK_W-1:0] hd_rd_bank;
  logic          [ HD_LINE_W-1:0] hd_rd_line;
  logic          [    WORD_W-1:0] hd_rd_data;
  logic                           hd_free;
  logic          [   HD_LINE_W:0] hd_free_lines;
  logic                           abort;
  logic                           dec_active;
  logic          [     TAG_W-1:0] dec_tag;
  logic          [          31:0] switch_idle;
  logic          [          31:0] starved_idle;
  logic          [          31:0] decode_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  htd_dec_core #(
    .EARLY_STOP_EN(ES)
  ) dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_ready_valid  (ready_valid),
    .i_ready_ctx    (ready_ctx),
    .o_ready_pop    (ready_pop),
    .o_llr_free     (llr_free),
    .o_llr_free_rows(llr_free_rows),
    .o_llr_rd_en    (llr_rd_en),
    .o_llr_rd_row   (llr_rd_row),
    .i_llr_rd_data  (llr_rd_data),
    .o_sched        (sched),
    .o_siso_in      (siso_in),
    .o_tail         (tail),
    .i_siso_out     (siso_out),
    .o_drain_valid  (drain_valid),
    .o_drain        (drain),
    .i_drain_ready  (drain_ready),
    .i_hd_rd_en     (hd_rd_en),
    .i_hd_rd_bank   (hd_rd_bank),
    .i_hd_rd_line   (hd_rd_line),
    .o_hd_rd_data   (hd_rd_data),
    .i_hd_free      (hd_free),
    .i_hd_free_lines(hd_free_lines),
    .i_abort        (abort),
    .o_dec_active   (dec_active),
    .o_dec_tag      (dec_tag),
    .o_switch_idle  (switch_idle),
    .o_starved_idle (starved_idle),
    .o_decode_cycles(decode_cycles)
  );

  // a desynchronised run ends here instead of hanging
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc == WATCHDOG_CYCLES) begin
      tally.failed++;
      $display("FAIL [cycle %0d] watchdog: the run did not finish", cyc);
      $display("%0d passed, %0d failed", tally.passed, tally.failed);
      $fatal(1, "tb_dec_core: watchdog");
    end
  end

  // ===========================================================================
  // Job feeder, loaded queue and LLR buffer model
  // ===========================================================================

  tb_job dec_job;  // job the core decodes (last popped)
  tb_job pending_q[$];  // not yet loaded
  tb_job loaded_q[$];  // loaded, visible to the core
  tb_job popped_q[$];  // taken by the core, in order
  tb_job drain_q[$];  // stopped, record expected
  int jobs_done;
  int next_tag;
  int llr_head;
  int llr_free_count;
  tb_job llr_owner_q[$];  // jobs holding LLR rows, in allocation order
  int feed_wait;
  bit feed_hold;  // scenario stops loading
  int hd_head;
  int hd_free_count;
  int drain_slots;
  logic [ROW_W-1:0] llr_mem[P_MAX][LLR_ROWS];

  task automatic load_rows(input tb_job job);
    int rows;
    rows = (job.l + LANES - 1) / LANES;
    for (int b = 0; b < P_MAX; b++) begin
      for (int section = 0; section < 3; section++) begin
        for (int r = 0; r < rows; r++) begin
          logic [ROW_W-1:0] row;
          for (int n = 0; n < LANES; n++) begin
            int offset;
            int value;
            offset = r * LANES + n;
            value  = rng.range(-31, 31);
            if (b < job.p && offset < job.l) begin
              int pos;
              pos = b * job.l + offset;
              unique case (section)
                0:       value = job.sys[pos];
                1:       value = job.par1[pos];
                default: value = job.par2[pos];
              endcase
            end
            row[n*LLR_W+:LLR_W] = LLR_W'(value);
          end
          llr_mem[b][(job.llr_base+section*rows+r)%LLR_ROWS] = row;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // pop by the core in this cycle: lines, drain slot and order
      if (ready_pop) begin
        check(loaded_q.size() > 0, "pop from an empty loaded queue");
        if (loaded_q.size() > 0) begin
          tb_job job;
          job = loaded_q.pop_front();
          check(hd_free_count >= job.nwin && drain_slots < DRAIN_DEPTH,
                "job started without hard-decision lines or a drain slot");
          job.pop_cycle = cyc;
          job.hd_base   = hd_head;
          hd_head       = (hd_head + job.nwin) % HD_LINES;
          hd_free_count -= job.nwin;
          drain_slots++;
          dec_job = job;
          popped_q.push_back(job);
        end
      end

      // LLR rows freed in order
      if (llr_free) begin
        check(llr_owner_q.size() > 0 && llr_owner_q[0].llr_rows == int'(llr_free_rows),
              "LLR rows freed out of order or with the wrong count");
        if (llr_owner_q.size() > 0) begin
          void'(llr_owner_q.pop_front());
          llr_free_count += int'(llr_free_rows);
        end
      end
    end

    // load the next job when its rows fit and the loaded queue has room; this
    // also runs in reset, so a job can wait in the first cycle after it
    if (feed_wait > 0) begin
      feed_wait--;
    end else if (!feed_hold && pending_q.size() > 0 && loaded_q.size() < LOADED_DEPTH) begin
      tb_job job;
      int    rows;
      job  = pending_q[0];
      rows = 3 * ((job.l + LANES - 1) / LANES);
      if (rows <= llr_free_count) begin
        void'(pending_q.pop_front());
        job.tag      = next_tag;
        next_tag     = (next_tag + 1) % 256;
        job.llr_base = llr_head;
        job.llr_rows = rows;
        llr_head     = (llr_head + rows) % LLR_ROWS;
        llr_free_count -= rows;
        load_rows(job);
        llr_owner_q.push_back(job);
        loaded_q.push_back(job);
        if (pending_q.size() > 0) begin
          feed_wait = pending_q[0].feed_delay;
        end
      end
    end

    ready_valid <= loaded_q.size() > 0;
    ready_ctx   <= (loaded_q.size() > 0) ? loaded_q[0].ctx() : '0;

    if (llr_rd_en) begin
      for (int b = 0; b < P_MAX; b++) begin
        llr_rd_data[b] <= llr_mem[b][llr_rd_row];
      end
    end
  end

  // ===========================================================================
  // Abort requests, accepted as the job controller does
  // ===========================================================================

  logic             abort_req;
  logic [TAG_W-1:0] abort_tag;
  int               abort_at;
  int               abort_at_tag;

  assign abort = abort_req && dec_active && (dec_tag == abort_tag);

  always @(posedge clk) begin
    abort_req <= rst_n && (abort_at == cyc + 1);
    abort_tag <= TAG_W'(abort_at_tag);
  end

  // ===========================================================================
  // SISO models and scoreboard
  // ===========================================================================

  htd_siso_out_t out_pipe[P_MAX][SISO_FWD_LAT];

  for (genvar t = 0; t < P_MAX; t++) begin : g_out
    assign siso_out[t] = out_pipe[t][SISO_FWD_LAT-1];
  end

  tb_job cur;  // job at the SISO inputs
  int    cur_half;
  int    half_errors;
  bit    prev_active;
  int    prologue_cycles;
  int    expect_period;
  int    expect_cycle;
  int    decide_at;
  int    decide_half;
  tb_job decide_job;
  int    seen_sys                       [P_MAX] [APRI_DEPTH] [2];
  int    seen_par                       [P_MAX] [APRI_DEPTH] [2];
  int    seen_apri                      [P_MAX] [APRI_DEPTH] [2];
  int    bwd_count                      [P_MAX] [APRI_DEPTH];
  int    fwd_count                      [P_MAX] [APRI_DEPTH];

  // decode cycles and block rate
  int    exp_decode_cycles;
  bit    check_decode_next;
  int    prev_stop_cycle;
  int    block_period;

  // idle accounting
  int    idle_switch;
  int    idle_starved;
  bit    await_first;
  int    exp_switch_idle;
  int    exp_starved_idle;
  bit    check_idle_next;
  int    gap_idle;
  int    max_gap_idle;
  int    starts_with_switch;
  int    starts_with_starved;
  int    job_gap_idle;

  // per half-iteration memory traffic
  int    apri_rd_count                  [K_MAX];
  int    apri_wr_count                  [K_MAX];
  int    hd_wr_count                    [K_MAX];
  int    llr_reads;
  int    bad_rows;
  int    traffic_errors;
  int    collisions;
  int    dropped_reads;

  function automatic int sched_errors_for(input tb_job job, input htd_sched_t s);
    /*verilator no_inline_task*/
    int e;
    e = 0;
    if (int'(s.nwin) != job.nwin) e++;
    if (int'(s.last_pairs) != job.last_pairs) e++;
    if (int'(s.p_log2) != $clog2(job.p)) e++;
    if (int'(s.scale) != job.scale) e++;
    if (s.pass != ((s.half % 2 == 1) ? PASS_NAT : PASS_INT)) e++;
    return e;
  endfunction

  task automatic reset_traffic();
    for (int i = 0; i < K_MAX; i++) begin
      apri_rd_count[i] = 0;
      apri_wr_count[i] = 0;
      hd_wr_count[i]   = 0;
    end
    llr_reads      = 0;
    bad_rows       = 0;
    traffic_errors = 0;
  endtask

  // the end of a half-iteration: traffic, stop decision and the record
  task automatic decide(input tb_job job, input int h);
    bit early;
    bit limit;
    bit abort_pending;
    bit abort_now;
    bit stop_base;
    int rows;
    int errors;

    errors              = 0;
    rows                = (job.l + LANES - 1) / LANES;
    job.decide_cycle[h] = cyc;
    job.halves_done     = h;

    // memory traffic of the half-iteration
    note(errors, llr_reads == ((h % 2 == 1) ? 2 * rows : rows), $sformatf(
         "%s h%0d: %0d LLR row reads", job.name, h, llr_reads));
    note(errors, bad_rows == 0, $sformatf("%s h%0d: LLR reads outside the job", job.name, h));
    if (job.perm) begin
      for (int i = 0; i < job.k; i++) begin
        if (apri_rd_count[i] != ((h == 1) ? 0 : 1) || apri_wr_count[i] != 1
            || hd_wr_count[i] != 1) begin
          note(errors, 1'b0, $sformatf(
               "%s h%0d: position %0d read %0d, written %0d and %0d times",
               job.name,
               h,
               i,
               apri_rd_count[i],
               apri_wr_count[i],
               hd_wr_count[i]
               ));
        end
      end
    end
    note(errors, traffic_errors == 0, $sformatf("%s h%0d: wrong written values", job.name, h));
    check(errors == 0, $sformatf("%s half %0d memory traffic", job.name, h));
    reset_traffic();

    // the engine's seed-stepping CRC agrees with plain long division
    if (h % 2 == 1 && job.es_en && !job.zero_seeds && job.perm) begin
      bit bits[];
      bits = new[job.k];
      for (int i = 0; i < job.k; i++) begin
        bits[i] = job.hd_cur[i] == 1;
      end
      check((crc_remainder(bits, job.k, job.poly) == '0) == crc_decision(job), $sformatf(
            "%s half %0d: reference CRC forms disagree", job.name, h));
    end

    // stop rules of the job, evaluated independently of the core
    early         = ES && job.es_en && (h % 2 == 1) && crc_decision(job);
    limit         = (h == 2 * job.iter);
    abort_pending = (job.abort_cycle >= 0) && (job.abort_cycle < cyc);
    abort_now     = (job.abort_cycle == cyc);
    stop_base     = early || limit || abort_pending;
    check(dec_active == !stop_base, $sformatf(
          "%s half %0d: decode active %0b at the decision", job.name, h, dec_active));

    for (int i = 0; i < job.k; i++) begin
      job.apri_ref[i] = job.apri_next[i];
      job.hd_done[i]  = job.hd_cur[i];
    end

    if (stop_base || abort_now) begin
      job.stopped       = 1'b1;
      job.exp_halves    = h;
      job.exp_cause     = early ? 1 : (abort_pending || abort_now) ? 2 : 0;
      exp_decode_cycles = cyc - job.pop_cycle;
      check_decode_next = 1'b1;
      if (prev_stop_cycle >= 0) begin
        block_period = cyc - prev_stop_cycle;
      end
      prev_stop_cycle = cyc;
      drain_q.push_back(job);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < P_MAX; t++) begin
        for (int i = 0; i < SISO_FWD_LAT; i++) begin
          out_pipe[t][i] <= '0;
        end
      end
      prev_active <= 1'b0;
    end else begin
      htd_sched_t s;
      s = sched;

      // abort accepted in this cycle
      if (abort && dec_job != null) begin
        check(dec_job.tag == int'(dec_tag), "abort accepted for a job that is not decoding");
        if (dec_job.abort_cycle < 0) begin
          dec_job.abort_cycle = cyc;
        end
      end

      // decode cycles latched in the decision cycle before
      if (check_decode_next) begin
        check(decode_cycles == 32'(exp_decode_cycles), $sformatf(
              "%0d decode cycles, expected %0d", decode_cycles, exp_decode_cycles));
        check_decode_next = 1'b0;
      end

      // stop decision of the half-iteration that ended
      if (decide_at == cyc) begin
        decide(decide_job, decide_half);
      end

      // idle accounting at the SISO inputs
      if (check_idle_next) begin
        check(switch_idle == 32'(exp_switch_idle) && starved_idle == 32'(exp_starved_idle),
              $sformatf(
              "idle counts %0d/%0d, expected %0d/%0d",
              switch_idle,
              starved_idle,
              exp_switch_idle,
              exp_starved_idle
              ));
        check_idle_next = 1'b0;
      end
      if (ready_pop) begin
        await_first = 1'b1;
      end
      if (s.bwd_valid || s.fwd_valid) begin
        if (s.half == 1 && s.period == 0 && s.cycle == 0) begin
          exp_switch_idle  = idle_switch;
          exp_starved_idle = idle_starved;
          if (idle_switch != 0) begin
            starts_with_switch++;
          end
          if (idle_starved != 0) begin
            starts_with_starved++;
          end
          check_idle_next = 1'b1;
          await_first     = 1'b0;
          job_gap_idle    = idle_switch + idle_starved;
        end else if (s.period == 0 && s.cycle == 0) begin
          gap_idle     = idle_switch + idle_starved;
          max_gap_idle = (gap_idle > max_gap_idle) ? gap_idle : max_gap_idle;
        end
        idle_switch  = 0;
        idle_starved = 0;
      end else if (ready_valid || await_first) begin
        idle_switch++;
      end else begin
        idle_starved++;
      end

      // start of a half-iteration
      if (s.active && !prev_active) begin
        check(s.prologue, "half-iteration starts without a prologue");
        if (s.half == 1) begin
          check(popped_q.size() > 0, "half-iteration 1 of a job that was never popped");
          if (popped_q.size() > 0) begin
            cur = popped_q.pop_front();
          end
        end else begin
          check(int'(s.half) == cur_half + 1 && !cur.stopped, $sformatf(
                "%s: half %0d after half %0d", cur.name, s.half, cur_half));
        end
        cur_half        = int'(s.half);
        half_errors     = 0;
        prologue_cycles = 0;
        expect_period   = 0;
        expect_cycle    = 0;
        for (int t = 0; t < P_MAX; t++) begin
          for (int m = 0; m < APRI_DEPTH; m++) begin
            bwd_count[t][m] = 0;
            fwd_count[t][m] = 0;
          end
        end
        for (int i = 0; i < cur.k; i++) begin
          cur.hd_cur[i] = -1;
        end
      end
      prev_active <= s.active;

      // schedule shape
      if (s.active && cur != null) begin
        if (sched_errors_for(cur, s) != 0) begin
          note(half_errors, 1'b0, $sformatf("%s h%0d: schedule fields", cur.name, cur_half));
        end
        note(half_errors, int'(s.half) == cur_half, "half number changed inside a half-iteration");
        if (s.prologue) begin
          prologue_cycles++;
          note(half_errors, !s.bwd_valid && !s.fwd_valid, "slot in the prologue");
        end else begin
          bit exp_bwd;
          bit exp_fwd;
          if (prologue_cycles != PROLOGUE) begin
            note(half_errors, 1'b0, $sformatf("prologue of %0d cycles", prologue_cycles));
          end
          if (int'(s.period) != expect_period || int'(s.cycle) != expect_cycle) begin
            note(half_errors, 1'b0, $sformatf(
                 "%s h%0d: period %0d cycle %0d, expected %0d %0d",
                 cur.name,
                 cur_half,
                 s.period,
                 s.cycle,
                 expect_period,
                 expect_cycle
                 ));
          end
          exp_bwd = (expect_period < cur.nwin - 1)
                 || (expect_period == cur.nwin - 1 && expect_cycle >= WIN_PAIRS - cur.last_pairs);
          exp_fwd = (expect_period >= 1 && expect_period < cur.nwin)
                 || (expect_period == cur.nwin && expect_cycle < cur.last_pairs);
          if (s.bwd_valid != exp_bwd || s.fwd_valid != exp_fwd) begin
            note(
                half_errors, 1'b0, $sformatf(
                "%s h%0d: slot flags at period %0d cycle %0d", cur.name, cur_half, s.period, s.cycle
                ));
          end
          note(half_errors, tail == cur.tail[(cur_half%2==1)?0 : 1], "tail vector");
          expect_cycle++;
          if (expect_cycle == ((expect_period == cur.nwin) ? cur.last_pairs : WIN_PAIRS)) begin
            expect_cycle = 0;
            expect_period++;
          end
        end
      end

      // backward slots: inputs against the job's data and the previous pass
      if (s.bwd_valid && cur != null) begin
        int m;
        m = WIN_PAIRS * int'(s.period) + (WIN_PAIRS - 1 - int'(s.cycle));
        for (int t = 0; t < cur.p; t++) begin
          bwd_count[t][m]++;
          for (int q = 0; q < 2; q++) begin
            int x;
            int exp_sys;
            int exp_par;
            int exp_apri;
            x = t * cur.l + 2 * m + q;
            exp_sys = (s.pass == PASS_NAT) ? cur.sys[x] : 0;
            exp_par = (s.pass == PASS_NAT) ? cur.par1[x] : cur.par2[x];
            exp_apri = (cur_half == 1) ? 0 : cur.apri_ref[(s.pass==PASS_NAT)?x : cur.pi[x]];
            seen_sys[t][m][q] = int'($signed(siso_in[t].sys[q]));
            seen_par[t][m][q] = int'($signed(siso_in[t].par[q]));
            seen_apri[t][m][q] = int'($signed(siso_in[t].apri[q]));
            if (seen_sys[t][m][q] != exp_sys || seen_par[t][m][q] != exp_par) begin
              note(half_errors, 1'b0, $sformatf(
                   "%s h%0d SISO %0d index %0d: LLRs %0d %0d, expected %0d %0d",
                   cur.name,
                   cur_half,
                   t,
                   x,
                   seen_sys[t][m][q],
                   seen_par[t][m][q],
                   exp_sys,
                   exp_par
                   ));
            end
            if (cur.perm && seen_apri[t][m][q] != exp_apri) begin
              note(half_errors, 1'b0, $sformatf(
                   "%s h%0d SISO %0d index %0d: a-priori %0d, expected %0d",
                   cur.name,
                   cur_half,
                   t,
                   x,
                   seen_apri[t][m][q],
                   exp_apri
                   ));
            end
          end
        end
      end

      // forward slots: results into the pipeline, expected memory contents
      for (int t = 0; t < P_MAX; t++) begin
        htd_siso_out_t result;
        // inactive SISOs drive noise on their data, which the core must ignore
        result       = htd_siso_out_t'(rng.next());
        result.valid = 1'b0;
        if (cur != null && t < cur.p) begin
          result = '0;
        end
        if (s.fwd_valid && cur != null && t < cur.p) begin
          int m;
          m = WIN_PAIRS * (int'(s.period) - 1) + int'(s.cycle);
          fwd_count[t][m]++;
          if (bwd_count[t][m] != 1) begin
            note(half_errors, 1'b0, "forward slot before its backward slot");
          end
          result.valid = 1'b1;
          for (int q = 0; q < 2; q++) begin
            int x;
            int dest;
            int ext;
            bit hd;
            x = t * cur.l + 2 * m + q;
            dest = (s.pass == PASS_NAT) ? x : cur.pi[x];
            ext = ext_value(cur.salt, cur_half, x, seen_sys[t][m][q], seen_par[t][m][q],
                            seen_apri[t][m][q]);
            if (cur_half % 2 == 1 && cur_half == cur.good_half) begin
              hd = cur.good[dest];
            end else begin
              hd = hd_hash(cur.salt, cur_half, x, ext);
            end
            result.ext[q]       = V_W'(ext);
            result.hd[q]        = hd;
            cur.apri_next[dest] = ext;
            cur.hd_cur[dest]    = int'(hd);
          end
        end
        out_pipe[t][0] <= result;
        for (int i = 1; i < SISO_FWD_LAT; i++) begin
          out_pipe[t][i] <= out_pipe[t][i-1];
        end
      end

      // last slot of the half-iteration
      if (s.fwd_valid && cur != null && int'(s.period) == cur.nwin
          && int'(s.cycle) == cur.last_pairs - 1) begin
        for (int t = 0; t < cur.p; t++) begin
          for (int m = 0; m < cur.l / 2; m++) begin
            if (bwd_count[t][m] != 1 || fwd_count[t][m] != 1) begin
              note(half_errors, 1'b0, $sformatf(
                   "%s h%0d SISO %0d pair %0d: %0d/%0d slots",
                   cur.name,
                   cur_half,
                   t,
                   m,
                   bwd_count[t][m],
                   fwd_count[t][m]
                   ));
            end
          end
        end
        check(half_errors == 0, $sformatf("%s half %0d schedule and SISO inputs", cur.name, cur_half
              ));
        decide_at   = cyc + DECIDE_AFTER_SLOT;
        decide_half = cur_half;
        decide_job  = cur;
        if (cur.abort_mode == ABORT_IN_GAP && cur.abort_half == cur_half) begin
          abort_at     = cyc + cur.abort_offset;
          abort_at_tag = cur.tag;
        end
      end

      // aborts planned relative to the first slot of a half-iteration
      if (s.bwd_valid && s.period == 0 && s.cycle == 0 && cur != null
          && cur.abort_half == cur_half) begin
        if (cur.abort_mode == ABORT_MID_HALF) begin
          abort_at     = cyc + cur.abort_offset;
          abort_at_tag = cur.tag;
        end else if (cur.abort_mode == ABORT_WRONG) begin
          abort_at     = cyc + cur.abort_offset;
          abort_at_tag = (cur.tag + 77) % 256;
        end
      end
    end
  end

  // ===========================================================================
  // Memory traffic monitors
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (llr_rd_en && dec_job != null) begin
        int rel;
        rel = (int'(llr_rd_row) - dec_job.llr_base + LLR_ROWS) % LLR_ROWS;
        llr_reads++;
        if (rel >= dec_job.llr_rows) begin
          bad_rows++;
        end
      end

      if (dec_job != null) begin
        for (int q = 0; q < 2; q++) begin
          for (int b = 0; b < dec_job.p; b++) begin
            if (dut.mem_rd_en[q][b]) begin
              apri_rd_count[b*dec_job.l+2*int'(dut.mem_rd_addr[q])+q]++;
            end
            if (dut.mem_wr_en[q][b]) begin
              int pos;
              pos = b * dec_job.l + 2 * int'(dut.mem_wr_addr[q]) + q;
              apri_wr_count[pos]++;
              if (dec_job.perm && int'($signed(
                      dut.mem_wr_data[q][b]
                  )) != dec_job.apri_next[pos]) begin
                traffic_errors++;
              end
            end
            if (dut.hd_wr_en[q][b]) begin
              int line;
              int pos;
              line = (int'(dut.hd_wr_line[q]) - dec_job.hd_base + HD_LINES) % HD_LINES;
              pos  = b * dec_job.l + WORD_W * line + 2 * int'(dut.hd_wr_bit[q]) + q;
              hd_wr_count[pos]++;
              if (dec_job.perm && (int'(dut.hd_wr_value[q][b]) != dec_job.hd_cur[pos])) begin
                traffic_errors++;
              end
            end
          end
          for (int b = dec_job.p; b < P_MAX; b++) begin
            if (dut.mem_rd_en[q][b] || dut.mem_wr_en[q][b] || dut.hd_wr_en[q][b]) begin
              traffic_errors++;
            end
          end
        end

        // the SISOs of one parity never share a sub-bank
        if (dut.u_net.rd_live_r || dut.u_net.wr_valid_r) begin
          for (int q = 0; q < 2; q++) begin
            for (int a = 0; a < dec_job.p; a++) begin
              for (int b = a + 1; b < dec_job.p; b++) begin
                if (dut.u_net.rd_live_r
                    && dut.u_net.rd_sel_r[q][a] == dut.u_net.rd_sel_r[q][b]) begin
                  collisions++;
                end
                if (dut.u_net.wr_valid_r
                    && dut.u_net.wr_sel_r[q][a] == dut.u_net.wr_sel_r[q][b]) begin
                  collisions++;
                end
              end
            end
          end
        end
        if (dut.u_apri.rd_dropped[0] != '0 || dut.u_apri.rd_dropped[1] != '0) begin
          dropped_reads++;
          if (dec_job.perm) begin
            traffic_errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Packer model: drain records and the hard-decision buffer
  // ===========================================================================

  localparam int PACK_IDLE = 0;
  localparam int PACK_READ = 1;
  localparam int PACK_FINISH = 2;
  localparam int PACK_FREE = 3;

  int    pack_state;
  tb_job pack_job;
  int    pack_bank;
  int    pack_line;
  int    pack_errors;
  int    pack_wait;
  bit    track_valid        [2];
  int    track_bank         [2];
  int    track_line         [2];
  int    free_delay;
  int    pending_free_lines;
  bit    pack_hold;
  int    pack_max_gap;

  always @(posedge clk) begin
    hd_rd_en      <= 1'b0;
    drain_ready   <= 1'b0;
    hd_free       <= 1'b0;
    hd_free_lines <= '0;
    if (rst_n) begin
      // a line read two cycles ago is on the read port now
      if (track_valid[1] && pack_job.perm) begin
        for (int i = 0; i < WORD_W; i++) begin
          int offset;
          offset = WORD_W * track_line[1] + i;
          if (offset < pack_job.l
              && hd_rd_data[i]
                 != (pack_job.hd_done[track_bank[1] * pack_job.l + offset] == 1)) begin
            note(pack_errors, 1'b0, $sformatf(
                 "%s: decision bank %0d offset %0d", pack_job.name, track_bank[1], offset));
          end
        end
      end
      track_valid[1] = track_valid[0];
      track_bank[1]  = track_bank[0];
      track_line[1]  = track_line[0];
      track_valid[0] = 1'b0;

      case (pack_state)
        PACK_IDLE: begin
          if (drain_valid && !pack_hold) begin
            check(drain_q.size() > 0, "drain record without a stopped job");
            if (drain_q.size() > 0) begin
              pack_job    = drain_q.pop_front();
              pack_errors = 0;
              note(pack_errors, int'(drain.job.tag) == pack_job.tag, "record tag");
              note(pack_errors, int'(drain.job.desc.k) == pack_job.k, "record K");
              note(pack_errors, int'(drain.job.nwin) == pack_job.nwin, "record window count");
              note(pack_errors, int'(drain.halves) == pack_job.exp_halves, $sformatf(
                   "%s: %0d halves, expected %0d", pack_job.name, drain.halves, pack_job.exp_halves
                   ));
              note(pack_errors, int'(drain.cause) == pack_job.exp_cause, $sformatf(
                   "%s: cause %0d, expected %0d", pack_job.name, drain.cause, pack_job.exp_cause));
              note(pack_errors, int'(drain.hd_base) == pack_job.hd_base,
                   "record hard-decision base");
              note(pack_errors, drain.framing_err == pack_job.framing, "record framing flag");
              pack_bank  = 0;
              pack_line  = 0;
              pack_wait  = 0;
              pack_state = PACK_READ;
            end
          end
        end
        PACK_READ: begin
          if (pack_wait > 0) begin
            pack_wait--;
          end else begin
            hd_rd_en   <= 1'b1;
            hd_rd_bank <= BANK_W'(pack_bank);
            hd_rd_line <= HD_LINE_W'((pack_job.hd_base + pack_line) % HD_LINES);
            track_valid[0] = 1'b1;
            track_bank[0]  = pack_bank;
            track_line[0]  = pack_line;
            pack_wait      = (rng.range(0, 3) == 0) ? rng.range(1, 3) : 0;
            pack_line++;
            if (pack_line == pack_job.nwin) begin
              pack_line = 0;
              pack_bank++;
            end
            if (pack_bank == pack_job.p) begin
              pack_wait  = rng.range(0, pack_max_gap);
              pack_state = PACK_FINISH;
            end
          end
        end
        PACK_FINISH: begin
          if (pack_wait > 0) begin
            pack_wait--;
          end else if (!track_valid[0] && !track_valid[1]) begin
            check(pack_errors == 0, $sformatf("%s drain record and decisions", pack_job.name));
            if (verbose) begin
              $display("  %-22s K %4d P %2d f1 %4d f2 %4d: %2d halves, cause %0d", pack_job.name,
                       pack_job.k, pack_job.p, pack_job.f1, pack_job.f2, drain.halves, drain.cause);
            end
            drain_ready <= 1'b1;
            drain_slots--;
            free_delay         = rng.range(0, 2);
            pending_free_lines = pack_job.nwin;
            jobs_done++;
            pack_state = PACK_FREE;
          end
        end
        PACK_FREE: begin
          if (free_delay > 0) begin
            free_delay--;
          end else begin
            hd_free       <= 1'b1;
            hd_free_lines <= (HD_LINE_W + 1)'(pending_free_lines);
            hd_free_count += pending_free_lines;
            pack_state = PACK_IDLE;
          end
        end
        default: pack_state = PACK_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  int scenario_jobs;
  int skipped_jobs;

  task automatic flush_tb();
    pending_q.delete();
    loaded_q.delete();
    popped_q.delete();
    drain_q.delete();
    llr_owner_q.delete();
    llr_head          = 0;
    llr_free_count    = LLR_ROWS;
    hd_head           = 0;
    hd_free_count     = HD_LINES;
    drain_slots       = 0;
    pack_state        = PACK_IDLE;
    track_valid[0]    = 1'b0;
    track_valid[1]    = 1'b0;
    decide_at         = -1;
    abort_at          = -1;
    cur               = null;
    dec_job           = null;
    feed_wait         = 0;
    idle_switch       = 0;
    idle_starved      = 0;
    await_first       = 1'b0;
    check_idle_next   = 1'b0;
    check_decode_next = 1'b0;
    prev_stop_cycle   = -1;
    reset_traffic();
  endtask

  // a reduced build (smaller P_MAX) skips the sizes it cannot segment
  task automatic add_job(input tb_job job);
    if (job.p == 0 || job.l > L_MAX) begin
      skipped_jobs++;
      return;
    end
    check(job.perm != job.non_perm_case, $sformatf(
          "%s: f1 = %0d, f2 = %0d permutation %0b", job.name, job.f1, job.f2, job.perm));
    job.fill(rng);
    pending_q.push_back(job);
    scenario_jobs++;
  endtask

  task automatic run_until_done(input string scenario);
    int start_cycle;
    int target;
    target      = jobs_done + scenario_jobs;
    start_cycle = cyc;
    while (jobs_done < target && cyc - start_cycle < TIMEOUT_CYCLES) begin
      @(posedge clk);
    end
    check(jobs_done == target, $sformatf(
          "%s: %0d of %0d jobs finished before the time-out",
          scenario,
          jobs_done - (target - scenario_jobs),
          scenario_jobs
          ));
    repeat (4) @(posedge clk);
    $display("%-22s %4d jobs done by cycle %0d", scenario, scenario_jobs, cyc);
    scenario_jobs = 0;
  endtask

  function automatic tb_job fixed_job(input string name, input int k);
    int    f1;
    int    f2;
    tb_job job;
    random_qpp(rng, k, f1, f2);
    job = new(name, k, f1, f2);
    return job;
  endfunction

  // standard interleaver entries for the sizes at the ends of the table
  function automatic tb_job table_job(input string name, input int k);
    tb_job job;
    if (k == 40) begin
      job = new(name, 40, 3, 10);
    end else begin
      job = new(name, 6144, 263, 480);
    end
    return job;
  endfunction

  // ---------------------------------------------------------------------------

  task automatic scenario_fixed_sizes();
    int    sizes[12] = '{40, 64, 104, 128, 200, 256, 528, 1008, 512, 1056, 2048, 6144};
    tb_job job;
    rng      = new(SEED_FIXED_SIZES);
    job      = table_job("k40_table", 40);
    job.iter = 3;
    add_job(job);
    foreach (sizes[i]) begin
      job         = fixed_job($sformatf("k%0d_p%0d", sizes[i], siso_count(sizes[i])), sizes[i]);
      job.iter    = 1 + i % 3;
      job.scale   = 1 + i;
      job.framing = (i % 4) == 1;
      add_job(job);
    end
    run_until_done("fixed sizes");
  endtask

  task automatic scenario_random_jobs();
    tb_job job;
    rng = new(SEED_RANDOM_JOBS);
    for (int n = 0; n < RANDOM_JOBS; n++) begin
      int k;
      do begin
        k = 8 * rng.range(5, K_MAX / 8);
      end while (siso_count(
          k
      ) == 0 || k / siso_count(
          k
      ) > L_MAX);
      job            = fixed_job($sformatf("random%0d_k%0d", n, k), k);
      job.iter       = rng.range(1, 4);
      job.scale      = rng.range(1, 16);
      job.framing    = rng.range(0, 1) == 1;
      job.es_en      = rng.range(0, 2) == 0;
      job.poly       = CRC_W'(rng.range(0, 1) == 1 ? CRC24A : CRC24B);
      job.good_half  = job.es_en ? 2 * rng.range(0, 3) + 1 : 0;
      job.feed_delay = rng.range(0, 3) == 0 ? rng.range(0, 400) : 0;
      add_job(job);
    end
    pack_max_gap = 30;
    run_until_done("random jobs");
    pack_max_gap = 4;
  endtask

  task automatic scenario_crc();
    tb_job job;
    rng            = new(SEED_CRC_CASES);

    // zero seeds pass at once: stop after the first half-iteration
    job            = fixed_job("crc_zero_seeds", 256);
    job.es_en      = 1'b1;
    job.zero_seeds = 1'b1;
    job.iter       = 4;
    add_job(job);

    // the good word in half-iteration 3
    job           = fixed_job("crc_good_h3", 1056);
    job.es_en     = 1'b1;
    job.good_half = 3;
    job.iter      = 4;
    add_job(job);

    // good word in half 5, but the limit comes first
    job           = fixed_job("crc_after_limit", 512);
    job.es_en     = 1'b1;
    job.good_half = 5;
    job.iter      = 2;
    job.poly      = CRC_W'(CRC24B);
    add_job(job);

    // a good word without the enable changes nothing
    job           = fixed_job("crc_disabled", 200);
    job.good_half = 1;
    job.iter      = 2;
    add_job(job);

    // good word in half 1 on one SISO
    job           = table_job("crc_k40_h1", 40);
    job.es_en     = 1'b1;
    job.good_half = 1;
    job.iter      = 8;
    add_job(job);

    // early stop on the full size
    job           = table_job("crc_k6144_h5", 6144);
    job.es_en     = 1'b1;
    job.good_half = 5;
    job.iter      = 6;
    add_job(job);

    run_until_done("crc stop");
  endtask

  task automatic scenario_abort();
    tb_job job;
    rng              = new(SEED_ABORT_CASES);

    // during half 1: it still completes
    job              = fixed_job("abort_in_h1", 528);
    job.iter         = 4;
    job.abort_mode   = ABORT_MID_HALF;
    job.abort_half   = 1;
    job.abort_offset = 5;
    add_job(job);

    // in the gap after half 3, before its decision
    job              = fixed_job("abort_gap_h3", 200);
    job.iter         = 4;
    job.abort_mode   = ABORT_IN_GAP;
    job.abort_half   = 3;
    job.abort_offset = 6;
    add_job(job);

    // in the decision cycle of a half that would continue
    job              = fixed_job("abort_at_decision", 1056);
    job.iter         = 4;
    job.abort_mode   = ABORT_IN_GAP;
    job.abort_half   = 2;
    job.abort_offset = DECIDE_AFTER_SLOT;
    add_job(job);

    // in the decision cycle of the last half: missed
    job              = fixed_job("abort_at_last", 256);
    job.iter         = 1;
    job.abort_mode   = ABORT_IN_GAP;
    job.abort_half   = 2;
    job.abort_offset = DECIDE_AFTER_SLOT;
    add_job(job);

    // in the cycle after the last decision: missed
    job              = fixed_job("abort_after_last", 104);
    job.iter         = 1;
    job.abort_mode   = ABORT_IN_GAP;
    job.abort_half   = 2;
    job.abort_offset = DECIDE_AFTER_SLOT + 1;
    add_job(job);

    // another tag
    job              = fixed_job("abort_other_tag", 128);
    job.iter         = 2;
    job.abort_mode   = ABORT_WRONG;
    job.abort_half   = 2;
    job.abort_offset = 3;
    add_job(job);

    // abort and early stop after the same half: early stop wins
    job              = fixed_job("abort_and_crc", 512);
    job.iter         = 4;
    job.es_en        = 1'b1;
    job.good_half    = 3;
    job.abort_mode   = ABORT_MID_HALF;
    job.abort_half   = 3;
    job.abort_offset = 10;
    add_job(job);

    // abort of the limit half
    job              = fixed_job("abort_last_half", 64);
    job.iter         = 2;
    job.abort_mode   = ABORT_MID_HALF;
    job.abort_half   = 4;
    job.abort_offset = 2;
    add_job(job);

    run_until_done("abort");
  endtask

  task automatic scenario_non_permutation();
    int    non_perm_sizes[6] = '{40, 104, 136, 264, 1000, 6144};
    tb_job job;
    rng               = new(SEED_CRC_CASES + 1);
    job               = new("non_permutation_k40", 40, 3, 2);
    job.non_perm_case = 1'b1;
    job.iter          = 3;
    add_job(job);
    job               = new("non_permutation_k1056", 1056, 7, 2);
    job.non_perm_case = 1'b1;
    job.iter          = 2;
    add_job(job);
    // more pairs of odd f1 and even f2 that are no permutation, on one to
    // sixteen SISOs
    foreach (non_perm_sizes[i]) begin
      int found;
      found = 0;
      for (int f2 = 2; f2 < non_perm_sizes[i] && found < 3; f2 += 2) begin
        int f1;
        f1 = 2 * rng.range(0, non_perm_sizes[i] / 2 - 1) + 1;
        if (!is_permutation(non_perm_sizes[i], f1, f2)) begin
          job = new(
              $sformatf(
                  "non_permutation_k%0d_%0d", non_perm_sizes[i], found
              ),
              non_perm_sizes[i],
              f1,
              f2
          );
          job.non_perm_case = 1'b1;
          job.iter = 2;
          add_job(job);
          found++;
        end
      end
    end
    job      = fixed_job("after_non_permutation", 1056);
    job.iter = 2;
    add_job(job);
    run_until_done("non-permutation");
  endtask

  task automatic scenario_backpressure();
    tb_job job;
    rng       = new(SEED_BACKPRESSURE);

    // the packer holds: drain slots fill up with short jobs
    pack_hold = 1'b1;
    for (int n = 0; n < 6; n++) begin
      job      = fixed_job($sformatf("held%0d", n), 40 + 8 * n);
      job.iter = 1;
      add_job(job);
    end
    repeat (3000) @(posedge clk);
    check(drain_slots == DRAIN_DEPTH, $sformatf("%0d drain slots used while held", drain_slots));
    pack_hold = 1'b0;
    run_until_done("drain held");

    // large jobs exhaust the hard-decision lines
    pack_hold = 1'b1;
    for (int n = 0; n < 4; n++) begin
      job      = fixed_job($sformatf("lines%0d", n), (n % 2 == 0) ? K_MAX : 2 * K_MAX / 3);
      job.iter = 1;
      add_job(job);
    end
    repeat (6000) @(posedge clk);
    check(hd_free_count < NWIN_MAX, $sformatf(
          "%0d hard-decision lines free while held", hd_free_count));
    pack_hold = 1'b0;
    run_until_done("lines held");
  endtask

  task automatic scenario_full_size();
    tb_job job;
    if (K_MAX != 6144) begin
      return;
    end
    rng = new(SEED_FULL_SIZE);
    for (int n = 0; n < 3; n++) begin
      job      = table_job($sformatf("k6144_i6_%0d", n), 6144);
      job.iter = 6;
      add_job(job);
    end
    feed_hold = 1'b1;
    repeat (20) @(posedge clk);
    feed_hold    = 1'b0;
    max_gap_idle = 0;
    run_until_done("k6144 back to back");
    $display("  %0d cycles per block (%0d Mb/s at 80 MHz), half-iteration gap %0d idle cycles,",
             block_period, 6144 * 80 / block_period, max_gap_idle);
    $display("  job switch %0d idle cycles", job_gap_idle);
    check(block_period <= 3276, $sformatf("%0d cycles per K = 6144 block", block_period));
    check(job_gap_idle <= 40, $sformatf("job switch of %0d idle cycles", job_gap_idle));
  endtask

  task automatic scenario_reset();
    tb_job job;
    tb_job first_job;
    int    first_cycle;
    rng      = new(SEED_RESET);
    job      = fixed_job("cut_by_reset", 1056);
    job.iter = 4;
    add_job(job);
    while ((cur == null || cur.name != "cut_by_reset" || cur_half < 2)
           && cyc < WATCHDOG_CYCLES) begin
      @(posedge clk);
    end
    repeat (37) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    check(!drain_valid && !llr_rd_en && !dec_active && !sched.active && !llr_free,
          "core outputs idle in reset");
    @(posedge clk);
    flush_tb();
    scenario_jobs  = 0;

    // a loaded job waits in the first cycle after reset
    first_job      = fixed_job("after_reset", 528);
    first_job.iter = 2;
    add_job(first_job);
    job      = fixed_job("after_reset_2", 40);
    job.iter = 1;
    add_job(job);
    @(posedge clk);
    rst_n <= 1'b1;
    first_cycle = cyc + 1;
    @(posedge clk);
    run_until_done("reset mid-job");
    check(first_job.pop_cycle == first_cycle, $sformatf(
          "job popped in cycle %0d, reset ended before cycle %0d", first_job.pop_cycle, first_cycle
          ));
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    verbose             = $test$plusargs("verbose");
    tally               = new;
    cyc                 = 0;
    jobs_done           = 0;
    next_tag            = 250;
    scenario_jobs       = 0;
    pack_hold           = 1'b0;
    feed_hold           = 1'b0;
    pack_max_gap        = 4;
    collisions          = 0;
    dropped_reads       = 0;
    skipped_jobs        = 0;
    starts_with_switch  = 0;
    starts_with_starved = 0;
    rst_n               = 1'b0;
    ready_valid         = 1'b0;
    ready_ctx           = '0;
    abort_req           = 1'b0;
    hd_rd_en            = 1'b0;
    drain_ready         = 1'b0;
    hd_free             = 1'b0;
    flush_tb();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    scenario_fixed_sizes();
    scenario_crc();
    scenario_abort();
    scenario_non_permutation();
    scenario_random_jobs();
    scenario_backpressure();
    scenario_full_size();
    scenario_reset();

    check(collisions == 0, $sformatf("%0d sub-bank collisions", collisions));
    check(starts_with_switch > 0 && starts_with_starved > 0, $sformatf(
          "job starts with switch cycles %0d, with starved cycles %0d",
          starts_with_switch,
          starts_with_starved
          ));
    if (skipped_jobs != 0) begin
      $display("%0d jobs skipped: their size needs more SISOs than P_MAX = %0d", skipped_jobs,
               P_MAX);
    end
    $display("reads dropped for non-permutation coefficients: %0d cycles", dropped_reads);
    check(dropped_reads > 0, "the same-word read guard was never exercised");
    $display("%0d passed, %0d failed", tally.passed, tally.failed);
    if (tally.failed != 0) begin
      $fatal(1, "tb_dec_core: %0d checks failed", tally.failed);
    end
    $finish;
  end

endmodule
