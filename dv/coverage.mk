# LINE AND BRANCH COVERAGE
# The functional tests of the list run in Verilator builds with line and
# branch coverage and assertions on, as part of make test (see dv/regress.py
# for which tests go there). make coverage runs any of them that has not
# passed on the current build, merges the data of each block and reports the
# block's RTL, failing under COV_GOAL.

COV_DIR := $(BUILD)/coverage
COV_BUILDS ?= $(BUILD)/cov-build
COV_GOAL ?= 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_PLAN := doc/verification.rst
COV_REPORT := python3 dv/coverage_report.py

# BLOCKS
# Name, RTL file list, cover module and the section of the plan with its
# cover points
COV_BLOCKS := hash_join group_by
COV_FILES_hash_join := $(RTL_F)
COV_POINTS_hash_join := dv/tb/avh_tb_cover.sv
COV_SECTION_hash_join := Cover points
COV_FILES_group_by := $(GB_RTL_F)
COV_POINTS_group_by := dv/gb/avh_gb_tb_cover.sv
COV_SECTION_group_by := Group-by cover points

# BUILD AND RUN
# --coverage-line gives block points (type line) and if/else and ?: arm points
# (type branch). Toggle coverage stays off, so --coverage-underscore has
# nothing to add. Line and branch points do not depend on the C++
# optimization level.
# The hot code is compiled at -O1 and the constructors and initial code at
# -O0. On the probe engine bench -O1 ran six times as fast as -O0 for 1.3
# times the compile time, and -O2 gained another 5% for 1.75 times. The
# functions are split at 1,000 statements, because above -O0 gcc takes far
# longer on the unsplit evaluation functions of the top (four times at -O2).
# The runtime library is compiled at -O2, because every assertion calls its
# assertion-control lookup each cycle. In three pairs of hot_key runs on a
# loaded machine it took 29.0, 48.4 and 46.6 s of CPU time, against 32.6,
# 53.7 and 48.1 s with the default -Os.
# A top-level build compiles with COV_BUILD_JOBS processes and takes as many
# cores of the pool, a unit build with one.
# Every build compiles the same Verilator runtime files, so with ccache
# installed the builds of one run compile them once.
COV_BUILD_JOBS ?= 4
export CCACHE_DIR ?= $(BUILD)/ccache
COV_OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),-MAKEFLAGS OBJCACHE=ccache)
COV_VERILATOR := verilator --binary --timing --assert -Wno-fatal \
  --coverage-line --coverage-user --output-split-cfuncs 1000 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 $(COV_OBJCACHE) -o Vsim
# The aggregation engine bench compiles at -O0 throughout. Its test program
# becomes one coroutine of about 96,000 lines, which gcc took 356 s to compile
# at -O1 and 30 s at -O0. Both of its builds then took 163 s of CPU time
# together, where one had taken 359 s to 437 s, and its 19 tests 57 s.
COV_BUILD_EXTRA ?= ^tb_gb_agg_engine$$=-MAKEFLAGS OPT_FAST=-O0
COV_BUILD_TEMPLATE = $(COV_VERILATOR) -j {jobs} --top-module {top} {flist} {defines} {params} {extra} \
  --Mdir {folder}
COV_RUN_TEMPLATE = {binary} {args} +verilator+seed+{seed} +verilator+coverage+file+coverage.dat

.PHONY: coverage coverage-run coverage-merge

coverage:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-run || status=1; ran=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-merge || status=1; \
	echo "coverage wall time $$(( $$(date +%s) - start )) s (runs $$(( ran - start )) s)"; exit $$status

# The runs of make test are kept, so after a full make test this only merges.
# ONLY (a name pattern) limits the runs, and COV_BLOCKS=group_by then limits
# the merge to the block they count for.
coverage-run:
	@mkdir -p $(BUILD)/test
	$(REGRESS) --select-sim verilator --missing --manifest $(COV_DIR)/runs.txt $(if $(ONLY),--only '$(ONLY)')

# MERGE AND REPORT
# Only passing runs count, each for its own block. A shared module is
# reported in each block that uses it, from that block's runs alone.
coverage-merge:
	@mkdir -p $(COV_DIR); status=0; \
	for block in $(COV_BLOCKS); do \
	  case $$block in \
	    hash_join) files=$(COV_FILES_hash_join); points=$(COV_POINTS_hash_join); section='$(COV_SECTION_hash_join)';; \
	    group_by) files=$(COV_FILES_group_by); points=$(COV_POINTS_group_by); section='$(COV_SECTION_group_by)';; \
	  esac; \
	  rm -f $(COV_DIR)/$$block.dat; rm -rf $(COV_DIR)/annotate-$$block; \
	  data=$$(awk -v block=$$block '$$2 == block && $$3 == "PASS" { print "$(BUILD)/test/" $$1 "/coverage.dat" }' \
	    $(COV_DIR)/runs.txt 2>/dev/null); \
	  echo "=== $$block: $$(echo $$data | wc -w) runs"; \
	  if [ -z "$$data" ]; then echo "FAIL  $$block: no coverage data"; status=1; continue; fi; \
	  verilator_coverage --write $(COV_DIR)/$$block.dat $$data || { status=1; continue; }; \
	  verilator_coverage --annotate $(COV_DIR)/annotate-$$block --annotate-min 1 $(COV_DIR)/$$block.dat >/dev/null; \
	  $(COV_REPORT) report $(COV_DIR)/$$block.dat --block $$block --files $$files --waivers $(COV_WAIVERS) \
	    --goal $(COV_GOAL) --plan $(COV_PLAN) --section "$$section" --points $$points \
	    >$(COV_DIR)/report-$$block.txt; code=$$?; cat $(COV_DIR)/report-$$block.txt; \
	  [ $$code -eq 0 ] || status=1; \
	done; \
	$(COV_REPORT) stale $(COV_WAIVERS) $(COV_DIR)/report-*.txt || status=1; \
	exit $$status
