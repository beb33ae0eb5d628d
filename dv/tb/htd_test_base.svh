// -----------------------------------------------------------------------------
// htd_test_base.svh : common test flow
// -----------------------------------------------------------------------------

virtual class htd_test;

  htd_env env;

  function new(htd_env environment);
    env = environment;
  endfunction

  pure virtual task body();

  task run();
    env.start();
    env.reset_dut(10);
    body();
    if (!stop_requested) begin
      env.wait_idle();
      env.sys.wait_cycles(20);
      env.check_quiet_registers("end of test");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Helpers shared by the tests
  // ---------------------------------------------------------------------------

  // submits every job, then waits until all outputs are in
  task run_jobs(htd_job jobs[$]);
    foreach (jobs[i]) env.submit_job(jobs[i]);
    env.wait_idle();
  endtask

  task set_traffic(int gap_permille, int ready_permille, int stall_permille = 0);
    env.llr.gap_permille          = gap_permille;
    env.hd_monitor.ready_permille = ready_permille;
    env.hd_monitor.stall_permille = stall_permille;
  endtask

endclass
