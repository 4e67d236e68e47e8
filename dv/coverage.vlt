`verilator_config

// only the rtl is measured for lines and branches, so the testbench runs uninstrumented. The cover
// points in tb_cover.svh stay on, because coverage_off also drops cover properties.
coverage_off -file "*dv/tb/tb.sv"
coverage_off -file "*dv/tb/tb_core.sv"
coverage_off -file "*dv/tb/clb_*"
coverage_off -file "*dv/tb/tb_apb.svh"
coverage_off -file "*dv/tb/tb_jtag.svh"
coverage_off -file "*dv/tb/tb_monitor.svh"
coverage_off -file "*dv/tb/tb_regs.svh"
coverage_off -file "*dv/tb/tb_tests_*"
coverage_off -file "*dv/tb_bsr/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/formal/*"
