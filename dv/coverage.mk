# LINE AND BRANCH COVERAGE
# One Verilator build of the top per configuration runs every functional test
# of the regression list, and every unit testbench runs from its own build.
# The merged data is reported for the RTL only and fails under COV_GOAL.

COV_DIR := $(BUILD)/coverage
COV_GOAL ?= 90
# The throughput tests stay out. Each takes 200 to 460 s of CPU time in this
# build, which would add about five minutes to the target on eight cores.
COV_SKIP ?= perf_
# A run that hangs stops here and fails. The longest functional runs
# (stop_offsets, stress_random) take several minutes of CPU time in this build,
# so the limit leaves room for a machine shared with other jobs.
COV_TIMEOUT ?= 1500
COV_WAIVERS := dv/coverage_waivers.txt
COV_PLAN := doc/verification.rst
COV_POINTS := dv/tb/avh_tb_cover.sv
COV_REPORT := python3 dv/coverage_report.py

# Runs matching these patterns start first, in this order, so the longest
# ones do not finish alone at the end of the pool
COV_FIRST ?= perf_ stop_offsets probe_err_count stress_random bloom_anti_flood error_random abort_sweep

# Builds at a time. The two top builds compile with JOBS processes each and
# the unit builds with two.
COV_BUILD_PARALLEL ?= 4
COV_UNIT_JOBS ?= 2

# --coverage-line gives block points (type line) and if/else and ?: arm points
# (type branch). Toggle coverage stays off, so --coverage-underscore has
# nothing to add. Line and branch points do not depend on the C++
# optimization level.
# The hot code is compiled at -O1 and the constructors and initial code at
# -O0. On the probe engine bench -O1 ran six times as fast as -O0 for 1.3
# times the compile time, and -O2 gained another 5% for 1.75 times. The
# functions are split at 1,000 statements, because above -O0 gcc takes far
# longer on the unsplit evaluation functions of the top (four times at -O2).
COV_VERILATOR := verilator --binary --timing --assert -Wno-fatal \
  --coverage-line --coverage-user --output-split-cfuncs 1000 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -o Vsim

# UNIT RUNS
# LIST:OPTIONS:PLUSARGS, with OPTIONS (Verilator) and PLUSARGS comma
# separated and '-' for none. Every other dv/unit/*/tb_*.f runs once as is.
COV_UNIT_RUNS := \
  dv/unit/build_engine/tb_build_engine.f:-DTB_SMALL_TABLE:- \
  dv/unit/collector/tb_result_collector.f:-DTB_TWO_CHANNELS:- \
  dv/unit/control/tb_control.f:-:short \
  dv/unit/probe_engine/tb_probe_engine.f:-DPROBE_SMALL:-

# The group-by's unit benches stay out until the block's own coverage run is
# set up with its top-level tests
COV_UNIT_LISTS := $(sort $(filter-out dv/unit/gb_%,$(wildcard dv/unit/*/tb_*.f)))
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
	$(COV_MAKE) coverage-build || status=1; built=$$(date +%s); \
	$(COV_MAKE) coverage-run || status=1; ran=$$(date +%s); \
	$(COV_MAKE) coverage-merge || status=1; \
	echo "coverage wall time $$(( $$(date +%s) - start )) s (builds $$(( built - start )) s," \
	  "runs $$(( ran - built )) s)"; exit $$status

# BUILDS
# One line per build: tag, make jobs, Verilator options. The top builds go
# first because they take longest. A failed build is reported and leaves its
# runs to fail, so the other builds still run.
coverage-build:
	@mkdir -p $(COV_DIR); rm -f $(COV_DIR)/units.txt $(COV_DIR)/builds.txt; status=0; \
	for variant in default reduced; do \
	  define=; [ $$variant = reduced ] && define=-DAVH_REDUCED; \
	  echo "top-$$variant $(JOBS) $$define --top-module tb_top -F dv/tb/tb.f" >>$(COV_DIR)/builds.txt; \
	done; \
	for run in $(COV_UNIT_ALL); do \
	  IFS=: read -r list options plusargs <<<"$$run"; \
	  top=$$(basename $$list .f); tag=$$top; \
	  [ "$$options" = - ] || tag=$${top}_$$(echo "$$options" | sed 's/-D//g' | tr -cs 'A-Za-z0-9' '_' | sed 's/^_//;s/_$$//'); \
	  [ "$$options" = - ] && options=; \
	  [ "$$plusargs" = - ] && plusargs=; \
	  echo "unit.$$tag $(COV_DIR)/unit-$$tag/Vsim - - +seed=1 $$(sed 's/\([^,]\+\)/+\1/g;s/,/ /g' <<<"$$plusargs")" \
	    >>$(COV_DIR)/units.txt; \
	  rm -f $(COV_DIR)/unit-$$tag/Vsim; \
	  [ -f "$$list" ] || { status=1; echo "FAIL  build $$tag: no file list $$list"; continue; }; \
	  $(COV_LIST_OPTION); \
	  echo "unit-$$tag $(COV_UNIT_JOBS) $${options//,/ } --top-module $$top $$lopt $$list" >>$(COV_DIR)/builds.txt; \
	done; \
	tr '\n' '\0' <$(COV_DIR)/builds.txt | xargs -0 -n 1 -P $(COV_BUILD_PARALLEL) bash -c ' \
	  set -- $$1; tag=$$1; jobs=$$2; shift 2; start=$$(date +%s); \
	  rm -f $(COV_DIR)/$$tag/Vsim; \
	  if $(COV_VERILATOR) -j $$jobs "$$@" --Mdir $(COV_DIR)/$$tag >$(COV_DIR)/build-$$tag.log 2>&1; then \
	    echo "built $$tag ($$(( $$(date +%s) - start )) s)"; \
	  else echo "FAIL  build $$tag ($$(( $$(date +%s) - start )) s): $(COV_DIR)/build-$$tag.log"; exit 1; fi' _ \
	  || status=1; \
	exit $$status

# RUNS
# One line per run: tag, binary, PASS name ('-' for any), known or '-', plusargs.
# The pool takes the runs matching COV_FIRST first.
coverage-run:
	@rm -rf $(COV_DIR)/run; mkdir -p $(COV_DIR)/run
	@$(COV_REPORT) tests dv/tests/regress.list --skip '$(COV_SKIP)' >$(COV_DIR)/top-runs.txt
	@while read -r variant name pass seed known args; do \
	  echo "top-$$variant.$$name $(COV_DIR)/top-$$variant/Vsim $$pass $$known $$args +SEED=$$seed +verilator+seed+$$seed"; \
	done <$(COV_DIR)/top-runs.txt >$(COV_DIR)/runs.txt
	@cat $(COV_DIR)/units.txt >>$(COV_DIR)/runs.txt
	@awk -v first='$(COV_FIRST)' 'BEGIN { count = split(first, patterns, " ") } \
	  { rank = count + 1; for (i = count; i >= 1; i--) if ($$1 ~ patterns[i]) rank = i; \
	    print rank, NR, $$0 }' $(COV_DIR)/runs.txt | sort -n -k 1,1 -k 2,2 | cut -d ' ' -f 3- \
	  >$(COV_DIR)/runs-ordered.txt
	@tr '\n' '\0' <$(COV_DIR)/runs-ordered.txt | xargs -0 -n 1 -P $(JOBS) bash -c ' \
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
