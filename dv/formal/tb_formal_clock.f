rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_clock_gate.sv
rtl/clb_clock_or.sv
rtl/clb_watchdog_prescaler.sv
rtl/clb_clock_controller.sv
dv/formal/clb_formal_clock.sv
dv/common/sim_errors_pkg.sv
dv/formal/tb_formal_clock.sv
