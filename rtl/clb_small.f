rtl/clb_pkg.sv
rtl/clb_ring_table_pkg.sv
rtl/clb_phase_shifter_table_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_clock_gate.sv
rtl/clb_clock_or.sv
rtl/clb_access_requester.sv
rtl/clb_access_responder.sv
rtl/clb_tap.sv
rtl/clb_bsr_dc_cell.sv
rtl/clb_bsr_ac_driver_cell.sv
rtl/clb_bsr_ac_observe_cell.sv
rtl/clb_bsr.sv
rtl/clb_apb_port.sv
rtl/clb_csr.sv
rtl/clb_sequencer.sv
rtl/clb_ring_generator.sv
rtl/clb_low_toggle.sv
rtl/clb_phase_shifter.sv
rtl/clb_xmask.sv
rtl/clb_compactor.sv
rtl/clb_misr.sv
rtl/clb_watchdog_prescaler.sv
rtl/clb_clock_controller.sv
rtl/clb_top.sv
rtl/clb_small.sv
