// -----------------------------------------------------------------------------
// htd_tests_gate.svh : short test for the synthesized netlist
// -----------------------------------------------------------------------------

// -----------------------------------------------------------------------------
// Two SISOs, one SISO and the BUILD register
// -----------------------------------------------------------------------------

class htd_test_gate extends htd_test;
  // two full segments of 64 on the layout array
  localparam int K_PAIR = 128;
  localparam int K_SHORT = 40;

  function new(htd_env environment);
    super.new(environment);
  endfunction

  static function htd_test create(htd_env environment);
    htd_test_gate test;
    test = new(environment);
    return test;
  endfunction

  task body();
    htd_job jobs[$];

    env.expect_read(REG_ID, ID_VALUE, "ID");
    env.expect_read(REG_BUILD, build_value(build_compress, build_early_stop), "BUILD");

    // The block must span two segments, or the neighbour links and the
    // second bank are never exercised.
    check(siso_count(K_PAIR) >= 2, $sformatf(
          "K=%0d decodes on %0d SISO, the test needs at least two", K_PAIR, siso_count(K_PAIR)));
    info($sformatf(
         "K=%0d on %0d SISOs, K=%0d on %0d", K_PAIR, siso_count(K_PAIR), K_SHORT, siso_count(K_SHORT)
         ));

    // noisy block to the limit, then an early stop
    set_traffic(100, 800);
    jobs.push_back(env.fixed_job(K_PAIR, 3, 11, 1'b0, POLY_CRC24A, CHAN_AWGN, 50));
    jobs.push_back(env.fixed_job(K_SHORT, 4, 12, 1'b1, POLY_CRC24B, CHAN_AWGN, 150));
    jobs.push_back(env.fixed_job(K_PAIR, 2, 16, 1'b1, POLY_CRC24A, CHAN_NOISELESS));

    // Random LLRs follow. The decisions of the AWGN block hardly depend on
    // where its segments start, and would pass a model that splits the block
    // differently from the decoder.
    jobs.push_back(env.fixed_job(K_PAIR, 2, 13, 1'b0, POLY_CRC24B, CHAN_RANDOM));
    run_jobs(jobs);

    foreach (jobs[i]) begin
      check(jobs[i].checked, $sformatf("%s has no checked output", jobs[i].name()));
      info($sformatf("%s: %s", jobs[i].name(), status_str(jobs[i].status)));
    end
  endtask
endclass
