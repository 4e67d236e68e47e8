# place and route of both builds under the stock openroad flow, with laypnr
# in the place of openroad and the gatesyn netlist in the place of yosys
PNR_DIR := build/pnr
PNR_CORES ?= 4
PNR_RESULTS = $(CURDIR)/$(PNR_DIR)/clb_$(1)/results/asap7/clb_$(1)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=clb_$(1) WORK_HOME=$(CURDIR)/$(PNR_DIR)/clb_$(1) \
	OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) \
	SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/clb_$(1)/clb_$(1).v \
	-o $(call PNR_RESULTS,$(1))/1_2_yosys.v -o $(call PNR_RESULTS,$(1))/1_2_yosys.sdc

.PHONY: pnr pnr-large pnr-small pnr-report pnr-equiv pnr-equiv-large pnr-equiv-small

pnr: $(addprefix pnr-,$(BUILDS))
	python3 scripts/pnr_report.py $(addprefix $(PNR_DIR)/clb_,$(BUILDS))
	$(MAKE) --no-print-directory pnr-equiv

# the flow skips its own synthesis when it finds the netlist and sdc in place
pnr-large pnr-small: pnr-%: synth-%
	rm -rf $(PNR_DIR)/clb_$* && mkdir -p $(call PNR_RESULTS,$*)
	cp $(SYNTH_DIR)/clb_$*/clb_$*.v $(call PNR_RESULTS,$*)/1_2_yosys.v
	cp syn/clb.sdc $(call PNR_RESULTS,$*)/1_2_yosys.sdc
	$(call PNR_FLOW,$*) finish > $(PNR_DIR)/clb_$*/flow.log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/clb_$*/flow.log; exit 1; }
	python3 scripts/pnr_report.py $(PNR_DIR)/clb_$*

pnr-report:
	python3 scripts/pnr_report.py $(addprefix $(PNR_DIR)/clb_,$(BUILDS))

# equivalence of the routed netlists with their rtl
pnr-equiv: $(addprefix pnr-equiv-,$(BUILDS))

pnr-equiv-large pnr-equiv-small: pnr-equiv-%: synth-%
	@test -f $(call PNR_RESULTS,$*)/6_final.v || { echo "no routed netlist of clb_$*"; exit 1; }
	$(call eqcheck_run,$*,$(call PNR_RESULTS,$*)/6_final.v,$(SYNTH_DIR)/clb_$*/stages,$(PNR_DIR)/eqcheck_$*)
