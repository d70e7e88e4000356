# Formal proofs with SymbiYosys, one run per folder, file and task.
# A run passes only when its task passes. A failed, undecided or timed-out
# proof and an unreached cover fail the target.

FORMAL_OUT ?= $(BUILD)/formal
# The write queue proof takes about 5.5 minutes on a core of its own, and over
# 15 minutes beside a full simulation regression, as in CI
FORMAL_TIMEOUT ?= 3600

FORMAL_RUNS := \
  build.writes.prove \
  router.router.prove \
  drain.control.prove \
  drain.control.cover \
  drain.ingress.prove \
  drain.predicate.prove \
  drain.bloom.prove \
  drain.collector.prove \
  drain.collector.tokens \
  drain.channel.prove \
  build.build.prove \
  build.build.cover \
  build.writes.records \
  build.writes.count \
  build.writes.cover \
  probe.probe.prove \
  probe.probe.cover \
  probe.probe.walk \
  probe.probe.bound

# The probe freeing bound and a cover of an entry freed after a hop
FORMAL_RUNS += \
  probe.probe.free \
  probe.probe.freecover

# Idle terms of the build and probe engines, each counted from its handshakes
FORMAL_RUNS += \
  drain.build_engine.prove \
  drain.build_engine.cover \
  drain.probe_engine.prove \
  drain.probe_engine.cover

# Group-by: the aggregation engine, control and the join's router at the
# group-by's configuration
FORMAL_RUNS += \
  gb.agg.prove \
  gb.agg.cover \
  gb.agg.bound \
  gb.agg.bound4 \
  gb.control.prove \
  gb.control.cover \
  gb.router.prove

# Group-by idle terms: the channel around its engines, and bounded checks of
# the scan engine and the ingress
FORMAL_RUNS += \
  gb.channel.prove \
  gb.channel.cover \
  gb.scan.bmc \
  gb.scan.cover \
  gb.ingress.bmc \
  gb.ingress.cover

# Deliberate test bugs in copies of the engines, one idle term removed each
# (outside CI)
.PHONY: formal-idle-bugs
formal-idle-bugs:
	@mkdir -p $(FORMAL_OUT)
	@python3 formal/drain/idle_bugs.py $(FORMAL_OUT)/idle-bugs

# The read bound at the latency of 4 needs a 42-step induction, too long for
# CI on a loaded machine, so it runs on its own with a longer time-out
FORMAL_SLOW_RUNS := \
  probe.probe.bound4

# The freeing bound at the latency of 4 takes the read bound of bound4
FORMAL_SLOW_RUNS += \
  probe.probe.free4

.PHONY: formal formal-slow $(FORMAL_RUNS:%=formal-%) $(FORMAL_SLOW_RUNS:%=formal-%)

formal: $(FORMAL_RUNS:%=formal-%)
	@echo "formal: all proofs passed"

formal-slow: FORMAL_TIMEOUT = 3600
formal-slow: $(FORMAL_SLOW_RUNS:%=formal-%)
	@echo "formal-slow: all proofs passed"

$(FORMAL_RUNS:%=formal-%) $(FORMAL_SLOW_RUNS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@set -- $(subst ., ,$*); \
	  log=$(FORMAL_OUT)/$$2-$$3.log; \
	  start=$$(date +%s); \
	  if (cd formal/$$1 && timeout $(FORMAL_TIMEOUT) \
	      sby -f -d $(FORMAL_OUT)/$$2-$$3 $$2.sby $$3) > $$log 2>&1; then \
	    echo "formal $$2 $$3: PASS in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "formal $$2 $$3: FAIL (see $$log)"; \
	    grep -E "summary|DONE" $$log | tail -n 5; \
	    exit 1; \
	  fi
