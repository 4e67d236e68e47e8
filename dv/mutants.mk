# mutation testing, included from the Makefile and run from the repository root
MUTANTS_DIR := $(BUILD_DIR)/mutants
MUTANTS_TIMEOUT ?= 120
# Compiles get a longer limit than runs because every job starts at once and a compile
# that runs out of time fails the target.
MUTANTS_COMPILE_TIMEOUT ?= 600

MUTANTS_ARGS = --out $(MUTANTS_DIR) --jobs $(NPROC) --timeout $(MUTANTS_TIMEOUT) \
	--compile-timeout $(MUTANTS_COMPILE_TIMEOUT) $(BENCHES) \
	--sim-compile '$(SIM_COMPILE_TEMPLATE)' --sim-run '$(SIM_RUN_TEMPLATE)' \
	--random-state '$(sim_random_state)' \
	$(foreach unit,$(UNITS),--unit $(unit) $(call unit_list,$(unit)) $(call unit_top,$(unit)) \
		'$(call unit_sim,$(unit))')

# rows whose equivalence is proved rather than waived, each with dv/equivalence/ID.eqy
MUTANTS_PROOFS := m08

.PHONY: mutants mutants-hand mutants-proofs

# the drawn rows and the hand-chosen ones, each against the test named in its row
mutants: mutants-proofs
	python3 scripts/mutants.py run $(MUTANTS_ARGS) $(MUTANTS_EXTRA)

mutants-hand:
	python3 scripts/mutants.py run --table hand $(MUTANTS_ARGS) $(MUTANTS_EXTRA)

mutants-proofs:
	@set -e; for id in $(MUTANTS_PROOFS); do \
		python3 scripts/mutants.py apply $$id build/equivalence/$$id; \
		if eqy -f -j $(NPROC) -d build/equivalence/$$id/proof dv/equivalence/$$id.eqy \
			> build/equivalence/$$id.log 2>&1; then \
			echo "EQUIVALENT $$id, proved by dv/equivalence/$$id.eqy"; \
		else \
			tail -5 build/equivalence/$$id.log; echo "FAIL  $$id not proved equivalent"; exit 1; \
		fi; \
	done
