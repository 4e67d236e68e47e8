rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_access_responder.sv
rtl/clb_csr.sv
rtl/clb_sequencer.sv
rtl/clb_xmask.sv
rtl/clb_compactor.sv
dv/common/sim_errors_pkg.sv
dv/unit/sequencer/tb_sequencer.sv
