# GATE-LEVEL SIMULATION
# Synthesizes a block's layout-size wrapper with SYNTH, the libraries of syn/syn.mk
# and the synthesis constraints, then runs one top-level test and the reset bench
# from unknown state on the netlist, with the standard cell models of the
# platform and the macro models of rtl/macros. Include it after syn/syn.mk.

# LAYOUT_BLOCK picks the block, as in layout/layout.mk: join or gb.
LAYOUT_BLOCK ?= join
ifeq ($(LAYOUT_BLOCK),gb)
GATE_OUT ?= $(BUILD)/gate-gb
GATE_RTL_F := $(GB_RTL_F)
GATE_TOP := avh_group_by_layout
GATE_WRAPPER := $(ROOT)/layout/avh_group_by_layout.sv
GATE_TB_F := $(ROOT)/dv/gate/tb_gb_gate.f
GATE_TB_TOP := gb_gate_top
GATE_TB_DEFINES :=
GATE_RTL_TB_F := $(GATE_TB_F)
GATE_XSTART_F := $(ROOT)/dv/gate/tb_gb_gate_xstart.f
GATE_XSTART_TOP := tb_gb_gate_xstart
GATE_SEED ?= 201
LAYOUT_TESTS ?= smoke:201 aggregates:202 random:203
else
GATE_OUT ?= $(BUILD)/gate
GATE_RTL_F := $(RTL_F)
GATE_TOP := avh_hash_join_layout
GATE_WRAPPER := $(ROOT)/layout/avh_hash_join_layout.sv
GATE_TB_F := $(ROOT)/dv/gate/tb_gate.f
GATE_TB_TOP := tb_top
GATE_TB_DEFINES := AVH_LAYOUT
GATE_RTL_TB_F := $(ROOT)/dv/tb/tb.f
GATE_XSTART_F := $(ROOT)/dv/gate/tb_gate_xstart.f
GATE_XSTART_TOP := tb_gate_xstart
GATE_SEED ?= 1
LAYOUT_TESTS ?= smoke:1 inner_random:2 join_types:3
endif
GATE_SYN_OUT := $(GATE_OUT)/syn
GATE_NETLIST := $(GATE_SYN_OUT)/netlist.v
GATE_SIM_NETLIST := $(GATE_SYN_OUT)/netlist_sim.v
GATE_SDC := $(ROOT)/syn/avh.sdc
GATE_TEST ?= smoke
GATE_SYNTH_THREADS ?= 4
GATE_SIM_THREADS ?= 4
# Plusargs without the plus
GATE_XSTART_ARGS ?=

ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_CELL_MODEL_DIR)/empty.v

# Sources of the netlist, as absolute paths
GATE_RTL := $(addprefix $(ROOT)/rtl/,$(shell sed -e 's|//.*||' -e 's|#.*||' $(ROOT)/$(GATE_RTL_F)))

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

$(GATE_SYN_OUT)/layout.f: $(ROOT)/$(GATE_RTL_F) | $(GATE_SYN_OUT)
	printf '%s\n' $(GATE_RTL) $(GATE_WRAPPER) >$@

$(GATE_NETLIST): $(GATE_RTL) $(GATE_WRAPPER) $(GATE_SDC) $(GATE_SYN_OUT)/layout.f
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done
	rm -f $@
	$(call SYNTH,$(GATE_TOP),$(GATE_SYN_OUT)/layout.f,$(GATE_SDC),$(GATE_SYN_OUT))
	@test -s $@ || { echo "no netlist written"; exit 1; }

.PHONY: gatesim gatesim-gb gate-synth gate-netlist gate-test gate-xstart layout-rtl layout-rtl-gb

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
	  $(call GATE_SIM,$(GATE_TB_F),$(GATE_TB_TOP),$(GATE_SEED),$(GATE_OUT)/$(GATE_TEST)/run.log,$(GATE_TB_DEFINES),TEST=$(GATE_TEST))

gate-xstart: gate-netlist
	@$(GATE_CHECK_MODELS)
	@mkdir -p $(GATE_OUT)/xstart
	@cd $(GATE_OUT)/xstart && \
	  $(call GATE_SIM,$(GATE_XSTART_F),$(GATE_XSTART_TOP),$(GATE_SEED),$(GATE_OUT)/xstart/run.log,,seed=$(GATE_SEED) $(GATE_XSTART_ARGS))

gatesim: gate-test gate-xstart

gatesim-gb:
	@$(MAKE) --no-print-directory gatesim LAYOUT_BLOCK=gb

# RTL AT THE LAYOUT SIZE
# The top-level tests and the reset bench on the RTL of the netlist's size
layout-rtl:
	@mkdir -p $(GATE_OUT)/rtl
	@failed=0; for entry in $(LAYOUT_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  if { $(call SIM_RUN,$(GATE_RTL_TB_F),$(GATE_TB_TOP),$$seed,$(GATE_OUT)/rtl/$$test.log,$(GATE_TB_DEFINES),TEST=$$test); } \
	    >/dev/null; then echo "PASS  $$test (layout RTL)"; else echo "FAIL  $$test (layout RTL): $(GATE_OUT)/rtl/$$test.log"; failed=1; fi; \
	done; \
	if { $(call SIM_RUN,$(GATE_XSTART_F),$(GATE_XSTART_TOP),$(GATE_SEED),$(GATE_OUT)/rtl/xstart.log,,seed=$(GATE_SEED) $(GATE_XSTART_ARGS)); } \
	  >/dev/null; then echo "PASS  $(GATE_XSTART_TOP) (layout RTL)"; else echo "FAIL  $(GATE_XSTART_TOP) (layout RTL): $(GATE_OUT)/rtl/xstart.log"; failed=1; fi; \
	exit $$failed

layout-rtl-gb:
	@$(MAKE) --no-print-directory layout-rtl LAYOUT_BLOCK=gb
