# Artvin-HJ build and check targets. Tool commands come from tools/tools.mk.

SHELL := /bin/bash
.DEFAULT_GOAL := all
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)

RTL_F := rtl/avh.f
SIM_MODELS_F := rtl/avh_macros_sim.f
TOPS := avh_hash_join avh_hash_join_reduced

# The group-by block has a file list of its own
GB_RTL_F := rtl/avh_gb.f
GB_TOPS := avh_group_by

include tools/tools.mk
-include model/model.mk
-include syn/syn.mk
include tools/gatesim.mk
-include layout/layout.mk
-include formal/formal.mk
include dv/coverage.mk
include scripts/mutants/mutants.mk

.PHONY: all lint lint-verilator lint-slang elab test test-quick perf-extra ci

all: lint elab test

# LINT
# One target per tool and top, so that make -j runs them side by side. Each
# prints its log when it ends.
LINT_VERILATOR := $(TOPS:%=lint-verilator-%)
LINT_SLANG := $(TOPS:%=lint-slang-%)

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

lint: lint-verilator lint-slang

lint-verilator: $(LINT_VERILATOR)

lint-slang: $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall -Wno-fatal --top-module $* -F $(RTL_F) -F $(SIM_MODELS_F) \
	  rtl/avh_lint.vlt >$(BUILD)/lint/$*.log 2>&1; status=$$?; \
	echo "verilator lint $*"; cat $(BUILD)/lint/$*.log; \
	if [ $$status -ne 0 ] || grep -qE '%(Warning|Error)' $(BUILD)/lint/$*.log; then exit 1; fi

$(LINT_SLANG): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@slang --top $* -F $(RTL_F) -F $(SIM_MODELS_F) --error-limit=0 >$(BUILD)/lint/slang-$*.log 2>&1; \
	status=$$?; echo "slang $*"; cat $(BUILD)/lint/slang-$*.log; exit $$status

# The radix partitioner has its package only, checked on its own
RP_PKG := rtl/avh_pkg.sv rtl/avh_rp_pkg.sv

.PHONY: lint-verilator-rp-pkg lint-slang-rp-pkg

lint-verilator: lint-verilator-rp-pkg

lint-slang: lint-slang-rp-pkg

lint-verilator-rp-pkg:
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall -Wno-fatal rtl/avh_lint.vlt $(RP_PKG) >$(BUILD)/lint/rp-pkg.log 2>&1; \
	status=$$?; echo "verilator lint avh_rp_pkg"; cat $(BUILD)/lint/rp-pkg.log; \
	if [ $$status -ne 0 ] || grep -qE '%(Warning|Error)' $(BUILD)/lint/rp-pkg.log; then exit 1; fi

lint-slang-rp-pkg:
	@mkdir -p $(BUILD)/lint
	@slang -Wno-missing-top --error-limit=0 $(RP_PKG) >$(BUILD)/lint/slang-rp-pkg.log 2>&1; \
	status=$$?; echo "slang avh_rp_pkg"; cat $(BUILD)/lint/slang-rp-pkg.log; \
	if [ $$status -ne 0 ] || grep -qE ': (warning|error):' $(BUILD)/lint/slang-rp-pkg.log; then exit 1; fi

# ELABORATION CHECK (latches, loops, undriven and multiply driven nets)
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(ELAB_CHECK) || exit 1; \
	done

# GROUP-BY BLOCK
LINT_GB_VERILATOR := $(GB_TOPS:%=lint-verilator-gb-%)
LINT_GB_SLANG := $(GB_TOPS:%=lint-slang-gb-%)

.PHONY: $(LINT_GB_VERILATOR) $(LINT_GB_SLANG) elab-gb

lint-verilator: $(LINT_GB_VERILATOR)

lint-slang: $(LINT_GB_SLANG)

elab: elab-gb

