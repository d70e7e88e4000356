# LINE AND BRANCH COVERAGE
# One Verilator build of the top per configuration runs every functional test
# of the regression list, and every unit testbench runs from its own build.
# The merged data is reported for the RTL only and fails under COV_GOAL.

COV_DIR := $(BUILD)/coverage
COV_GOAL ?= 90
COV_SKIP ?= perf_
# A run that hangs stops here, well before its cycle watchdog at -O0, and fails
COV_TIMEOUT ?= 900
COV_WAIVERS := dv/coverage_waivers.txt
COV_PLAN := doc/verification.rst
COV_POINTS := dv/tb/avh_tb_cover.sv
COV_REPORT := python3 dv/coverage_report.py

# --coverage-line gives block points (type line) and if/else and ?: arm points
# (type branch). Toggle coverage stays off, so --coverage-underscore has
# nothing to add. The generated C++ is compiled at -O0, because at -Os the
# top takes ten times as long to compile as all its tests take to run.
COV_VERILATOR := verilator --binary --timing --assert -Wno-fatal \
  --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0 -j $(JOBS) -o Vsim

# UNIT RUNS
# LIST:OPTIONS:PLUSARGS, with OPTIONS (Verilator) and PLUSARGS comma
# separated and '-' for none. Every other dv/unit/*/tb_*.f runs once as is.
COV_UNIT_RUNS := \
  dv/unit/build_engine/tb_build_engine.f:-DTB_SMALL_TABLE:- \
  dv/unit/collector/tb_result_collector.f:-DTB_TWO_CHANNELS:- \
  dv/unit/control/tb_control.f:-:short \
  dv/unit/probe_engine/tb_probe_engine.f:-DPROBE_SMALL:-

