rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_clock_gate.sv
rtl/clb_clock_or.sv
rtl/clb_clock_controller.sv
dv/common/sim_errors_pkg.sv
dv/unit/clock_controller/tb_clock_controller.sv
