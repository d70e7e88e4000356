# MURPHI MODELS
# Each design model must pass. Each faulty variant must fail on the named
# property, which shows that the check can see that fault.

MODEL_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
MODEL_OUT ?= $(BUILD)/model
MODEL_CHECK = bash $(MODEL_HOME)/check.sh $(MODEL_OUT)
MODEL_TARGETS :=

define model_check
MODEL_TARGETS += model-$(1)-v$(2)
.PHONY: model-$(1)-v$(2)
model-$(1)-v$(2):
	$$(MODEL_CHECK) $$(MODEL_HOME)/$(1).m $(2) '$(3)'
endef

$(eval $(call model_check,build_inflight,0,pass))
$(eval $(call model_check,build_inflight,1,stale read))
$(eval $(call model_check,build_inflight,2,append to a free entry))
$(eval $(call model_check,build_inflight,3,invariant "one entry per bucket" failed))
$(eval $(call model_check,build_inflight,4,liveness property "drains" violated))
$(eval $(call model_check,build_inflight,5,invariant "every insert in memory exactly once" failed))
$(eval $(call model_check,probe_join,0,pass))
$(eval $(call model_check,probe_join,1,invariant "a retired probe has seen its whole chain" failed))
$(eval $(call model_check,probe_join,2,join of a free entry))
$(eval $(call model_check,probe_join,3,invariant "a retired probe has seen its whole chain" failed))
$(eval $(call model_check,gb_aggregate,0,pass))
$(eval $(call model_check,gb_aggregate,1,invariant "no key held twice in a chain" failed))
$(eval $(call model_check,gb_aggregate,2,liveness property "drains" violated))
$(eval $(call model_check,gb_aggregate,3,invariant "no key held twice in a chain" failed))
$(eval $(call model_check,gb_aggregate,4,stale read))
$(eval $(call model_check,gb_aggregate,5,invariant "no key held twice in a chain" failed))
$(eval $(call model_check,gb_aggregate,6,invariant "next-pass list waits only away from home" failed))
$(eval $(call model_check,gb_aggregate,7,stale read))
$(eval $(call model_check,gb_aggregate,8,invariant "one entry per home bucket" failed))

.PHONY: model
model: $(MODEL_TARGETS)
