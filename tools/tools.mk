# TOOL COMMANDS
# The only place that names the synthesis, layout, simulation and
# equivalence tools. File lists hold one path per word, relative to the
# folder of the list.

TOOLS_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
PYTHON ?= python3

# SIMULATION
# $(call SIM_RUN,FILELIST,TOP,SEED,LOG,DEFINES,PLUSARGS,RANDOM_INIT_MODULE)
# Compiles and runs one test. It passes only with exit status 0 and a line
# starting with PASS in the log. With RANDOM_INIT_MODULE set, every register of
# that module starts from values drawn from SEED.
SIM_RUN = $(POPPY) sim -F $(1) --top $(2) --seed $(3) \
  $(addprefix -D,$(5)) $(addprefix +,$(6)) \
  $(if $(strip $(7)),--two-state=random:$(3) --two-state-module $(strip $(7))) \
  >$(4) 2>&1; status=$$?; cat $(4); \
  test $$status -eq 0 && grep -q '^PASS ' $(4)

# The same run as a template for the regression script, which fills in the
# fields in braces and checks the PASS line itself. The script runs many tests
# at once, so each simulates on SIM_THREADS threads. Poppy's default, eight
# threads on eight cores, took more CPU time and more wall time than one, on a
# machine already busy with other runs.
# Poppy also compiles and writes output on helper threads beside the
# simulation, up to --build-threads of them. The default spent three times the
# CPU time of none on hot_key and abort_sweep. The long throughput runs were
# slower with none than with one, so SIM_TEMPLATE_LONG keeps one.
# {cache} is a folder shared by the tests of one configuration, so that
# they compile it once. The script names it after the sources.
SIM_THREADS ?= 1
SIM_BUILD_THREADS ?= 0
SIM_LONG_BUILD_THREADS ?= 1
SIM_TEMPLATE = $(POPPY) sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
  --cache {cache} -F {flist} --top {top} --seed {seed} {defines} {args} {extra}
SIM_TEMPLATE_LONG = $(POPPY) sim --threads $(SIM_THREADS) --build-threads $(SIM_LONG_BUILD_THREADS) \
  --cache {cache} -F {flist} --top {top} --seed {seed} {defines} {args} {extra}

# Mutant runs end at the first error, because one error already kills the
# mutant.
SIM_MUTANT_TEMPLATE = $(SIM_TEMPLATE) --stop-after-errors 1

# Compile and elaborate only, with the same fields, to tell a build error from
# a failing test.
SIM_ELAB_TEMPLATE = $(POPPY) elab -F {flist} --top {top} {defines} {args}

# $(call SIM_RANDOM_INIT,MODULE,SEED): options that start every register of
# MODULE from values drawn from SEED, for {extra} of the template.
SIM_RANDOM_INIT = --two-state=random:$(2) --two-state-module $(1)

# ELABORATION CHECK
# $(call ELAB_CHECK,FILELIST,TOP,OPTIONS)
# Fails on latches, combinational loops, undriven and multiply driven nets.
# The models in ELAB_MACRO_MODELS are read as given, and the modules in
# ELAB_MACROS stay black boxes. Without arguments it checks $(RTL_F) with the
# top in the shell variable top.
ELAB_CHECK = $(GATESYN) lint --top $(if $(2),$(2),$$top) --rules chip --no-latches \
  $(addprefix --ours ,$(ELAB_MACRO_MODELS)) $(addprefix --blackbox ,$(ELAB_MACROS)) \
  $(3) -F $(if $(1),$(1),$(RTL_F))

# SYNTHESIS
# $(call SYNTH,TOP,FILELIST,SDC,OUTDIR)
# Needs SYNTH_LIBS (standard cells first, macros last), SYNTH_DONT_USE and
# SYNTH_RESET. Modules in SYNTH_KEEP stay modules of their own, with the ports
# of the text. Writes OUTDIR/netlist.v, the reports, the register record
# OUTDIR/registers.tsv and OUTDIR/synth.log.
SYNTH_THREADS ?= $(shell nproc)
SYNTH = mkdir -p $(4) && \
  $(GATESYN) $(TOOLS_HOME)/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) \
  $(SYNTH_RESET) '$(SYNTH_DONT_USE)' '$(SYNTH_KEEP)' $(SYNTH_LIBS) >$(4)/synth.log 2>&1 \
  || { tail -n 30 $(4)/synth.log; exit 1; }

# $(call SYNTH_REPORT,OUTDIR,PATHS)
# Cells, flops, macros by name (SYNTH_MACRO_PATTERN, a regular expression),
# slack and the worst endpoints. Fails on a missing report or an SDC line that
# the synthesis did not apply.
SYNTH_REPORT = $(PYTHON) $(TOOLS_HOME)/synth_report.py $(1) '$(SYNTH_MACRO_PATTERN)' $(2)

# $(call SYNTH_UNITS,OUTDIR,TOP,LIST)
# Cells, flops and macros by unit of the block, and every variable over 4,096
# bits with what it is built from (flops or RAM macros), printed and written to
# OUTDIR/units.rpt. Fails when the counts do not add up to those of the
# synthesis or a name is not understood.
SYNTH_UNITS = $(PYTHON) $(TOOLS_HOME)/synth_units.py $(1) $(2) $(3) $(SYNTH_LIBS)

# EQUIVALENCE
# $(call EQUIV,TOP,FILELIST,OUTDIR) proves OUTDIR/netlist.v of SYNTH against
# the RTL: the top with the modules of SYNTH_KEEP as black boxes, then each of
# these alone, all with the checker's default rules. The macros
# (ASAP7_MACROS) are compared at their pins. Exit 0 only for a proof of every
# part; no answer (2) fails too.
EQUIV = EQUIV_JOB_EXTRA='$(EQUIV_JOB_EXTRA)' EQUIV_BOXES='$(ASAP7_MACROS)' EQUIV_KEEP='$(SYNTH_KEEP)' \
  bash $(TOOLS_HOME)/equiv.sh $(1) $(2) $(3) $(SYNTH_LIBS)

# TOOL PRESENCE
# The simulator and the synthesis reader must exist; a missing tool fails.
.PHONY: tools-check
tools-check:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
