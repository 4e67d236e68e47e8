rtl/clb_pkg.sv
rtl/clb_sequencer.sv
dv/formal/clb_formal_sequencer.sv
dv/common/sim_errors_pkg.sv
dv/formal/tb_formal_sequencer.sv
