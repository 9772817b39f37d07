# Capelin-PSN build

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
LOGS := $(BUILD)/logs
GROUND_F := rtl/ground.f
GROUND_TOP := cpn_top_ground
JOBS ?= $(shell nproc)

UNIT_TESTS :=
TOP_TESTS :=
MUTANT_UNITS :=

include tools/tools.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(sort $(wildcard dv/tb/*.mk))
-include $(wildcard model/model.mk)

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(GROUND_TOP) -f $(GROUND_F)

.PHONY: help lint lint-verilator lint-slang elab test mutants mutants-check model synth

help:
	@echo "Targets: lint elab test mutants model synth"

$(LOGS):
	@mkdir -p $@

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator: | $(LOGS)
	@echo "Lint: Verilator -Wall on the ground build"
	$(VERILATOR_LINT) 2>&1 | tee $(LOGS)/lint-verilator.log

lint-slang: | $(LOGS)
	@echo "Lint: slang on the ground build"
	slang --top $(GROUND_TOP) -f $(GROUND_F) 2>&1 | tee $(LOGS)/lint-slang.log

# Read the whole design the way synthesis does
elab: | $(LOGS)
	@echo "Elaboration check of the ground build"
	$(call elab_check,$(GROUND_TOP),$(GROUND_F)) 2>&1 | tee $(LOGS)/elab.log

# Run every unit and top-level test
test: | $(LOGS)
	python3 dv/run_tests.py --jobs $(JOBS) --log-dir $(LOGS) $(UNIT_TESTS) $(TOP_TESTS)

# Apply each listed RTL fault to a copy and run its catching test
mutants: | $(LOGS)
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.csv --jobs $(JOBS) \
	  --units "$(MUTANT_UNITS)"
