# ONE-LINE RTL FAULTS
# Each mutant of mutants.tsv is applied to a copy of the tree and run against
# its catching tests. A survivor that is not waived, a build error or a
# time-out fails the target. ONLY picks mutants by ID (a regular expression).
# Mutants caught by the longest tests start first.
MUTANT_FIRST ?= probe_err_count error_random tb_probe_engine tb_build_engine

.PHONY: mutants mutants-equiv
mutants: mutants-equiv
	@mkdir -p $(BUILD)/mutants
	python3 scripts/mutants/run_all.py --out $(BUILD)/mutants --jobs $(JOBS) \
	  --template '$(SIM_MUTANT_TEMPLATE)' --elab-template '$(SIM_ELAB_TEMPLATE)' \
	  --first '$(MUTANT_FIRST)' --only '$(ONLY)'

# Waived mutants proved equivalent to the design, by eqy on the mutated module
# alone, or by SymbiYosys or a Yosys equivalence script with the proof in the
# mutant's own folder
MUTANTS_EQUIV := m18
MUTANTS_PROVED := m27 m44

mutants-equiv:
	@mkdir -p $(BUILD)/mutants/equiv
	@start=$$(date +%s); \
	  for id in $(MUTANTS_EQUIV); do \
	    bash scripts/mutants/equiv.sh $$id $(BUILD)/mutants/equiv || exit 1; \
	  done; \
	  for id in $(MUTANTS_PROVED); do \
	    bash scripts/mutants/prove.sh $$id $(BUILD)/mutants/equiv || exit 1; \
	  done; \
	  echo "mutants-equiv: $(MUTANTS_EQUIV) $(MUTANTS_PROVED) proved equivalent in $$(( $$(date +%s) - start )) s"
