# SYNTHESIS
# ASAP7 at the slow corner (SS, RVT) with the RAM macros of the platform.
# The full size has no equivalence target: the checker ran out of memory on
# the whole block, so the netlist is proved against the RTL at the layout
# size only, in the layout flow.

SYN_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
SYN_OUT ?= $(BUILD)/syn/$(SYN_TOP)
SYN_TOP ?= avh_hash_join
SYN_FILELIST ?= rtl/avh.f
SYN_SDC ?= $(SYN_HOME)/avh.sdc
SYN_PATHS ?= 10

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS := fakeram7_64x256 fakeregfile_128x64 fakeram_256x64

# Standard cells come first because the first library sets the time unit.
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(ASAP7_CELL_LIBS) $(addsuffix .lib,$(ASAP7_MACROS)))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_RESET = rst_n

# The reset synchronizer stays a module of its own. The equivalence check
# pairs the register that drives the asynchronous clears only there, and the
# constraints cut the synchronized reset at its output pin.
SYNTH_KEEP = avh_reset_sync
SYNTH_MACRO_PATTERN = ^($(subst $() ,|,$(strip $(ASAP7_MACROS))))$$

# The elaboration check reads the simulation models of the macros as black boxes.
ELAB_MACROS = $(ASAP7_MACROS)
ELAB_MACRO_MODELS = $(addprefix rtl/macros/,$(addsuffix .sv,$(ASAP7_MACROS)))

# BLOCKS
# make synth takes the join, then the group-by, one at a time because each
# needs most of the memory of a shared machine. synth-join and synth-gb run
# one block. The group-by reads the same constraints, since both blocks have
# the same ports and the same reset synchronizer.
GB_SYN_TOP ?= avh_group_by
GB_SYN_FILELIST ?= $(GB_RTL_F)
GB_SYNTH_THREADS ?= 3

.PHONY: synth synth-join synth-gb
synth:
	@$(MAKE) --no-print-directory synth-join
	@$(MAKE) --no-print-directory synth-gb

synth-gb: SYN_TOP = $(GB_SYN_TOP)
synth-gb: SYN_FILELIST = $(GB_SYN_FILELIST)
synth-gb: SYNTH_THREADS = $(GB_SYNTH_THREADS)

synth-join synth-gb:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done
	@mkdir -p $(SYN_OUT) && date +%s >$(SYN_OUT)/start
	$(call SYNTH,$(SYN_TOP),$(SYN_FILELIST),$(SYN_SDC),$(SYN_OUT))
	@echo "synthesis run time  $$(( ($$(date +%s) - $$(cat $(SYN_OUT)/start)) / 60 )) min"
	$(call SYNTH_REPORT,$(SYN_OUT),$(SYN_PATHS))
	$(call SYNTH_UNITS,$(SYN_OUT),$(SYN_TOP),$(SYN_FILELIST))

