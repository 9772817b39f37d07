# Formal proofs

FORMAL_OUT := $(BUILD)/formal
FORMAL_ONLY ?=

.PHONY: formal

# Run every proof job and mutant equivalence proof: make formal, or
# make formal FORMAL_ONLY="job job.task"
formal: | $(LOGS)
	python3 dv/formal/run_formal.py --jobs $(JOBS) --out $(FORMAL_OUT) \
	  $(if $(strip $(FORMAL_ONLY)),--only "$(FORMAL_ONLY)") 2>&1 | tee $(LOGS)/formal.log
