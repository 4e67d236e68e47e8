rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_access_requester.sv
rtl/clb_access_responder.sv
dv/formal/clb_formal_access.sv
dv/common/sim_errors_pkg.sv
dv/formal/tb_formal_access.sv
