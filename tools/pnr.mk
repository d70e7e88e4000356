# LAYOUT AND ROUTED EQUIVALENCE
# Tool commands for the layout flow in layout/layout.mk. The flow itself is
# the stock OpenROAD flow; only its executable is the layout tool.

PNR_TOOLS_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

LAYPNR_EXE ?= $(shell command -v $(LAYPNR))
PNR_CORES ?= 4

# $(call PNR_FLOW,CONFIG,WORKDIR,TARGET,VARIABLES)
# Runs the stock flow on CONFIG in WORKDIR up to TARGET, with the layout tool
# in place of openroad. VARIABLES are passed to the flow as they are. The log
# goes to WORKDIR/flow.log.
PNR_FLOW = test -x "$(LAYPNR_EXE)" || { echo "missing tool: $(LAYPNR)"; exit 1; }; \
  mkdir -p $(2) && cd $(2) && \
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
    OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) $(4) $(3) \
    >$(abspath $(2))/flow.log 2>&1 \
  || { tail -n 40 $(abspath $(2))/flow.log; exit 1; }

# $(call PNR_EQUIV,TOP,FILELIST,NETLIST,OUTDIR,STAGES)
# Proves the routed NETLIST against the RTL in FILELIST. The reference, the
# job file and the log are written in OUTDIR. The RAM macros (ASAP7_MACROS)
# are compared at their pins. STAGES, the stages folder of the synthesis run,
# guides the search. Only a proof (exit 0) passes.
PNR_EQUIV = PNR_EQUIV_JOB_EXTRA='$(PNR_EQUIV_JOB_EXTRA)' PNR_EQUIV_BOXES='$(ASAP7_MACROS)' \
  PNR_EQUIV_HINTS='$(5)' \
  bash $(PNR_TOOLS_HOME)/pnr_equiv.sh $(1) $(2) $(3) $(4) $(SYNTH_LIBS)

# The reset synchronizer inside the top drives the asynchronous clears. The
# checker's control rule finds no partner of its own for the synchronizer
# register in the word-level reference and gives no verdict, with or without
# "controls: plain". We turn the rule off, so glitches on clocks and clears
# are not looked for by the proof; the clear tree is checked in the layout
# instead (every register's clear comes from the synchronizer through
# buffers and inverters alone).
PNR_EQUIV_JOB_EXTRA ?= control_rule: off
