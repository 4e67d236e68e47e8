#include "verilated.h"

// Verilator has no assertion callbacks, so its own error count is read. It
// also counts the testbench's $error calls. The limit is raised so that an
// error no longer stops the run before the testbench's verdict.
extern "C" int sim_errors_watch() {
  Verilated::threadContextp()->errorLimit(1 << 30);
  return 1;
}

extern "C" int sim_errors_seen() {
  return Verilated::threadContextp()->errorCount();
}
