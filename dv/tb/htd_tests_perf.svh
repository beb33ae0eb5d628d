// -----------------------------------------------------------------------------
// htd_tests_perf.svh : throughput, block switch and output rate
// -----------------------------------------------------------------------------

class htd_test_perf extends htd_test;

  localparam int CYCLES_TARGET = 3276;
  localparam real RATE_TARGET = 150.0;
  localparam real WORDS_TARGET = 1.0;
  localparam int SWITCH_TARGET = 40;
  localparam int CLOCK_MHZ = 80;
  localparam int WINDOW_LENGTH = 32;
  localparam int BLOCK_GAP = 2;

  int unsigned missed_targets = 0;

  function new(htd_env environment);
    super.new(environment);
  endfunction

  function void figure(string what, real value, string unit, bit met, string target);
    $display("PERF %-62s %10.2f %-6s target %s", what, value, unit, target);
    if (!met) missed_targets++;
    check(met, $sformatf("%s of %.2f %s misses its target of %s", what, value, unit, target));
  endfunction

  function htd_job big_block();
    return env.fixed_job(6144, 6, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
  endfunction

  // a CRC stop after the first half-iteration
  function htd_job crc_stop_block(int k);
    return env.fixed_job(k, 6, 11, 1'b1, POLY_CRC24A, CHAN_NOISELESS);
  endfunction

  // runs a sequence from reset with continuous input and no backpressure and
  // reads the idle counters of the latest block start, the last block's
  task run_sequence(htd_job jobs[$], output bit [31:0] switch_idle, output bit [31:0] starved_idle);
    bit err;
    env.reset_dut(4);
    set_traffic(0, 1000);
    foreach (jobs[i]) env.submit_job(jobs[i]);
    env.wait_idle();
    env.read_reg(REG_SWITCH_IDLE, switch_idle, err);
    check(!err, "read of SWITCH_IDLE took an error");
    env.read_reg(REG_STARVED_IDLE, starved_idle, err);
    check(!err, "read of STARVED_IDLE took an error");
  endtask

  task sequence_figures(string name, int sizes[$], bit crc_stop[$]);
    htd_job        jobs         [$];
    bit     [31:0] switch_idle;
    bit     [31:0] starved_idle;
    for (int last = 0; last < sizes.size(); last++) begin
      jobs.delete();
      for (int i = 0; i <= last; i++) begin
        if (crc_stop[i]) jobs.push_back(crc_stop_block(sizes[i]));
        else jobs.push_back(env.fixed_job(sizes[i], 6, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100));
      end
      run_sequence(jobs, switch_idle, starved_idle);
      figure($sformatf("%s: SWITCH_IDLE at start of block %0d (K=%0d)", name, last, sizes[last]),
             real'(switch_idle), "cycles", switch_idle <= SWITCH_TARGET, $sformatf(
             "<= %0d", SWITCH_TARGET));
      $display("PERF %-62s %10d cycles (reported, no target)",
               $sformatf("%s: STARVED_IDLE at start of block %0d", name, last), starved_idle);
    end
  endtask

  // cycles from first data word to status word of a lone block, against
  // N + 1 (L a multiple of 32) or N + 2 with N the windows of the block
  task output_span_figures(int sizes[$]);
    htd_job job;
    longint span;
    int     sisos;
    int     length;
    int     windows;
    int     limit;
    int     words;
    string  what;
    foreach (sizes[i]) begin
      env.reset_dut(4);
      set_traffic(0, 1000);
      job = env.fixed_job(sizes[i], 1, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
      env.submit_job(job);
      env.wait_idle();
      sisos = siso_count(sizes[i]);
      length = sizes[i] / sisos;
      windows = sisos * ceil_div(length, WINDOW_LENGTH);
      limit = windows + ((length % WINDOW_LENGTH == 0) ? 1 : 2);
      span = job.status_cycle - job.first_word_cycle + 1;
      words = block_words(sizes[i]) + 1;
      what = $sformatf("K=%0d (P=%0d, L=%0d): output cycles for %0d words", sizes[i], sisos, length,
                       words);
      if (length % WINDOW_LENGTH == 0)
        figure(what, real'(span), "cycles", span == longint'(limit), $sformatf("= %0d", limit));
      else figure(what, real'(span), "cycles", span <= longint'(limit), $sformatf("<= %0d", limit));
    end
  endtask

  // idle cycles between blocks whose decisions wait for the output, with
  // i_hd_tready held low for far longer than the blocks take to decode
  task output_gap_figures(int sizes[$], int hold);
    htd_job jobs [$];
    longint gap;
    string  what;
    env.reset_dut(4);
    set_traffic(0, 0);
    foreach (sizes[i])
      jobs.push_back(env.fixed_job(sizes[i], 1, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100));
    foreach (jobs[i]) env.submit_job(jobs[i]);
    env.sys.wait_cycles(hold);
    env.hd_monitor.ready_permille = 1000;
    env.wait_idle();
    for (int i = 1; i < jobs.size(); i++) begin
      gap  = jobs[i].first_word_cycle - jobs[i-1].status_cycle - 1;
      what = $sformatf("idle cycles after the status word of K=%0d", sizes[i-1]);
      figure(what, real'(gap), "cycles", gap == longint'(BLOCK_GAP), $sformatf("= %0d", BLOCK_GAP));
    end
  endtask

  task body();
    htd_job        jobs          [$];
    bit     [31:0] decode_cycles;
    bit     [31:0] switch_idle;
    bit            err;
    longint        period;
    longint        worst;
    real           throughput;
    real           rate;
    real           worst_rate;

    // ---------------------------------------------------------------------------
    // Back-to-back K = 6144, six iterations, no early stop
    // ---------------------------------------------------------------------------

    env.reset_dut(4);
    set_traffic(0, 1000);
    for (int i = 0; i < 5; i++) jobs.push_back(big_block());
    foreach (jobs[i]) env.submit_job(jobs[i]);
    for (int i = 0; i < jobs.size(); i++) begin
      env.wait_job(jobs[i]);
      env.read_reg(REG_DECODE_CYCLES, decode_cycles, err);
      env.read_reg(REG_SWITCH_IDLE, switch_idle, err);
      $display("PERF block %0d: status at cycle %0d, DECODE_CYCLES %0d, SWITCH_IDLE %0d", i,
               jobs[i].status_cycle, decode_cycles, switch_idle);
    end
    env.wait_idle();

    worst = 0;
    for (int i = 2; i < jobs.size(); i++) begin
      period = jobs[i].status_cycle - jobs[i-1].status_cycle;
      $display("PERF block period %0d to %0d: %0d cycles", i - 1, i, period);
      if (period > worst) worst = period;
    end
    check(worst > 0, "no block period was measured");
    figure("K=6144 six iterations: cycles per block (steady state)", real'(worst), "cycles",
           worst <= longint'(CYCLES_TARGET), $sformatf("<= %0d", CYCLES_TARGET));
    throughput = 6144.0 * CLOCK_MHZ / real'(worst);
    figure("K=6144 six iterations: throughput at 80 MHz", throughput, "Mb/s",
           throughput >= RATE_TARGET, $sformatf(">= %.2f", RATE_TARGET));

    // one word per cycle with tready held high
    worst_rate = 0.0;
    foreach (jobs[i]) begin
      rate = real'(block_words(6144) + 1) /
          real'(jobs[i].status_cycle - jobs[i].first_word_cycle + 1);
      if (i == 0 || rate < worst_rate) worst_rate = rate;
    end
    figure("output words per cycle without backpressure", worst_rate, "w/cyc",
           worst_rate >= WORDS_TARGET, $sformatf(">= %.2f", WORDS_TARGET));

    // ---------------------------------------------------------------------------
    // Block-switch sequences
    // ---------------------------------------------------------------------------

    sequence_figures("6144,1024,6144", '{6144, 1024, 6144}, '{1'b0, 1'b0, 1'b0});
    sequence_figures("6144,40(CRC stop),48", '{6144, 40, 48}, '{1'b0, 1'b1, 1'b0});
    sequence_figures("6144,40(CRC stop),6144", '{6144, 40, 6144}, '{1'b0, 1'b1, 1'b0});

    // ---------------------------------------------------------------------------
    // Output cycles per block and between blocks
    // ---------------------------------------------------------------------------

    output_span_figures('{40, 64, 104, 200, 512, 1008, 1056, 1528, 2048, 4160, 6112});
    output_gap_figures('{1008, 40, 1008, 136}, 6000);

    $display("PERF %0d target(s) missed", missed_targets);
  endtask
endclass
