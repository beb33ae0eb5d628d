// -----------------------------------------------------------------------------
// htd_tests_random.svh : constrained-random mix
// -----------------------------------------------------------------------------

class htd_test_random extends htd_test;

  int jobs_total       = 60;
  int abort_permille   = 120;
  int invalid_permille = 60;
  int resets           = 1;
  int tag_wrap_posts   = 0;
  int fault_weight     = 8;
  bit background_done;

  function new(htd_env environment);
    super.new(environment);
    void'($value$plusargs("JOBS=%d", jobs_total));
  endfunction

  // background register reads that hold whatever the traffic does
  task watch_registers();
    bit     [31:0] data;
    bit            err;
    longint        cycle;
    while (!background_done) begin
      env.sys.wait_cycles(env.rng.range(50, 400));
      if (env.sys.in_reset()) continue;
      env.apb.access(1'b0, REG_QUEUE, '0, 4'h0, data, err, cycle);
      if (cycle >= 0) check(!err && data <= QUEUE_DEPTH, $sformatf("QUEUE reads %0d", data));
      // the read returns the count before a status word sent in its own cycle
      env.apb.access(1'b0, REG_BLOCK_COUNT, '0, 4'h0, data, err, cycle);
      if (cycle >= 0)
        check(data <= env.scoreboard.outputs && data + 1 >= env.scoreboard.outputs, $sformatf(
              "BLOCK_COUNT reads %0d with %0d status words seen", data, env.scoreboard.outputs));
      env.apb.access(1'b0, REG_ERROR, '0, 4'h0, data, err, cycle);
      if (cycle >= 0)
        check((data[ERR_BITS-1:0] & ~env.scoreboard.error_may) == '0, $sformatf(
              "ERROR reads %08h with no cause for some bit (may %b)", data, env.scoreboard.error_may
              ));
    end
  endtask

  // one invalid post with a random broken field
  task invalid_post();
    htd_job job;
    bit     accepted;
    job    = env.fixed_job(40, 2, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
    job.f1 = 3;
    job.f2 = 10;
    case (env.rng.range(
        0, 6
    ))
      0: job.k = 44;
      1: job.k = 6152;
      2: job.f1 = 40;
      3: job.f2 = 7;
      4: job.iter = 9;
      5: job.scale = 0;
      default: begin
        job.esen = 1'b1;
        job.poly = 24'h864CFA;
        if (!build_early_stop) job.iter = 0;
      end
    endcase
    env.post(job, accepted);
    check(!accepted, $sformatf("invalid descriptor accepted: %s", job.desc_str()));
    job.release_block();
  endtask

  // Aborts the job's tag after a random delay from its post, or from the end
  // of its input and then again every few cycles until the abort lands in
  // decode.
  task spawn_abort(htd_job job, bit in_decode, int delay);
    fork
      begin
        longint cycle;
        int     tries;
        if (in_decode) while (!job.checked && !job.view_done) @(env.sys.vif.cb);
        env.sys.wait_cycles(delay);
        tries = in_decode ? 40 : 1;
        while (tries > 0 && !job.checked && job.accepted && !env.sys.in_reset()) begin
          env.abort_tag(job.tag, cycle);
          env.sys.wait_cycles(env.rng.range(10, 60));
          tries--;
        end
      end
    join_none
  endtask

  // mostly moderate traffic, now and then a starved input or a sink that
  // fills the hard-decision buffer
  function void retraffic();
    if (env.rng.chance(150)) begin
      env.llr.gap_permille = 20;
      env.llr.gap_max      = 300;
    end else begin
      env.llr.gap_permille = env.rng.range(0, 3) * 150;
      env.llr.gap_max      = env.rng.range(1, 12);
    end
    env.hd_monitor.ready_permille = env.rng.chance(200) ? 50 : env.rng.range(3, 10) * 100;
    env.hd_monitor.stall_permille = env.rng.range(0, 4);
    env.hd_monitor.stall_max      = env.rng.chance(200) ? 3000 : 40;
    env.apb.idle_permille         = env.rng.range(0, 500);
  endfunction

  task body();
    htd_job job;
    int     reset_points[$];

    env.template_job.weight_fault = fault_weight;
    for (int r = 0; r < resets; r++) reset_points.push_back(env.rng.range(1, jobs_total - 2));
    background_done = 1'b0;
    fork
      watch_registers();
    join_none

    for (int i = 0; i < jobs_total && !stop_requested; i++) begin
      if (i % 6 == 0) retraffic();
      if (env.rng.chance(invalid_permille)) invalid_post();

      job = env.new_job();
      // the final job closes the stream cleanly
      if (i == jobs_total - 1 && job.fault != FAULT_NONE) begin
        job.fault = FAULT_NONE;
        job.build_stream(env.rng);
      end
      env.submit_job(job);
      if (env.rng.chance(abort_permille)) begin
        int half;
        half = 16 * (ceil_div(job.k / siso_count(job.k), 32) + 1) + 20;
        if (env.rng.chance(600)) spawn_abort(job, 1'b1, env.rng.range(0, job.iter * half));
        else spawn_abort(job, 1'b0, env.rng.range(0, 300 + 2 * block_beats(job.k)));
      end

      // reset in mid-traffic, after which the stream restarts cleanly
      if (i inside {reset_points}) begin
        env.sys.wait_cycles(env.rng.range(0, 1500));
        info($sformatf(
             "reset at cycle %0d with %0d jobs outstanding",
             env.sys.now(),
             env.scoreboard.outstanding()
             ));
        env.reset_dut(env.rng.range(2, 10));
      end

      // keep a handful of jobs in flight
      while (env.scoreboard.outstanding() > 6 && !stop_requested) @(env.sys.vif.cb);
    end
    env.wait_idle();

    // many short posts to wrap the tag
    for (int i = 0; i < tag_wrap_posts; i++) begin
      job = env.fixed_job(40, 1, 11, 1'b1, POLY_CRC24A, CHAN_NOISELESS);
      env.submit_job(job);
      while (env.scoreboard.outstanding() > 4 && !stop_requested) @(env.sys.vif.cb);
    end
    env.wait_idle();
    background_done = 1'b1;
    env.sys.wait_cycles(500);
    env.report_stats();
  endtask
endclass

// -----------------------------------------------------------------------------
// Short blocks with many faults, aborts and resets
// -----------------------------------------------------------------------------

class htd_test_stress extends htd_test_random;
  function new(htd_env environment);
    super.new(environment);
    jobs_total                        = 150;
    abort_permille                    = 250;
    invalid_permille                  = 100;
    resets                            = 3;
    fault_weight                      = 25;
    env.template_job.weight_small     = 1;
    env.template_job.weight_mid       = 0;
    env.template_job.weight_large     = 0;
    env.template_job.iter_max         = 4;
    env.template_job.weight_iter_long = 0;
    void'($value$plusargs("JOBS=%d", jobs_total));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Longer sweep outside CI
// -----------------------------------------------------------------------------

class htd_test_long extends htd_test_random;
  function new(htd_env environment);
    super.new(environment);
    jobs_total     = 400;
    resets         = 2;
    tag_wrap_posts = 260;
    void'($value$plusargs("JOBS=%d", jobs_total));
  endfunction
endclass
