# failover unit testbench, outputs under $(BUILD)/failover

FAILOVER_BUILD = $(BUILD)/failover
FAILOVER_FILES = dv/failover/failover.f
FAILOVER_SEED ?= 1
FAILOVER_TEST ?=

.PHONY: test-failover

# a run passes on its summary line only
test-failover:
	mkdir -p $(FAILOVER_BUILD)
	$(call sim_run,$(FAILOVER_FILES),,tb,$(FAILOVER_SEED),$(if $(FAILOVER_TEST),+test=$(FAILOVER_TEST))) \
	  > $(FAILOVER_BUILD)/failover.log 2>&1 && status=0 || status=$$?
	grep -q '^failover: [0-9]* passed, 0 failed$$' $(FAILOVER_BUILD)/failover.log && [ $$status -eq 0 ] \
	  || { grep -v '^ *Time:' $(FAILOVER_BUILD)/failover.log | tail -n 40; echo "failover: exit status $$status"; exit 1; }
	grep '^failover:' $(FAILOVER_BUILD)/failover.log
