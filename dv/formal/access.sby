[tasks]
apb bounded
tap bounded
apb_engine_reset bounded
tap_engine_reset bounded
apb_deep deep
tap_deep deep
apb_stranded stranded
tap_stranded stranded

[options]
bounded: mode bmc
bounded: depth 64
deep: mode bmc
deep: depth 80
stranded: mode bmc
stranded: depth 48
multiclock on

[engines]
abc bmc3

[script]
apb: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
apb_deep: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap: read_slang -D FORMAL -D SYNTHESIS -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap_deep: read_slang -D FORMAL -D SYNTHESIS -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
apb_engine_reset: read_slang -D FORMAL -D SYNTHESIS -G REQUESTER_RESETS=0 -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap_engine_reset: read_slang -D FORMAL -D SYNTHESIS -G REQUESTER_RESETS=0 -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
apb_stranded: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_HELD=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
tap_stranded: read_slang -D FORMAL -D SYNTHESIS -G RAW_REQUESTER_RESET=1 clb_pkg.sv clb_sync.sv clb_reset_sync.sv clb_access_requester.sv clb_access_responder.sv clb_formal_access.sv --top clb_formal_access
prep -top clb_formal_access
bounded: delete clb_formal_access/request_never_stranded
deep: delete clb_formal_access/payload_as_issued clb_formal_access/read_data_of_access clb_formal_access/progress_bounded clb_formal_access/request_never_stranded
stranded: chformal -assert -remove clb_formal_access/* clb_formal_access/request_never_stranded %d
stranded: formalff -clk2ff w:step_clk %co:+[CLK] c:* %i

[files]
rtl/clb_pkg.sv
rtl/clb_sync.sv
rtl/clb_reset_sync.sv
rtl/clb_access_requester.sv
rtl/clb_access_responder.sv
dv/formal/clb_formal_access.sv
