package sim_errors_pkg;

  // Call sim_errors_watch once at time 0, and fail the run where it returns
  // 0, because nothing is then watched. sim_errors_seen then returns the
  // failures that the simulator itself has reported since, which the
  // testbenches add to their own error totals before giving a verdict.
  import "DPI-C" context function int sim_errors_watch();
  import "DPI-C" context function int sim_errors_seen();

endpackage
