rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_access_requester.sv
rtl/clb_access_responder.sv
dv/common/sim_errors_pkg.sv
dv/unit/access_first/tb_access_first.sv