$(LINT_GB_VERILATOR): lint-verilator-gb-%:
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall -Wno-fatal --top-module $* -F $(GB_RTL_F) -F $(SIM_MODELS_F) \
	  rtl/avh_lint.vlt >$(BUILD)/lint/$*.log 2>&1; status=$$?; \
	echo "verilator lint $*"; cat $(BUILD)/lint/$*.log; \
	if [ $$status -ne 0 ] || grep -qE '%(Warning|Error)' $(BUILD)/lint/$*.log; then exit 1; fi

$(LINT_GB_SLANG): lint-slang-gb-%:
	@mkdir -p $(BUILD)/lint
	@slang --top $* -F $(GB_RTL_F) -F $(SIM_MODELS_F) --error-limit=0 >$(BUILD)/lint/slang-$*.log 2>&1; \
	status=$$?; echo "slang $*"; cat $(BUILD)/lint/slang-$*.log; exit $$status

elab-gb:
	@mkdir -p $(BUILD)/elab
	@for top in $(GB_TOPS); do \
	  echo "elab $$top"; \
	  $(call ELAB_CHECK,$(GB_RTL_F),$$top) || exit 1; \
	done

# TESTS
# Each line of the list runs once, in the simulator or in the coverage build
# (dv/coverage.mk), as dv/regress.py decides from its fields. A run in the
# coverage build is a test like any other and leaves its coverage data for
# make coverage. The pool starts the longest work first, by the CPU times
# recorded in $(BUILD)/test, else the tests matching TEST_FIRST in that order.
# The tests of one configuration share a compile cache in SIM_CACHE and one
# coverage build in COV_BUILDS, whose folder names change with every source
# file, so a rerun on unchanged sources compiles nothing.
TEST_FIRST ?= perf_ input_pressure build_stop_offsets gb_stress stress_random bloom_anti_flood error_random stop_offsets probe_err_count abort_sweep \
  bloom_stale abort_ready_low hot_key reset_phases
# The tests matching TEST_LONG run with SIM_TEMPLATE_LONG.
TEST_LONG ?= ^perf_
# Throughput tests keep their stated sizes and run in the simulator
TEST_THROUGHPUT ?= ^perf_
SIM_CACHE ?= $(BUILD)/sim-cache
# SIM=poppy or SIM=verilator runs every selected test in that one simulator
SIM ?=
# TEST_WITH=formal adds every proof of make formal to the pool, one core each
TEST_WITH ?=
TEST_TASKS = $(if $(filter formal,$(TEST_WITH)),$(foreach run,$(FORMAL_RUNS), \
  --task 'formal.$(run)=$(MAKE) --no-print-directory -f $(ROOT)/Makefile formal-$(run) BUILD=$(BUILD)'))
REGRESS = python3 dv/regress.py --list dv/tests/regress.list --out $(BUILD)/test \
  --jobs $(JOBS) --template '$(SIM_TEMPLATE)' --first '$(TEST_FIRST)' --cache $(SIM_CACHE) \
  --long '$(TEST_LONG)' --long-template '$(SIM_TEMPLATE_LONG)' --throughput '$(TEST_THROUGHPUT)' \
  --randinit-template '$(call SIM_RANDOM_INIT,{module},{seed})' \
  --vbuild-template '$(COV_BUILD_TEMPLATE)' --vrun-template '$(COV_RUN_TEMPLATE)' --vbuilds $(COV_BUILDS) \
  --vbuild-jobs $(COV_BUILD_JOBS) $(if $(COV_BUILD_EXTRA),--vbuild-extra '$(COV_BUILD_EXTRA)') \
  $(if $(SIM),--sim $(SIM))

test:
	@mkdir -p $(BUILD)/test
	$(REGRESS) $(TEST_TASKS)

test-quick:
	@mkdir -p $(BUILD)/test
	$(REGRESS) --only '$(ONLY)'

# Throughput runs without a target, outside CI
perf-extra:
	@mkdir -p $(BUILD)/test
	$(subst dv/tests/regress.list,dv/tests/extra.list,$(REGRESS))

ci: lint elab test
