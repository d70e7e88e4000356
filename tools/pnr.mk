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

# $(call PNR_EQUIV,TOP,FILELIST,NETLIST,OUTDIR,SYNDIR)
# Proves the routed NETLIST against the RTL in FILELIST in two steps, both
# with the checker's default rules: the synthesized netlist of SYNDIR against
# the RTL (EQUIV, with the reset synchronizer proved as a module of its own),
# then the routed netlist against the synthesized one. The jobs and logs are
# written in OUTDIR. Only a proof (exit 0) of every step passes.
PNR_EQUIV = $(call EQUIV,$(1),$(2),$(5)) && \
  PNR_EQUIV_JOB_EXTRA='$(PNR_EQUIV_JOB_EXTRA)' \
  bash $(PNR_TOOLS_HOME)/pnr_equiv.sh $(1) $(5)/netlist.v $(3) $(4) $(SYNTH_LIBS)
