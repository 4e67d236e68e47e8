include tools/tools.mk

BUILDS := large small
UNITS := sequencer clock_controller access_link access_first
BUILD_DIR := build
NPROC := $(shell nproc)
TEST_TIMEOUT ?= 600
# compiles and whole steps such as make formal, which took 25 minutes beside
# the tests on eight cores
COMPILE_TIMEOUT ?= 3600

PYTHON := .venv/bin/python
LINT_WAIVERS := $(wildcard rtl/lint_waivers.vlt)

MODEL_SOURCES := $(filter-out dv/model/model_selftest.c,$(wildcard dv/model/*.c))
MODEL_DIR := $(BUILD_DIR)/model

# the simulator's own count of failed assertions, which every testbench adds to its verdict
SIM_ERRORS_C := dv/common/sim_errors_vpi.c
SIM_ERRORS_VERILATOR := $(CURDIR)/dv/common/sim_errors_verilator.cpp
MODEL_CFLAGS := -O2 -I dv/model

# every verilator testbench counts line and branch coverage, so that make
# coverage only merges what make test left behind
VERILATOR_BUILD_FLAGS ?= -j $(NPROC) -MAKEFLAGS OPT_FAST=-O1
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal --x-initial unique \
	--coverage-line --coverage-user dv/coverage.vlt $(VERILATOR_BUILD_FLAGS)
VERILATOR_DIR = $(BUILD_DIR)/verilator
TEST_DIR = $(BUILD_DIR)/test
TEST_RESULTS = $(TEST_DIR)/results.txt
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_DATA = $(COVERAGE_DIR)/data

FRAGMENTS := dv/formal/formal.mk dv/mutants.mk tools/synth.mk tools/pnr.mk
-include $(FRAGMENTS)

.PHONY: ci ci-full lint elab test coverage model venv clean tools-present

tools-present:
	@for tool in $(TEAM_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# the other targets run inside the test runner, so that ci ends on one summary
ci: RUNNER_EXTRA = --command lint '$(MAKE) --no-print-directory lint' \
	--command elab '$(MAKE) --no-print-directory elab'
ci: test

# a missing fragment leaves its target without a rule, which fails the run
# The mutants yield the processor to the proofs, whose longest task runs on one core and
# decides when ci-full ends.
ci-full: RUNNER_EXTRA = --command lint '$(MAKE) --no-print-directory lint' \
	--command elab '$(MAKE) --no-print-directory elab' \
	--command formal '$(MAKE) --no-print-directory formal' \
	--command mutants 'nice -n 10 $(MAKE) --no-print-directory mutants' \
	--after coverage '$(MAKE) --no-print-directory coverage'
ci-full: test

# lint
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/clb_$*.f --top-module clb_$*
	slang -q -f rtl/clb_$*.f --top clb_$*

# elaboration checks
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_lint,rtl/clb_$*.f,clb_$*)

# reference model outside a simulator, for its self-test and the python checks
model: $(MODEL_DIR)/libclb_model.so $(MODEL_DIR)/model_selftest

$(MODEL_DIR)/libclb_model.so: $(MODEL_SOURCES) $(wildcard dv/model/*.h)
	@test -n "$(MODEL_SOURCES)" || { echo "no model sources in dv/model"; exit 1; }
	mkdir -p $(MODEL_DIR)
	cc $(MODEL_CFLAGS) -shared -fPIC -o $@ $(MODEL_SOURCES) -lm

$(MODEL_DIR)/model_selftest: dv/model/model_selftest.c $(MODEL_SOURCES) $(wildcard dv/model/*.h)
	mkdir -p $(MODEL_DIR)
	cc $(MODEL_CFLAGS) -o $@ dv/model/model_selftest.c $(MODEL_SOURCES) -lm

# python environment
venv: .venv/installed

.venv/installed: dv/py/requirements.txt
	rm -rf .venv
	python3 -m venv .venv
	.venv/bin/pip install -q --disable-pip-version-check -r dv/py/requirements.txt
	touch $@

# tests
BENCHES := --bench tb dv/tests.list 'dv/tb/tb_{build}.f' tb \
	--bench tb_bsr dv/tests_bsr.list 'dv/tb_bsr/tb_bsr_{build}.f' tb_bsr

SIM_COMPILE_TEMPLATE = $(call sim_compile,$(MODEL_SOURCES) $(SIM_ERRORS_C))
SIM_RUN_TEMPLATE = $(call sim_run,$(MODEL_SOURCES) $(SIM_ERRORS_C))
VERILATOR_COMPILE_TEMPLATE = mkdir -p $(VERILATOR_DIR) && verilator $(VERILATOR_SIM_FLAGS) \
	-Mdir $(VERILATOR_DIR)/{bench}_{build} +incdir+{filedir} -f {filelist} --top-module {top} -o Vtb \
	$(addprefix $(CURDIR)/,$(MODEL_SOURCES)) $(SIM_ERRORS_VERILATOR)
VERILATOR_RUN_TEMPLATE = $(VERILATOR_DIR)/{bench}_{build}/Vtb \
	+verilator+seed+{seed} {random_state} +test={test} {plusargs} \
	+verilator+coverage+file+$(COVERAGE_DATA)/{id}.dat

unit_list = $(firstword $(wildcard dv/unit/$(1)/*.f) dv/unit/$(1)/missing.f)
unit_top = tb_$(1)
# the access link bench runs with frequent requester resets and the random synchronizer delay
UNIT_ARGS_access_link := +clb_sync_random +reset_rate=40 +no_engine_reset
# the first-request bench times each reset with the requester ten times as fast as bist_clk
UNIT_ARGS_access_first := +clb_sync_random

unit_sim = $(call sim_unit,$(call unit_list,$(1)),$(call unit_top,$(1)),$(UNIT_ARGS_$(1)) $(SIM_ERRORS_C))
unit_verilator = mkdir -p $(VERILATOR_DIR) && verilator $(VERILATOR_SIM_FLAGS) \
	-Mdir $(VERILATOR_DIR)/unit_$(1) +incdir+$(dir $(call unit_list,$(1))) -f $(call unit_list,$(1)) \
	--top-module $(call unit_top,$(1)) -o Vunit $(SIM_ERRORS_VERILATOR) \
	&& $(VERILATOR_DIR)/unit_$(1)/Vunit $(UNIT_ARGS_$(1)) +verilator+coverage+file+$(COVERAGE_DATA)/unit_$(1)_verilator.dat

# ONLY=REGEX runs just the runs and checks whose names match, for example ONLY='^lbist/small/'
RUNNER = python3 scripts/run_tests.py --jobs $(NPROC) --timeout $(TEST_TIMEOUT) \
	--compile-timeout $(COMPILE_TIMEOUT) --builds "$(BUILDS)" \
	$(if $(ONLY),--only '$(ONLY)') $(BENCHES)

test:
	-@$(MAKE) --no-print-directory model venv
	@rm -rf $(COVERAGE_DATA) && mkdir -p $(COVERAGE_DATA)
	@$(RUNNER) --out $(TEST_DIR) \
		--simulator sim '$(SIM_COMPILE_TEMPLATE)' '$(SIM_RUN_TEMPLATE)' '$(sim_random_state)' \
		--simulator verilator '$(VERILATOR_COMPILE_TEMPLATE)' '$(VERILATOR_RUN_TEMPLATE)' '+verilator+rand+reset+2' \
		$(foreach unit,$(UNITS),--check unit/$(unit)/sim '$(call unit_sim,$(unit))' \
			--check unit/$(unit)/verilator '$(call unit_verilator,$(unit))') \
		--command model_selftest '$(MODEL_DIR)/model_selftest' \
		--command phase_shifter_table 'python3 scripts/phase_shifter_table.py --check' \
		--check python/galois '$(PYTHON) dv/py/check_galois.py --model $(MODEL_DIR)/libclb_model.so' \
		--check python/decompressor '$(PYTHON) dv/py/check_decompressor.py --model $(MODEL_DIR)/libclb_model.so' \
		--check python/kyupy '$(PYTHON) dv/py/check_kyupy.py --model $(MODEL_DIR)/libclb_model.so --work $(BUILD_DIR)/kyupy' \
		$(RUNNER_EXTRA)

# line and branch coverage of the verilator runs of make test, which runs
# first when it has left no results
coverage: | $(TEST_RESULTS)
	python3 scripts/coverage_report.py --results $(TEST_RESULTS) --data $(COVERAGE_DATA) \
		--out $(COVERAGE_DIR) --exclusions dv/coverage_exclusions.list --goal 90

$(TEST_RESULTS):
	@$(MAKE) --no-print-directory test

clean:
	rm -rf $(BUILD_DIR) .venv
