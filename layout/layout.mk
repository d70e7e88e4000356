# LAYOUT
# Each block at its layout size, through synthesis, the stock flow at the
# slow and fast corners, the sign-off checks and an equivalence check of the
# routed netlist. Include after tools/tools.mk and syn/syn.mk.

LAYOUT_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
include $(LAYOUT_HOME)/../tools/pnr.mk

# BLOCKS
# LAYOUT_BLOCK picks the block of the steps below: join (the default) or gb.
# make pnr lays out the join, then the group-by, and fails if either fails.
LAYOUT_BLOCK ?= join
ifeq ($(LAYOUT_BLOCK),gb)
PNR_TOP ?= avh_group_by_layout
PNR_OUT ?= $(BUILD)/pnr-gb
PNR_CONFIG ?= $(LAYOUT_HOME)/config_gb.mk
PNR_RTL_F ?= $(GB_RTL_F)
else ifeq ($(LAYOUT_BLOCK),join)
PNR_TOP ?= avh_hash_join_layout
PNR_OUT ?= $(BUILD)/pnr
PNR_RTL_F ?= $(RTL_F)
else
$(error LAYOUT_BLOCK is join or gb, not $(LAYOUT_BLOCK))
endif

# Synthesis takes the synthesis constraints, the layout its own (config.mk)
PNR_SDC ?= $(SYN_SDC)
PNR_CONFIG ?= $(LAYOUT_HOME)/config.mk
PNR_RTL = $(PNR_OUT)/rtl
PNR_FILELIST = $(PNR_RTL)/layout.f
PNR_SYN = $(PNR_OUT)/syn
PNR_FLOW_DIR = $(PNR_OUT)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS = $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_FLOW_VARIABLES = LAYOUT_HOME=$(abspath $(LAYOUT_HOME)) \
  LAYOUT_NETLIST=$(abspath $(PNR_SYN))/netlist.v

.PHONY: pnr pnr-join pnr-gb pnr-block pnr-synth pnr-flow pnr-check pnr-equiv pnr-gatesim

pnr:
	@failed=""; \
	for block in join gb; do \
	  $(MAKE) --no-print-directory pnr-block LAYOUT_BLOCK=$$block || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL make pnr:$$failed"; exit 1; fi; \
	echo "PASS make pnr"

pnr-join:
	@$(MAKE) --no-print-directory pnr-block LAYOUT_BLOCK=join

pnr-gb:
	@$(MAKE) --no-print-directory pnr-block LAYOUT_BLOCK=gb

# The layout must finish for anything else to run. The checks after it all
# run, also when one fails, so that one run gives every figure; the goal
# fails at the end if any of them did.
pnr-block:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@failed=""; \
	for step in pnr-check pnr-equiv pnr-gatesim; do \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	echo "layout run time  $$(( ($$(date +%s) - $$(cat $(PNR_OUT)/start)) / 60 )) min"; \
	if [ -n "$$failed" ]; then echo "FAIL make pnr $(LAYOUT_BLOCK):$$failed"; exit 1; fi; \
	echo "PASS make pnr $(LAYOUT_BLOCK)"

# The RTL is copied with the wrapper before synthesis, so that the routed
# netlist is proved against the sources it was built from.
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_RTL) && mkdir -p $(PNR_RTL) $(PNR_SYN)
	@date +%s >$(PNR_OUT)/start
	@for file in $$(sed -e 's,//.*,,' -e 's,#.*,,' $(PNR_RTL_F)); do \
	  mkdir -p $(PNR_RTL)/$$(dirname $$file) && cp $(dir $(PNR_RTL_F))$$file $(PNR_RTL)/$$file || exit 1; \
	  echo $$file >>$(PNR_FILELIST); \
	done
	@cp $(LAYOUT_HOME)/$(PNR_TOP).sv $(PNR_RTL)/ && echo $(PNR_TOP).sv >>$(PNR_FILELIST)
	$(call SYNTH,$(PNR_TOP),$(PNR_FILELIST),$(PNR_SDC),$(PNR_SYN))
	$(call SYNTH_REPORT,$(PNR_SYN),$(SYN_PATHS))

pnr-synth: SYNTH_THREADS = $(PNR_CORES)

# A new run starts from an empty work folder.
pnr-flow:
	@rm -rf $(PNR_FLOW_DIR)
	@echo "layout flow in $(PNR_FLOW_DIR)"
	@$(call PNR_FLOW,$(PNR_CONFIG),$(PNR_FLOW_DIR),finish,$(PNR_FLOW_VARIABLES))

pnr-check:
	$(PYTHON) $(LAYOUT_HOME)/pnr_check.py $(PNR_REPORTS) $(PNR_LOGS)

pnr-equiv:
	@$(call PNR_EQUIV,$(PNR_TOP),$(PNR_FILELIST),$(PNR_RESULTS)/6_final.v,$(PNR_OUT)/equiv,$(PNR_SYN))

# The gate-level runs take the netlist that was laid out, not a second
# synthesis of the same sources.
pnr-gatesim:
	@test -s $(PNR_SYN)/netlist.v || { echo "no netlist in $(PNR_SYN)"; exit 1; }
	@$(MAKE) --no-print-directory gatesim GATE_SYN_OUT=$(abspath $(PNR_SYN)) \
	  -o $(abspath $(PNR_SYN))/netlist.v
