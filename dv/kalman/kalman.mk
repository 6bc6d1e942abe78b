# basis filter update unit testbench

KALMAN_BUILD ?= $(BUILD)/kalman_unit
KALMAN_FILES := dv/kalman/kalman.f
KALMAN_SEEDS ?= 1 2 3

.PHONY: test-kalman

test-kalman:
	@mkdir -p $(KALMAN_BUILD); \
	passed=0; failures=""; \
	for seed in $(KALMAN_SEEDS); do \
	  vectors=$(KALMAN_BUILD)/vectors.$$seed.txt; \
	  log=$(KALMAN_BUILD)/kalman.$$seed.log; \
	  python3 dv/kalman/gen_vectors.py $$seed $$vectors > $$log 2>&1 && status=0 || status=1; \
	  if [ $$status = 0 ]; then \
	    $(call sim_run,$(KALMAN_FILES),,tb,$$seed,+vectors=$$vectors) >> $$log 2>&1 || status=1; \
	  fi; \
	  if [ $$status = 0 ] && grep -q "^TEST kalman PASSED" $$log; then \
	    passed=$$((passed + 1)); echo "PASS kalman.$$seed"; \
	  else \
	    failures="$$failures kalman.$$seed"; echo "FAIL kalman.$$seed ($$log)"; \
	  fi; \
	done; \
	echo "kalman: $$passed passed, $$(echo $$failures | wc -w) failed"; \
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }

# the reciprocal of steps 6 to 9 on every mantissa against the specified ranges and error, outside CI
# (about three minutes)
.PHONY: kalman-reciprocal

kalman-reciprocal:
	@mkdir -p $(KALMAN_BUILD)
	gcc -std=c99 -O2 -Wall -Wextra -Werror -o $(KALMAN_BUILD)/reciprocal_all dv/kalman/reciprocal_all.c
	$(KALMAN_BUILD)/reciprocal_all | tee $(KALMAN_BUILD)/reciprocal_all.log

# the filter alone through synthesis at the slow corner
KALMAN_SYNTH := $(BUILD)/synth_kalman

.PHONY: synth-kalman

synth-kalman:
	mkdir -p $(KALMAN_SYNTH)
	grep '^rtl/' $(KALMAN_FILES) > $(KALMAN_SYNTH)/files.f
	$(call synth_run,$(KALMAN_SYNTH)/files.f,lpt_kalman,$(ASAP7_SLOW_LIBS),$(ASAP7_DONT_USE),syn/lpt_kalman.sdc,$(KALMAN_SYNTH)/lpt_kalman.v,$(KALMAN_SYNTH)/cells.txt) > $(KALMAN_SYNTH)/synth.log 2>&1 || { tail -n 20 $(KALMAN_SYNTH)/synth.log; exit 1; }
	$(call synth_summary,$(KALMAN_SYNTH)/synth.log)
