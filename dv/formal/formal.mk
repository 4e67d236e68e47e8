FORMAL_DIR := build/formal
# the longest proofs come first, so that each starts in a free slot at once
FORMAL_TASKS := access.apb_progress access.tap_progress clock.prove \
	access.apb access.tap access.apb_data access.tap_data \
	access.apb_cover access.tap_cover sequencer.prove sequencer.cover
FORMAL_BENCHES := access clock sequencer

.PHONY: formal formal-proofs formal-sims

# every proof and bench runs even when an earlier one fails, side by side,
# because each proof engine runs on one core
FORMAL_JOBS ?= $(NPROC)

formal:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(FORMAL_JOBS) formal-proofs formal-sims

formal-proofs: $(addprefix formal-proof-,$(FORMAL_TASKS))

formal-sims: $(addprefix formal-sim-,$(FORMAL_BENCHES))

# sby returns non-zero on a failed, unknown or unfinished proof
formal-proof-%:
	@mkdir -p $(FORMAL_DIR)
	sby -f -d $(FORMAL_DIR)/$(subst .,_,$*) dv/formal/$(firstword $(subst ., ,$*)).sby $(lastword $(subst ., ,$*))

formal-sim-%:
	@mkdir -p $(FORMAL_DIR)
	$(call sim_unit,dv/formal/tb_formal_$*.f,tb_formal_$*,$(SIM_ERRORS_C))
