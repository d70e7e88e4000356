# ONE-LINE RTL FAULTS
# Each mutant of mutants.tsv is applied to a copy of the tree and run against
# its catching tests. A survivor that is not waived, a build error or a
# time-out fails the target.
.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	python3 scripts/mutants/run_all.py --out $(BUILD)/mutants --jobs $(JOBS) \
	  --template '$(SIM_TEMPLATE)' --elab-template '$(SIM_ELAB_TEMPLATE)'
