[tasks]
prove

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_clock_gate.sv clb_clock_or.sv clb_watchdog_prescaler.sv clb_clock_controller.sv clb_formal_clock.sv --top clb_formal_clock
prep -top clb_formal_clock

[files]
rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_clock_gate.sv
rtl/clb_clock_or.sv
rtl/clb_watchdog_prescaler.sv
rtl/clb_clock_controller.sv
dv/formal/clb_formal_clock.sv