COV_UNIT_LISTS := $(sort $(wildcard dv/unit/*/tb_*.f))
COV_UNIT_ALL := $(filter-out dv/unit/control/tb_control.f:-:-, \
  $(addsuffix :-:-,$(COV_UNIT_LISTS))) $(COV_UNIT_RUNS)

# A list whose paths are not relative to its own folder is read from the
# repository root.
COV_LIST_OPTION = first=$$(grep -v -E '^\s*([-+\#]|$$)' $$list | head -n 1); \
  if [ -e "$$(dirname $$list)/$$first" ]; then lopt=-F; else lopt=-f; fi

COV_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

.PHONY: coverage coverage-build coverage-run coverage-merge

coverage:
	@start=$$(date +%s); status=0; \
	$(COV_MAKE) coverage-build || status=1; \
	$(COV_MAKE) coverage-run || status=1; \
	$(COV_MAKE) coverage-merge || status=1; \
	echo "coverage wall time $$(( $$(date +%s) - start )) s"; exit $$status

# BUILDS
# A failed build is reported and leaves its runs to fail, so the other
# builds still run.
coverage-build:
	@mkdir -p $(COV_DIR); rm -f $(COV_DIR)/units.txt; status=0; \
	for variant in default reduced; do \
	  define=; [ $$variant = reduced ] && define=-DAVH_REDUCED; \
	  echo "coverage build tb_top $$variant"; rm -f $(COV_DIR)/top-$$variant/Vsim; \
	  $(COV_VERILATOR) $$define --top-module tb_top -F dv/tb/tb.f \
	    --Mdir $(COV_DIR)/top-$$variant >$(COV_DIR)/build-top-$$variant.log 2>&1 \
	    || { status=1; echo "FAIL  build tb_top $$variant: $(COV_DIR)/build-top-$$variant.log"; }; \
	done; \
	for run in $(COV_UNIT_ALL); do \
	  IFS=: read -r list options plusargs <<<"$$run"; \
	  top=$$(basename $$list .f); tag=$$top; \
	  [ "$$options" = - ] || tag=$${top}_$$(echo "$$options" | sed 's/-D//g' | tr -cs 'A-Za-z0-9' '_' | sed 's/^_//;s/_$$//'); \
	  [ "$$options" = - ] && options=; \
	  [ "$$plusargs" = - ] && plusargs=; \
	  echo "unit.$$tag $(COV_DIR)/unit-$$tag/Vsim - - +seed=1 $$(sed 's/\([^,]\+\)/+\1/g;s/,/ /g' <<<"$$plusargs")" \
	    >>$(COV_DIR)/units.txt; \
	  echo "coverage build $$tag"; rm -f $(COV_DIR)/unit-$$tag/Vsim; \
	  [ -f "$$list" ] || { status=1; echo "FAIL  build $$tag: no file list $$list"; continue; }; \
	  $(COV_LIST_OPTION); \
	  $(COV_VERILATOR) $${options//,/ } --top-module $$top $$lopt $$list \
	    --Mdir $(COV_DIR)/unit-$$tag >$(COV_DIR)/build-$$tag.log 2>&1 \
	    || { status=1; echo "FAIL  build $$tag: $(COV_DIR)/build-$$tag.log"; }; \
	done; exit $$status

# RUNS
# One line per run: tag, binary, PASS name ('-' for any), known or '-', plusargs
coverage-run:
	@rm -rf $(COV_DIR)/run; mkdir -p $(COV_DIR)/run
	@$(COV_REPORT) tests dv/tests/regress.list --skip '$(COV_SKIP)' >$(COV_DIR)/top-runs.txt
	@while read -r variant name pass seed known args; do \
	  echo "top-$$variant.$$name $(COV_DIR)/top-$$variant/Vsim $$pass $$known $$args +SEED=$$seed +verilator+seed+$$seed"; \
	done <$(COV_DIR)/top-runs.txt >$(COV_DIR)/runs.txt
	@cat $(COV_DIR)/units.txt >>$(COV_DIR)/runs.txt
	@tr '\n' '\0' <$(COV_DIR)/runs.txt | xargs -0 -n 1 -P $(JOBS) bash -c ' \
	  set -- $$1; tag=$$1; binary=$$2; name=$$3; known=$$4; shift 4; \
	  folder=$(COV_DIR)/run/$$tag; mkdir -p $$folder; start=$$(date +%s); \
	  if [ ! -x $$binary ]; then echo "FAIL  $$tag: not built"; exit 0; fi; \
	  (cd $$folder && timeout $(COV_TIMEOUT) $$binary "$$@" +verilator+coverage+file+coverage.dat >run.log 2>&1); \
	  elapsed=$$(( $$(date +%s) - start )); \
	  pattern="^PASS "; [ "$$name" = - ] || pattern="^PASS $$name\b"; \
	  if grep -q "$$pattern" $$folder/run.log && [ -s $$folder/coverage.dat ]; then echo "PASS  $$tag ($$elapsed s)"; \
	  elif [ "$$known" = known ]; then echo "KNOWN $$tag ($$elapsed s)"; \
	  else echo "FAIL  $$tag ($$elapsed s): $$folder/run.log"; fi' _ | tee $(COV_DIR)/runs.log
	@echo "$$(grep -c '^PASS' $(COV_DIR)/runs.log) passed, $$(grep -c '^FAIL' $(COV_DIR)/runs.log) failed"
	@! grep -q '^FAIL' $(COV_DIR)/runs.log

# MERGE AND REPORT
# Only passing runs count.
coverage-merge:
	@rm -f $(COV_DIR)/merged.dat; rm -rf $(COV_DIR)/annotate
	@data=$$(awk '/^PASS/ { print "$(COV_DIR)/run/" $$2 "/coverage.dat" }' $(COV_DIR)/runs.log | sort); \
	[ -n "$$data" ] || { echo "FAIL  no coverage data"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$data
	@verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat >/dev/null
	@$(COV_REPORT) report $(COV_DIR)/merged.dat --waivers $(COV_WAIVERS) --goal $(COV_GOAL) \
	  --plan $(COV_PLAN) --points $(COV_POINTS) \
	  | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
