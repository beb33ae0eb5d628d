// -----------------------------------------------------------------------------
// htd_sva_tally.sv : pass and fail counts of concurrent assertions
// -----------------------------------------------------------------------------

package htd_sva_tally;

  // registered names, non-vacuous evaluations and failures
  bit names[string];
  int unsigned hits[string];
  int unsigned failures[string];

  // Every checker names its properties at time zero, so one that is never
  // evaluated still shows up in the report.
  function automatic void expect_property(input string name);
    names[name] = 1'b1;
  endfunction

  function automatic void hit(input string name);
    if (!hits.exists(name)) begin
      hits[name] = 0;
    end
    hits[name]++;
  endfunction

  function automatic void fail(input string name);
    if (!failures.exists(name)) begin
      failures[name] = 0;
    end
    failures[name]++;
    $display("%0t: property %s failed", $time, name);
  endfunction

  // A property passes when it was evaluated non-vacuously and never failed,
  // so a check that never fired counts as failed.
  function automatic void report(output int passed, output int failed);
    passed = 0;
    failed = 0;
    foreach (names[name]) begin
      int unsigned count;
      int unsigned errors;
      count  = hits.exists(name) ? hits[name] : 0;
      errors = failures.exists(name) ? failures[name] : 0;
      if ((count != 0) && (errors == 0)) begin
        passed++;
        $display("pass  %-40s %0d evaluations", name, count);
      end else begin
        failed++;
        $display("FAIL  %-40s %0d evaluations, %0d failures", name, count, errors);
      end
    end
    foreach (failures[name]) begin
      if (!names.exists(name)) begin
        failed++;
        $display("FAIL  %-40s %0d failures of an unregistered property", name, failures[name]);
      end
    end
  endfunction

endpackage
