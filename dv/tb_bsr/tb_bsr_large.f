-f rtl/clb_large.f
+incdir+dv/tb_bsr
dv/common/sim_errors_pkg.sv
dv/tb_bsr/clb_bsr_model_dpi_pkg.sv
dv/tb_bsr/tb_bsr_pkg.sv
dv/tb_bsr/tb_bsr_receiver.sv
dv/tb_bsr/tb_bsr_lane.sv
dv/tb_bsr/tb_bsr_board.sv
dv/tb_bsr/tb_bsr.sv
