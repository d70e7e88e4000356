# GATE-LEVEL SIMULATION
# Synthesizes the layout-size wrapper with SYNTH, the libraries of syn/syn.mk
# and the synthesis constraints, then runs one top-level test and the reset bench
# from unknown state on the netlist, with the standard cell models of the
# platform and the macro models of rtl/macros. Include it after syn/syn.mk.

GATE_OUT ?= $(BUILD)/gate
GATE_SYN_OUT := $(GATE_OUT)/syn
GATE_NETLIST := $(GATE_SYN_OUT)/netlist.v
GATE_SIM_NETLIST := $(GATE_SYN_OUT)/netlist_sim.v
GATE_TOP := avh_hash_join_layout
GATE_WRAPPER := $(ROOT)/layout/avh_hash_join_layout.sv
GATE_SDC := $(ROOT)/syn/avh.sdc
GATE_TB_F := $(ROOT)/dv/gate/tb_gate.f
GATE_XSTART_F := $(ROOT)/dv/gate/tb_gate_xstart.f
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_SYNTH_THREADS ?= 4
GATE_SIM_THREADS ?= 4
# Plusargs without the plus
GATE_XSTART_ARGS ?=
LAYOUT_TESTS ?= smoke:1 inner_random:2 join_types:3

ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_CELL_MODEL_DIR)/empty.v

# Sources of the netlist, as absolute paths
GATE_RTL := $(addprefix $(ROOT)/rtl/,$(shell sed -e 's|//.*||' -e 's|#.*||' $(ROOT)/$(RTL_F)))

# $(call GATE_SIM,FILELIST,TOP,SEED,LOG,DEFINES,PLUSARGS)
# One run of a testbench around the netlist, four-state from unknown values,
# with the cell models as a library and their timing off. It passes only with
# exit status 0 and a line starting with PASS in the log.
GATE_SIM = start=$$(date +%s); \
  $(POPPY) sim -F $(1) $(GATE_SIM_NETLIST) $(addprefix -v ,$(ASAP7_CELL_MODELS)) -nospecify \
  --threads $(GATE_SIM_THREADS) --top $(2) --seed $(3) -DAVH_GATE \
  $(addprefix -D,$(5)) $(addprefix +,$(6)) >$(4) 2>&1; status=$$?; \
  grep -E '^(ERROR|FATAL|KNOWN|PASS|before reset|checked|irq rises)' $(4) | head -n 40; \
  echo "$(notdir $(patsubst %/,%,$(dir $(4)))): status $$status, $$(( $$(date +%s) - start )) s"; \
  test $$status -eq 0 && grep -q '^PASS ' $(4)

# A missing cell model fails the run
GATE_CHECK_MODELS = test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; \
  for model in $(ASAP7_CELL_MODELS); do test -f $$model || { echo "missing $$model"; exit 1; }; done; \
  test -n "$(filter %_RVT_TT_201020.v,$(ASAP7_CELL_MODELS))" || { echo "no cell models in $(ASAP7_CELL_MODEL_DIR)"; exit 1; }

# SYNTHESIS OF THE LAYOUT WRAPPER
$(GATE_SYN_OUT):
	mkdir -p $@

$(GATE_SYN_OUT)/layout.f: $(ROOT)/$(RTL_F) | $(GATE_SYN_OUT)
	printf '%s\n' $(GATE_RTL) $(GATE_WRAPPER) >$@

$(GATE_NETLIST): $(GATE_RTL) $(GATE_WRAPPER) $(GATE_SDC) $(GATE_SYN_OUT)/layout.f
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done
	rm -f $@
	$(call SYNTH,$(GATE_TOP),$(GATE_SYN_OUT)/layout.f,$(GATE_SDC),$(GATE_SYN_OUT))
	@test -s $@ || { echo "no netlist written"; exit 1; }

.PHONY: gatesim gate-synth gate-netlist gate-test gate-xstart layout-rtl

gate-netlist: SYNTH_THREADS = $(GATE_SYNTH_THREADS)
# The benches read the RTL for its package, which also defines the modules
# that the synthesis kept (SYNTH_KEEP), so the netlist's copies are renamed.
$(GATE_SIM_NETLIST): $(GATE_NETLIST)
	sed $(foreach module,$(SYNTH_KEEP),-e 's/\<$(module)\>/$(module)_netlist/g') $< >$@

gate-netlist: $(GATE_NETLIST) $(GATE_SIM_NETLIST)
	@grep -E '^(cells|registers) ' $(GATE_SYN_OUT)/results.rpt || { echo "no cell count in results.rpt"; exit 1; }

# Full synthesis report of the netlist, with its checks of the constraints
gate-synth: gate-netlist
	$(call SYNTH_REPORT,$(GATE_SYN_OUT),$(SYN_PATHS))

# NETLIST RUNS
gate-test: gate-netlist
	@$(GATE_CHECK_MODELS)
	@mkdir -p $(GATE_OUT)/$(GATE_TEST)
	@cd $(GATE_OUT)/$(GATE_TEST) && \
	  $(call GATE_SIM,$(GATE_TB_F),tb_top,$(GATE_SEED),$(GATE_OUT)/$(GATE_TEST)/run.log,AVH_LAYOUT,TEST=$(GATE_TEST))

gate-xstart: gate-netlist
	@$(GATE_CHECK_MODELS)
	@mkdir -p $(GATE_OUT)/xstart
	@cd $(GATE_OUT)/xstart && \
	  $(call GATE_SIM,$(GATE_XSTART_F),tb_gate_xstart,$(GATE_SEED),$(GATE_OUT)/xstart/run.log,,seed=$(GATE_SEED) $(GATE_XSTART_ARGS))

gatesim: gate-test gate-xstart

# RTL AT THE LAYOUT SIZE
# The top-level tests and the reset bench on the RTL of the netlist's size
layout-rtl:
	@mkdir -p $(GATE_OUT)/rtl
	@failed=0; for entry in $(LAYOUT_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  if { $(call SIM_RUN,$(ROOT)/dv/tb/tb.f,tb_top,$$seed,$(GATE_OUT)/rtl/$$test.log,AVH_LAYOUT,TEST=$$test); } \
	    >/dev/null; then echo "PASS  $$test (layout RTL)"; else echo "FAIL  $$test (layout RTL): $(GATE_OUT)/rtl/$$test.log"; failed=1; fi; \
	done; \
	if { $(call SIM_RUN,$(GATE_XSTART_F),tb_gate_xstart,$(GATE_SEED),$(GATE_OUT)/rtl/xstart.log,,seed=$(GATE_SEED) $(GATE_XSTART_ARGS)); } \
	  >/dev/null; then echo "PASS  tb_gate_xstart (layout RTL)"; else echo "FAIL  tb_gate_xstart (layout RTL): $(GATE_OUT)/rtl/xstart.log"; failed=1; fi; \
	exit $$failed
