+incdir+dv/tb
-f rtl/clb_large.f
dv/common/sim_errors_pkg.sv
dv/tb/clb_model_dpi_pkg.sv
dv/tb/tb_core.sv
dv/tb/tb_payload_monitor.sv
dv/tb/tb.sv
