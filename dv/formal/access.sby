[tasks]
apb apb_wiring control
apb_data apb_wiring data
apb_progress apb_wiring progress progress_bounded
apb_cover apb_wiring cover
tap tap_wiring control
tap_data tap_wiring data
tap_progress tap_wiring progress progress_bounded
tap_cover tap_wiring cover
apb_progress_lemmas apb_lemma_wiring progress_lemmas
tap_progress_lemmas tap_lemma_wiring progress_lemmas

[options]
control: mode prove
data: mode prove
progress_bounded: mode bmc
progress_bounded: depth 144
progress_lemmas: mode prove
cover: mode cover
cover: depth 144
multiclock on

[engines]
control: abc pdr
data: abc pdr
progress_bounded: abc bmc3
progress_lemmas: abc pdr
cover: smtbmc yices

[script]
apb_wiring: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap_wiring: read_slang -D FORMAL -D SYNTHESIS -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
apb_lemma_wiring: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS_LEMMAS -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap_lemma_wiring: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS_LEMMAS -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
prep -top clb_formal_access
control: chformal -assert -remove clb_formal_access/payload_as_issued clb_formal_access/read_data_of_access clb_formal_access/progress_bounded
data: chformal -assert -remove clb_formal_access/* clb_formal_access/payload_as_issued clb_formal_access/read_data_of_access %u %d
progress: chformal -assert -remove clb_formal_access/* clb_formal_access/progress_bounded %d
cover: chformal -assert -remove
progress_lemmas: chformal -assert -remove clb_formal_access/payload_as_issued clb_formal_access/read_data_of_access
progress_lemmas: chformal -assert2assume clb_formal_access/executed_at_most_once clb_formal_access/never_executed_after_failure clb_formal_access/never_executed_after_flush clb_formal_access/completed_executed_once clb_formal_access/request_never_stranded
control: chformal -cover -remove
data: chformal -cover -remove
progress: chformal -cover -remove
progress_lemmas: chformal -cover -remove
formalff -clk2ff w:step_clk %co:+[CLK] c:* %i

[files]
rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_access_requester.sv
rtl/clb_access_responder.sv
dv/formal/clb_formal_access.sv
