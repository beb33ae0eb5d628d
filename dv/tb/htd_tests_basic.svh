// -----------------------------------------------------------------------------
// htd_tests_basic.svh : directed decoding tests
// -----------------------------------------------------------------------------

// -----------------------------------------------------------------------------
// K = 40 on one SISO
// -----------------------------------------------------------------------------

class htd_test_k40 extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs[$];
    set_traffic(200, 700);
    jobs.push_back(env.fixed_job(40, 1, 16, 1'b0, POLY_CRC24A, CHAN_AWGN, 150));
    jobs.push_back(env.fixed_job(40, 8, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 0));
    jobs.push_back(env.fixed_job(40, 4, 12, 1'b1, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(40, 3, 1, 1'b0, POLY_CRC24B, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(40, 5, 16, 1'b1, POLY_CRC24B, CHAN_ZERO));
    jobs.push_back(env.fixed_job(40, 8, 9, 1'b1, POLY_CRC24B, CHAN_AWGN, -50));
    jobs.push_back(env.fixed_job(40, 2, 13, 1'b0, POLY_CRC24A, CHAN_AWGN, 300));
    // standard coefficients for K = 40
    jobs[0].qpp_kind = QPP_FIXED;
    jobs[0].f1       = 3;
    jobs[0].f2       = 10;
    jobs[0].make_block();
    jobs[0].build_stream(env.rng);
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// 1, 2, 4, 8 and 16 SISOs, one-window and short last windows
// -----------------------------------------------------------------------------

class htd_test_siso extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs      [$];
    int     sizes     [$] = '{56, 64, 96, 128, 264, 1528, 256, 1040, 3056, 512, 4160, 6144};
    int     expected_p[$] = '{1, 2, 2, 4, 4, 4, 8, 8, 8, 16, 16, 16};
    set_traffic(100, 800);
    foreach (sizes[i]) begin
      check(siso_count(sizes[i]) == expected_p[i], $sformatf(
            "testbench SISO count for K=%0d is %0d, expected %0d",
            sizes[i],
            siso_count(
                sizes[i]
            ),
            expected_p[i]
            ));
      jobs.push_back(env.fixed_job(
                     sizes[i],
                     (sizes[i] > 2048) ? 2 : 3,
                     11,
                     i % 3 == 0,
                     (i % 2 == 1) ? POLY_CRC24A : POLY_CRC24B,
                     CHAN_AWGN,
                     75
                     ));
    end
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// Back-to-back blocks of different K and iteration limit
// -----------------------------------------------------------------------------

class htd_test_b2b extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs [$];
    int     sizes[$] = '{2048, 40, 1024, 48, 6144, 64, 512, 40, 3072, 136};
    int     iters[$] = '{3, 8, 1, 5, 2, 7, 4, 1, 2, 6};
    set_traffic(0, 1000);
    foreach (sizes[i])
      jobs.push_back(env.fixed_job(sizes[i], iters[i], 10 + i % 5, 1'b0, POLY_CRC24A, CHAN_AWGN, 100
                     ));
    run_jobs(jobs);

    // the same mix with early stop, gaps and backpressure
    jobs.delete();
    set_traffic(300, 500, 5);
    foreach (sizes[i])
      jobs.push_back(env.fixed_job(
                     sizes[sizes.size()-1-i], iters[i], 12, 1'b1, POLY_CRC24B, CHAN_AWGN, 125));
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// All-zero erasure LLRs
// -----------------------------------------------------------------------------

class htd_test_erasure extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs[$];
    set_traffic(100, 900);
    jobs.push_back(env.fixed_job(40, 2, 16, 1'b0, POLY_CRC24A, CHAN_ZERO));
    jobs.push_back(env.fixed_job(40, 2, 16, 1'b1, POLY_CRC24A, CHAN_ZERO));
    jobs.push_back(env.fixed_job(1024, 3, 11, 1'b0, POLY_CRC24B, CHAN_ZERO));
    jobs.push_back(env.fixed_job(1024, 3, 11, 1'b1, POLY_CRC24B, CHAN_ZERO));
    jobs.push_back(env.fixed_job(6144, 1, 1, 1'b0, POLY_CRC24A, CHAN_ZERO));
    jobs.push_back(env.fixed_job(264, 4, 8, 1'b1, 24'h000001, CHAN_ZERO));
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// Noisy AWGN blocks that need several iterations
// -----------------------------------------------------------------------------

class htd_test_awgn extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs       [$];
    int     halves_max;
    set_traffic(50, 900);
    for (int i = 0; i < 6; i++)
      jobs.push_back(env.fixed_job(
                     (i < 3) ? 1024 : 2048, 8, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 20 * i));
    jobs.push_back(env.fixed_job(512, 6, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 50));
    jobs.push_back(env.fixed_job(6144, 3, 11, 1'b1, POLY_CRC24B, CHAN_AWGN, 60));
    run_jobs(jobs);

    halves_max = 0;
    foreach (jobs[i]) begin
      info($sformatf(
           "job %0d K=%0d Eb/N0 %.2f dB: HALVES %0d CAUSE %0d",
           i,
           jobs[i].k,
           jobs[i].ebn0_db(),
           jobs[i].status.halves,
           jobs[i].status.cause
           ));
      if (jobs[i].esen && jobs[i].halves() > halves_max) halves_max = jobs[i].halves();
    end
    // the seed must give blocks that stop early only after several iterations
    check(halves_max >= 4, $sformatf(
          "no early-stop block needed more than %0d half-iterations", halves_max));
    info($sformatf(
         "decoded %0d AWGN frames, %0d frame errors, %0d bit errors",
         env.scoreboard.decoded_frames,
         env.scoreboard.frame_errors,
         env.scoreboard.bit_errors
         ));
  endtask
endclass

// -----------------------------------------------------------------------------
// Random and extreme LLRs, so state metrics wrap inside windows
// -----------------------------------------------------------------------------

class htd_test_wrap extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs[$];
    set_traffic(100, 800);
    jobs.push_back(env.fixed_job(40, 6, 16, 1'b0, POLY_CRC24A, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(264, 4, 16, 1'b0, POLY_CRC24A, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(1024, 4, 16, 1'b0, POLY_CRC24A, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(1536, 3, 9, 1'b0, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(3056, 2, 16, 1'b0, POLY_CRC24B, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(6144, 2, 16, 1'b0, POLY_CRC24B, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(6144, 2, 13, 1'b0, POLY_CRC24B, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(96, 8, 16, 1'b0, POLY_CRC24A, CHAN_AWGN, 800));
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// CRC-24A, CRC-24B and a random polynomial with early stop
// -----------------------------------------------------------------------------

class htd_test_crc extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job        jobs        [$];
    bit     [23:0] random_poly;
    random_poly = 24'(env.rng.next32()) | 24'h1;
    set_traffic(100, 800);

    // CRC stop after the first half-iteration
    jobs.push_back(env.fixed_job(40, 8, 11, 1'b1, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(6144, 6, 11, 1'b1, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(1024, 4, 11, 1'b1, POLY_CRC24B, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(512, 4, 11, 1'b1, random_poly, CHAN_NOISELESS));

    // stops after a few iterations, or runs to the limit
    jobs.push_back(env.fixed_job(1024, 8, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 60));
    jobs.push_back(env.fixed_job(1024, 8, 11, 1'b1, POLY_CRC24B, CHAN_AWGN, 40));
    jobs.push_back(env.fixed_job(2048, 8, 12, 1'b1, random_poly, CHAN_AWGN, 50));
    jobs.push_back(env.fixed_job(256, 3, 11, 1'b1, random_poly, CHAN_AWGN, -100));

    // check disabled, or a polynomial that the data does not carry
    jobs.push_back(env.fixed_job(1024, 2, 11, 1'b0, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(128, 2, 11, 1'b1, POLY_CRC24B, CHAN_RANDOM));
    run_jobs(jobs);

    if (build_early_stop) begin
      for (int i = 0; i < 4; i++)
      check(jobs[i].status.halves == 1 && jobs[i].status.cause == CAUSE_EARLY, $sformatf(
            "noiseless %s did not stop after half-iteration 1 (HALVES %0d CAUSE %0d)",
            jobs[i].name(),
            jobs[i].status.halves,
            jobs[i].status.cause
            ));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Coefficients that pass the post rules but form no permutation
// -----------------------------------------------------------------------------

class htd_test_nonperm extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job        jobs           [$];
    htd_job        reference_jobs [$];
    bit     [31:0] cycles_perm;
    bit     [31:0] cycles_nonperm;
    bit            err;
    int            sizes          [$] = '{40, 248, 1000};

    set_traffic(0, 1000);
    foreach (sizes[i]) begin
      htd_job reference;
      htd_job job;

      // decode time of a permutation with the same K and limit
      reference = env.fixed_job(sizes[i], 3, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
      env.submit_job(reference);
      env.wait_idle();
      env.read_reg(REG_DECODE_CYCLES, cycles_perm, err);

      job = new();
      job.set_desc(sizes[i], 3, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
      job.qpp_kind  = QPP_NON_PERM;
      job.chan_seed = env.rng.next32();
      job.index     = env.jobs_made++;
      job.pick_qpp(0);
      // the channel needs a permutation to encode, so it uses the standard one
      begin
        htd_job carrier;
        carrier          = env.fixed_job(sizes[i], 3, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100);
        job.model_id     = carrier.model_id;
        carrier.model_id = -1;
        job.build_stream(env.rng);
      end
      check(!job.data_defined() && job.is_valid(), $sformatf(
            "K=%0d f1=%0d f2=%0d should be a valid non-permutation", job.k, job.f1, job.f2));
      env.submit_job(job);
      env.wait_idle();
      env.read_reg(REG_DECODE_CYCLES, cycles_nonperm, err);
      info($sformatf(
           "K=%0d f1=%0d f2=%0d: DECODE_CYCLES %0d, permutation %0d",
           job.k,
           job.f1,
           job.f2,
           cycles_nonperm,
           cycles_perm
           ));
      check(cycles_nonperm <= cycles_perm + cycles_perm / 10 + 16, $sformatf(
            "non-permutation K=%0d decoded in %0d cycles, permutation in %0d",
            job.k,
            cycles_nonperm,
            cycles_perm
            ));
      check(job.status.cause == CAUSE_LIMIT && job.status.halves == 6, $sformatf(
            "non-permutation K=%0d ended with %s", job.k, status_str(job.status)));
      jobs.push_back(job);
    end

    // a later block decodes cleanly
    jobs.delete();
    jobs.push_back(env.fixed_job(248, 3, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 100));
    run_jobs(jobs);
  endtask
endclass

// -----------------------------------------------------------------------------
// Framing faults in mid-traffic
// -----------------------------------------------------------------------------

class htd_test_framing extends htd_test;
  function new(htd_env environment);
    super.new(environment);
  endfunction

  function htd_job faulty(int k, fault_e fault);
    htd_job job;
    job       = env.fixed_job(k, 2, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 150);
    job.fault = fault;
    job.build_stream(env.rng);
    return job;
  endfunction

  task body();
    htd_job jobs[$];
    fault_e order[$] = '{
        FAULT_EARLY_TLAST,
        FAULT_NO_TLAST,
        FAULT_LONG,
        FAULT_JUNK_BEFORE,
        FAULT_EARLY_TUSER,
        FAULT_EARLY_TLAST,
        FAULT_LONG,
        FAULT_EARLY_TUSER,
        FAULT_NO_TLAST,
        FAULT_JUNK_BEFORE
    };
    int sizes[$] = '{40, 1024, 136, 512, 264, 6144, 48, 2048, 40, 96};
    set_traffic(150, 800);

    jobs.push_back(env.fixed_job(256, 2, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 150));
    foreach (order[i]) begin
      jobs.push_back(faulty(sizes[i], order[i]));
      jobs.push_back(env.fixed_job((i % 2 == 1) ? 40 : 512, 2, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 150
                     ));
    end

    // a first beat that is also the last one, and a cut at the tail beat
    begin
      htd_job job;
      job       = env.fixed_job(64, 2, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 150);
      job.fault = FAULT_EARLY_TLAST;
      job.build_stream(env.rng);
      while (job.tx_data.size() > 1) begin
        void'(job.tx_data.pop_back());
        void'(job.tx_user.pop_back());
        void'(job.tx_last.pop_back());
      end
      job.tx_last[0] = 1'b1;
      jobs.push_back(job);
      job       = env.fixed_job(128, 2, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 150);
      job.fault = FAULT_EARLY_TLAST;
      job.build_stream(env.rng);
      void'(job.tx_data.pop_back());
      void'(job.tx_user.pop_back());
      void'(job.tx_last.pop_back());
      job.tx_last[job.tx_last.size()-1] = 1'b1;
      jobs.push_back(job);
    end
    jobs.push_back(env.fixed_job(40, 2, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 150));
    run_jobs(jobs);

    // clean blocks after every fault decode with FRAMING clear
    foreach (jobs[i])
      if (jobs[i].fault == FAULT_NONE || jobs[i].fault == FAULT_JUNK_BEFORE)
        check(jobs[i].status.framing == 1'b0, $sformatf("clean %s reports FRAMING", jobs[i].name()
              ));
    check(env.scoreboard.error_must[ERR_FRAMING] && env.scoreboard.error_must[ERR_DISCARD],
          "framing test did not produce both framing and discard events");

    // A first beat that cuts a block short before its own job is posted is
    // held inside ingest. The rest of that block waits for the post.
    begin
      htd_job cut;
      htd_job early;
      bit     accepted;
      set_traffic(0, 1000);
      cut       = env.fixed_job(512, 2, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 150);
      cut.fault = FAULT_EARLY_TUSER;
      cut.build_stream(env.rng);
      early = env.fixed_job(256, 2, 11, 1'b1, POLY_CRC24B, CHAN_AWGN, 150);
      env.submit_job(cut);
      env.llr.push(early);
      env.wait_loaded(cut);
      env.sys.wait_cycles(200);
      check(env.llr.current == early && early.present_cycle > 0,
            "second beat of an unposted block was taken");
      env.post(early, accepted);
      check(accepted, "post of the job whose first beat was held was refused");
      env.wait_idle();
      check(cut.status.framing && !early.status.framing, $sformatf(
            "held first beat: FRAMING %0d for the cut block, %0d for the next",
            cut.status.framing,
            early.status.framing
            ));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Short run for the reduced builds
// -----------------------------------------------------------------------------

class htd_test_smoke extends htd_test;
  // A block keeps its full-array size where the build can decode it, and
  // otherwise takes the SMALL_SIZES entry at the same index. Those suit the
  // layout array of two SISOs with L_MAX 64 (one SISO, one window, short last
  // windows and full segments).
  localparam int FULL_SIZES[6] = '{40, 512, 1536, 264, 6144, 2048};
  localparam int SMALL_SIZES[6] = '{40, 64, 96, 120, 128, 128};

  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs  [$];
    int     sizes [6];
    bit     fits;
    longint cycle;
    env.expect_read(REG_ID, ID_VALUE, "ID");
    env.expect_read(REG_BUILD, build_value(build_compress, build_early_stop), "BUILD");

    // block sizes of this build
    fits = 1'b1;
    foreach (sizes[i]) begin
      sizes[i] = k_valid(FULL_SIZES[i]) ? FULL_SIZES[i] : SMALL_SIZES[i];
      fits &= k_valid(sizes[i]);
    end
    check(fits, $sformatf(
          "smoke sizes %p do not all fit PMAX %0d LMAX %0d", sizes, build_p_max, build_l_max));
    if (!fits) return;

    set_traffic(100, 800);
    jobs.push_back(env.fixed_job(sizes[0], 4, 11, 1'b1, POLY_CRC24A, CHAN_NOISELESS));
    jobs.push_back(env.fixed_job(sizes[1], 3, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 100));
    jobs.push_back(env.fixed_job(sizes[2], 2, 12, 1'b1, POLY_CRC24B, CHAN_AWGN, 75));
    jobs.push_back(env.fixed_job(sizes[3], 3, 16, 1'b0, POLY_CRC24B, CHAN_RANDOM));
    jobs.push_back(env.fixed_job(sizes[4], 1, 11, 1'b1, POLY_CRC24A, CHAN_AWGN, 100));
    run_jobs(jobs);

    // one abort by tag while the block decodes
    jobs.delete();
    jobs.push_back(env.fixed_job(sizes[5], 8, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 0));
    env.submit_job(jobs[0]);
    env.wait_loaded(jobs[0]);
    env.sys.wait_cycles(300);
    env.abort_tag(jobs[0].tag, cycle);
    env.wait_idle();
    check(jobs[0].status.cause == CAUSE_ABORT, $sformatf(
          "abort 300 cycles after loading did not end %s (%s)",
          jobs[0].name(),
          status_str(
              jobs[0].status
          )
          ));
  endtask
endclass

// -----------------------------------------------------------------------------
// Frames of the error-rate sweep, near its 1 % point
// -----------------------------------------------------------------------------

class htd_test_ber extends htd_test;
  // K = 6144 with f1 = 263, f2 = 480, six iterations, SCALE 12 and no CRC,
  // on the first frame seeds of make ber
  localparam int BER_SEED   = 24900;
  localparam int BER_FRAMES = 3;

  function new(htd_env environment);
    super.new(environment);
  endfunction

  task body();
    htd_job jobs[$];
    set_traffic(0, 1000);
    for (int frame = 0; frame < BER_FRAMES; frame++) begin
      htd_job job;
      job = new();
      job.set_desc(6144, 6, 12, 1'b0, 24'h0, CHAN_AWGN, 85);
      job.qpp_kind  = QPP_FIXED;
      job.f1        = 263;
      job.f2        = 480;
      job.chan_seed = BER_SEED + frame;
      env.prepare(job);
      jobs.push_back(job);
    end
    run_jobs(jobs);
    info($sformatf(
         "decoded %0d sweep frames at 0.85 dB, %0d frame errors, %0d bit errors",
         env.scoreboard.decoded_frames,
         env.scoreboard.frame_errors,
         env.scoreboard.bit_errors
         ));
  endtask
endclass
