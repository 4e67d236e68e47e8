# synthesis of both builds at the asap7 slow corner
SYNTH_DIR := build/synth
SYNTH_CELL_LIMIT_large := 12000
SYNTH_CELL_LIMIT_small := 6000

# the small build takes the kit's half-drive gates and clock gating to come
# near its cell target. The large build meets its own without them, and with
# them its register decode falls under the 15 percent bist_clk margin.
SYNTH_CELL_SET_large := platform
SYNTH_CELL_SET_small := half_drive
SYNTH_GATING_large := plain
SYNTH_GATING_small := gated

SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

.PHONY: synth synth-large synth-small synth-equiv synth-gate-sim

synth_comma := ,
synth_space := $(eval) $(eval)
synth_yaml_list = [$(subst $(synth_space),$(synth_comma) ,$(foreach item,$(1),'$(item)'))]

synth: $(addprefix synth-,$(BUILDS))

synth-large synth-small: synth-%:
	@mkdir -p $(SYNTH_DIR)/clb_$*
	@gatesyn tools/synth.tcl clb_$* rtl/clb_$*.f $(SYNTH_DIR)/clb_$* $(SYNTH_CELL_LIMIT_$*) $(SYNTH_CELL_SET_$*) $(SYNTH_GATING_$*) \
		> $(SYNTH_DIR)/clb_$*/synth.log 2>&1 \
		|| { tail -n 20 $(SYNTH_DIR)/clb_$*/synth.log; exit 1; }
	@! grep 'SDC-002' $(SYNTH_DIR)/clb_$*/synth.log || { echo "clb_$*: a constraint was not applied"; exit 1; }
	@grep '^clb_$* ' $(SYNTH_DIR)/clb_$*/synth.log

# equivalence of a netlist with its rtl
# eqcheck takes its inputs from a folder below the one that it runs in
SYNTH_DOMAINS_large := 8
SYNTH_DOMAINS_small := 4
eqcheck_clocks = tck pclk bist_clk $(foreach domain,$(shell seq 0 $$(($(SYNTH_DOMAINS_$(1)) - 1))),func_clk[$(domain)])

# $(1) build, $(2) netlist, $(3) folder of the synthesis stages, $(4) work folder
define eqcheck_run
rm -rf $(4) && mkdir -p $(4)/in
gatesyn ref --top clb_$(1) $(addprefix --lib ,$(SYNTH_LIBS)) -D CLB_ASAP7 -D SYNTHESIS \
	-f rtl/clb_$(1).f -o $(4)/in/ref.v --findings $(4)/in/findings.txt
cp $(2) $(4)/in/net.v
cp -r $(3) $(4)/in/stages
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: 'clb_$(1)'"; \
  echo "verilog_design2_top: 'clb_$(1)'"; \
  echo "liberty_files: $(call synth_yaml_list,$(SYNTH_LIBS))"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: $(call synth_yaml_list,$(call eqcheck_clocks,$(1)))"; \
  echo "control_rule: off"; \
  echo "hints: ['in/stages']"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; \
  echo "budget_wall_s: 1800"; \
} > $(4)/job.yaml
cd $(4) && eqcheck --config job.yaml > run.log 2>&1 || { tail -n 20 run.log; exit 1; }
grep -h 'Verdict' $(4)/run.log
endef

.PHONY: synth-equiv-large synth-equiv-small synth-gate-sim-large synth-gate-sim-small
.PHONY: synth-gate-test synth-gate-test-large synth-gate-test-small

synth-equiv: $(addprefix synth-equiv-,$(BUILDS))

synth-equiv-large synth-equiv-small: synth-equiv-%: synth-%
	$(call eqcheck_run,$*,$(SYNTH_DIR)/clb_$*/clb_$*.v,$(SYNTH_DIR)/clb_$*/stages,$(SYNTH_DIR)/eqcheck_$*)

# netlists with the kit's cell models, in four states
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_DEFINE_large := +define+CLB_LARGE
GATE_DEFINE_small := +define+CLB_SMALL

# from unknown state through reset
synth-gate-sim: $(addprefix synth-gate-sim-,$(BUILDS))

synth-gate-sim-large synth-gate-sim-small: synth-gate-sim-%: synth-%
	@mkdir -p $(SYNTH_DIR)/gate_sim_$*
	poppy sim -nospecify $(GATE_DEFINE_$*) syn/tb_gate_reset.sv $(SYNTH_DIR)/clb_$*/clb_$*.v $(GATE_CELLS) \
		--top tb_gate_reset --seed 1 > $(SYNTH_DIR)/gate_sim_$*/sim.log 2>&1 \
		|| { tail -n 20 $(SYNTH_DIR)/gate_sim_$*/sim.log; exit 1; }
	@grep -q '^PASS' $(SYNTH_DIR)/gate_sim_$*/sim.log || { tail -n 20 $(SYNTH_DIR)/gate_sim_$*/sim.log; exit 1; }
	@grep '^PASS\|^data outputs' $(SYNTH_DIR)/gate_sim_$*/sim.log | sed 's/^/clb_$* /'

# one lbist run of the top-level testbench against the model, netlist in place of the rtl
GATE_TEST := lbist
GATE_TEST_SEED := 20

synth-gate-test: $(addprefix synth-gate-test-,$(BUILDS))

synth-gate-test-large synth-gate-test-small: synth-gate-test-%: synth-%
	@mkdir -p $(SYNTH_DIR)/gate_test_$*
	poppy sim -nospecify $(GATE_DEFINE_$*) +incdir+dv/tb rtl/clb_pkg.sv $(SYNTH_DIR)/clb_$*/clb_$*.v $(GATE_CELLS) \
		dv/common/sim_errors_pkg.sv dv/tb/clb_model_dpi_pkg.sv dv/tb/tb_core.sv dv/tb/tb.sv \
		$(MODEL_SOURCES) $(SIM_ERRORS_C) \
		--top tb --seed $(GATE_TEST_SEED) +test=$(GATE_TEST) > $(SYNTH_DIR)/gate_test_$*/sim.log 2>&1 \
		|| { tail -n 20 $(SYNTH_DIR)/gate_test_$*/sim.log; exit 1; }
	@grep -q '^TEST PASSED' $(SYNTH_DIR)/gate_test_$*/sim.log || { tail -n 20 $(SYNTH_DIR)/gate_test_$*/sim.log; exit 1; }
	@grep '^TEST PASSED\|signature' $(SYNTH_DIR)/gate_test_$*/sim.log | sed 's/^/clb_$* /'
