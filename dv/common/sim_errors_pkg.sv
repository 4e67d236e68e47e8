package sim_errors_pkg;

  // Call sim_errors_watch once at time 0, and fail the run where it returns
  // 0, because nothing is then watched. sim_errors_seen then returns the
  // failures that the simulator itself has reported since, which the
  // testbenches add to their own error totals before giving a verdict.
  import "DPI-C" context function int sim_errors_watch();
  import "DPI-C" context function int sim_errors_seen();

  // counts for a failed verdict line
  function automatic string sim_errors_summary(int unsigned bench_errors);
    int unsigned assertion_failures;
    assertion_failures = sim_errors_seen();
    return $sformatf(
        "%0d errors, %0d from assertions and %0d from the bench's checks",
        assertion_failures + bench_errors,
        assertion_failures,
        bench_errors
    );
  endfunction

endpackage
