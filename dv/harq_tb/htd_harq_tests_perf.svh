// -----------------------------------------------------------------------------
// htd_harq_tests_perf.svh : performance figures, every pass and full store
// -----------------------------------------------------------------------------

// =============================================================================
// Performance
// =============================================================================

class htd_harq_test_perf extends htd_harq_test;

  localparam int SUSTAINED_K = 6144;
  localparam int SUSTAINED_E = 6912;
  localparam int SUSTAINED_NCB = 18528;
  localparam int SUSTAINED_JOBS = 10;
  localparam int SUSTAINED_FROM = 4;
  localparam real SUSTAINED_LIMIT = 2796.0;
  localparam real LATENCY_LIMIT = 40.0;

  int rm_positions[SOFT_MAX];

  function new(htd_harq_env environment);
    super.new(environment);
  endfunction

  // The crossings counted by the testbench walk must agree with the columns
  // of the positions the rate matcher sends.
  function void check_walk(htd_harq_job job, const ref int allowed[$]);
    int count;
    int column;
    int previous;
    int matched  [$];
    count = harq_rm_dpi_positions(job.k, job.f, job.ncb, job.rv, job.e, rm_positions);
    for (int m = 0; m < count; m++) begin
      column = column_of(job.k, position_of(job.k, rm_positions[m] / 8192, rm_positions[m] % 8192));
      if (m % 8 == 0) matched.push_back(1);
      else if (column != previous) matched[matched.size()-1]++;
      previous = column;
    end
    check(count == job.e && matched == allowed, $sformatf(
          "K=%0d E=%0d: column crossings of the walk and the rate matcher differ", job.k, job.e));
  endfunction

  // o_soft_tready stays low until the last cycle of a beat that crosses
  // column ends, so a beat follows the one before by at most its own cycles.
  function void check_beat_spacing(htd_harq_job job);
    int     allowed[$];
    int     late;
    longint gap;
    input_beat_cycles(job.k, job.f, job.ncb, job.k0_col, job.e, allowed);
    check_walk(job, allowed);
    late = 0;
    for (int b = 1; b < job.in_cycles.size() && b < allowed.size(); b++) begin
      gap = job.in_cycles[b] - job.in_cycles[b-1];
      if (gap > longint'(allowed[b])) begin
        if (late < 4)
          info($sformatf(
               "K=%0d E=%0d: input beat %0d taken %0d cycles after beat %0d, %0d allowed",
               job.k,
               job.e,
               b,
               gap,
               b - 1,
               allowed[b]
               ));
        late++;
      end
    end
    check(late == 0, $sformatf(
          "K=%0d E=%0d: %0d input beats later than their column crossings allow", job.k, job.e, late
          ));
  endfunction

  // one job alone on free streams
  task single(htd_harq_job job, output real output_ratio, output longint latency);
    longint input_bound;
    env.submit_job(job);
    env.wait_idle();
    input_bound = input_cycle_bound(job.k, job.f, job.ncb, job.k0_col, job.e);
    measure($sformatf("input_cycles_per_beat_k%0d_e%0d", job.k, job.e),
            real'(job.last_in_cycle - job.first_in_cycle + 1) / real'(ceil_div(job.e, 8)),
            real'(input_bound) / real'(ceil_div(job.e, 8)), "cycles");
    output_ratio = real'(job.last_out_cycle - job.first_out_cycle + 1) / real'(block_beats(job.k));
    latency      = job.present_cycle - job.last_in_cycle;
    check_beat_spacing(job);
    info($sformatf(
         "K=%0d E=%0d: input %0d cycles (bound %0d), output %0d cycles, latency %0d",
         job.k,
         job.e,
         job.last_in_cycle - job.first_in_cycle + 1,
         input_bound,
         job.last_out_cycle - job.first_out_cycle + 1,
         latency
         ));
  endtask

  task body();
    htd_harq_job singles       [$];
    htd_harq_job jobs          [$];
    real         output_worst;
    longint      latency_worst;
    real         output_ratio;
    longint      latency;
    real         per_block;
    set_traffic(0, 1000);
    env.status_reader.poll_max = 8;

    // input, output and latency, one job at a time
    singles.push_back(rv_job(6144, 0, SUSTAINED_E, SUSTAINED_NCB, 0, MODE_NEW, 1'b1, 0, 0));
    singles.push_back(rv_job(6144, 0, 20000, k_pi_of(6144) + 1000, 1, MODE_NEW, 1'b0, 0, 0));
    singles.push_back(rv_job(40, 0, 800, k_w_of(40), 2, MODE_NEW, 1'b1, 0, 2000));
    singles.push_back(rv_job(1024, 8, 2000, k_w_of(1024), 3, MODE_COMBINE, 1'b1, 0, 2000));
    output_worst  = 0.0;
    latency_worst = 0;
    foreach (singles[i]) begin
      single(singles[i], output_ratio, latency);
      if (output_ratio > output_worst) output_worst = output_ratio;
      if (latency > latency_worst) latency_worst = latency;
    end
    measure("output_cycles_per_beat", output_worst, 1.0, "cycles");
    measure("latency_last_input_to_first_output", real'(latency_worst), LATENCY_LIMIT, "cycles");

    // sustained rate, regions written first by untimed jobs
    for (int i = 0; i < SUSTAINED_JOBS; i++)
      jobs.push_back(rv_job(
                     SUSTAINED_K, 0, 2000, SUSTAINED_NCB, 0, MODE_NEW, 1'b1, 0, 4000 + 1200 * i));
    run_jobs(jobs);
    jobs.delete();
    for (int i = 0; i < SUSTAINED_JOBS; i++)
      jobs.push_back(
          rv_job(
          SUSTAINED_K, 0, SUSTAINED_E, SUSTAINED_NCB, 2, MODE_COMBINE, 1'b1, 0, 4000 + 1200 * i));
    run_jobs(jobs);
    for (int i = 1; i < SUSTAINED_JOBS; i++)
      info($sformatf(
           "sustained block %0d ends %0d cycles after block %0d",
           i,
           jobs[i].last_out_cycle - jobs[i-1].last_out_cycle,
           i - 1
           ));

    // the first blocks fill the pipeline, so every period after them counts
    per_block = 0.0;
    for (int i = SUSTAINED_FROM + 1; i < SUSTAINED_JOBS; i++)
      if (real'(jobs[i].last_out_cycle - jobs[i-1].last_out_cycle) > per_block)
        per_block = real'(jobs[i].last_out_cycle - jobs[i-1].last_out_cycle);
    measure("sustained_cycles_per_block", per_block, SUSTAINED_LIMIT, "cycles");
  endtask
endclass

// =============================================================================
// K = 40 and R mod 16 from 1 to 7 through every pass
// =============================================================================

class htd_harq_test_passes extends htd_harq_test;

  localparam int SIZES[9] = '{40, 528, 560, 600, 632, 664, 696, 728, 6144};

  function new(htd_harq_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_harq_job jobs [$];
    int          base;
    int          ncb;
    int          f;
    set_traffic(100, 800, 2);
    base = 0;
    foreach (SIZES[i]) begin
      info($sformatf(
           "K=%0d, R=%0d (R mod 16 = %0d)", SIZES[i], rows_of(SIZES[i]), rows_of(SIZES[i]) % 16));
      for (int variant = 0; variant < 2; variant++) begin
        ncb = variant == 0 ? k_w_of(SIZES[i]) : k_pi_of(SIZES[i]) + 2 * rows_of(SIZES[i]) * 7 + 3;
        f   = (variant == 1 && SIZES[i] > 40) ? 24 : 0;
        jobs.push_back(rv_job(SIZES[i], f, SIZES[i] + 300, ncb, 0, MODE_NEW, 1'b1, 0, base));
        jobs.push_back(rv_job(SIZES[i], f, 2 * SIZES[i], ncb, 2, MODE_COMBINE, 1'b1, 1, base));
        jobs.push_back(rv_job(SIZES[i], f, SIZES[i] / 2 + 5, ncb, 1, MODE_COMBINE, 1'b1, 0, base));
        jobs.push_back(rv_job(SIZES[i], f, SIZES[i] + 8, ncb, 3, MODE_COMBINE, 1'b0, 2, base));
        base += region_groups(ncb);
      end
    end
    run_jobs(jobs);
  endtask
endclass

// =============================================================================
// Sixteen transport blocks of eleven code blocks at full capacity
// =============================================================================

class htd_harq_test_capacity extends htd_harq_test;

  localparam int BLOCKS = 16;
  localparam int SEGMENTS = 11;
  localparam int NCB = 10381;

  function new(htd_harq_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_harq_job jobs    [$];
    int          groups;
    int          refused;
    groups = region_groups(NCB);
    check(groups == 649, $sformatf("N_cb %0d takes %0d groups", NCB, groups));
    check(BLOCKS * SEGMENTS * groups <= build_store_groups, $sformatf(
          "%0d regions of %0d groups pass the store of %0d groups",
          BLOCKS * SEGMENTS,
          groups,
          build_store_groups
          ));
    set_traffic(0, 1000);

    // every code block written once, regions back to back
    for (int i = 0; i < BLOCKS * SEGMENTS; i++) begin
      htd_harq_job job;
      job = rv_job(6144, 0, 1200, NCB, 0, MODE_NEW, 1'b1, 0, groups * i);
      env.submit_job(job);
      jobs.push_back(job);
    end
    env.wait_idle();
    refused = 0;
    foreach (jobs[i]) if (!jobs[i].accepted) refused++;
    check(refused == 0, $sformatf("%0d of %0d code blocks refused", refused, jobs.size()));

    // the first and the last transport block again, combined from the store
    jobs.delete();
    for (int i = 0; i < SEGMENTS; i++) begin
      jobs.push_back(rv_job(6144, 0, 1500, NCB, 2, MODE_COMBINE, 1'b0, 0, groups * i));
      jobs.push_back(
          rv_job(
          6144, 0, 1500, NCB, 3, MODE_COMBINE, 1'b0, 0, groups * ((BLOCKS - 1) * SEGMENTS + i)));
    end
    run_jobs(jobs);
  endtask
endclass
