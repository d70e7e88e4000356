# Artvin-HJ build and check targets. Tool commands come from tools/tools.mk.

SHELL := /bin/bash
.DEFAULT_GOAL := all
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)

RTL_F := rtl/avh.f
SIM_MODELS_F := rtl/avh_macros_sim.f
TOPS := avh_hash_join avh_hash_join_reduced

include tools/tools.mk
-include model/model.mk
-include syn/syn.mk
include tools/gatesim.mk
-include layout/layout.mk
-include formal/formal.mk
include dv/coverage.mk
include scripts/mutants/mutants.mk

.PHONY: all lint lint-verilator lint-slang elab test test-quick ci

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@for top in $(TOPS); do \
	  echo "verilator lint $$top"; \
	  verilator --lint-only -Wall -Wno-fatal --top-module $$top -F $(RTL_F) -F $(SIM_MODELS_F) \
	    rtl/avh_lint.vlt >$(BUILD)/lint/$$top.log 2>&1; status=$$?; \
	  cat $(BUILD)/lint/$$top.log; \
	  if [ $$status -ne 0 ] || grep -qE '%(Warning|Error)' $(BUILD)/lint/$$top.log; then exit 1; fi; \
	done

lint-slang:
	@for top in $(TOPS); do \
	  echo "slang $$top"; \
	  slang --top $$top -F $(RTL_F) -F $(SIM_MODELS_F) --error-limit=0 || exit 1; \
	done

# ELABORATION CHECK (latches, loops, undriven and multiply driven nets)
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(ELAB_CHECK) || exit 1; \
	done

# TESTS
# The tests matching TEST_FIRST start first, in that order, because they run
# longest.
TEST_FIRST ?= perf_ stress_random bloom_anti_flood error_random abort_sweep abort_ready_low

test:
	@mkdir -p $(BUILD)/test
	python3 dv/regress.py --list dv/tests/regress.list --out $(BUILD)/test \
	  --jobs $(JOBS) --template '$(SIM_TEMPLATE)' --first '$(TEST_FIRST)' \
	  --randinit-template '$(call SIM_RANDOM_INIT,{module},{seed})'

test-quick:
	@mkdir -p $(BUILD)/test
	python3 dv/regress.py --list dv/tests/regress.list --out $(BUILD)/test \
	  --jobs $(JOBS) --template '$(SIM_TEMPLATE)' --only '$(ONLY)' --first '$(TEST_FIRST)' \
	  --randinit-template '$(call SIM_RANDOM_INIT,{module},{seed})'

ci: lint elab test
