FD_DIR := dv/feed_decoder
FD_BUILD := $(BUILD)/feed_decoder
FD_TESTS ?= align rate11 rate32 bubbles seq seqclose verdict malformed templates faults host reset tcp responses random lines fill deadline fill_random wrap wrap_order
FD_SEEDS ?= 1 2
FD_DUT := lpt_feed_decoder
FD_TB := $(FD_DIR)/dectb_pkg.sv $(FD_DIR)/dectb_port.sv $(FD_DIR)/tb.sv dv/formal/lpt_seq_range_props.sv \
  dv/formal/lpt_seq_record_props.sv dv/formal/lpt_seq_range_bind.sv dv/formal/lpt_seq_record_bind.sv
FD_RTL_PATTERN := /lpt_(pkg|fifo|feed_[a-z_]+|seq_[a-z_]+|tmpl_[a-z_]+)\.sv$$
FD_VERILATOR ?= verilator

.PHONY: test-feed-decoder test-feed-decoder-verilator

# decoder entries of the design's file list, then the testbench, which
# drives packets closer than the ports can and so relaxes the spacing checks
$(FD_BUILD)/files.f: rtl/lpt.f $(FD_TB)
	@mkdir -p $(@D)
	@echo '+define+LPT_SEQ_UNSPACED' > $@
	@grep -E '$(FD_RTL_PATTERN)' rtl/lpt.f >> $@
	@printf '%s\n' $(FD_TB) >> $@

$(FD_BUILD)/%/vectors.done: $(FD_DIR)/gen_vectors.py
	@mkdir -p $(@D)
	@test=$$(basename $(@D)); \
	python3 $(FD_DIR)/gen_vectors.py $${test%.*} --seed $${test##*.} --out $(@D) > $(@D)/gen.log 2>&1 \
	  || { cat $(@D)/gen.log; exit 1; }
	@touch $@

FD_RUNS := $(foreach test,$(FD_TESTS),$(foreach seed,$(FD_SEEDS),$(test).$(seed)))

# every test and seed from the default initial state and from random register values
test-feed-decoder: $(FD_BUILD)/files.f $(foreach run,$(FD_RUNS),$(FD_BUILD)/$(run)/vectors.done)
	@passed=0; failed=""; \
	for run in $(FD_RUNS); do \
	  test=$${run%.*}; seed=$${run##*.}; dir=$(FD_BUILD)/$$run; \
	  for start in default random; do \
	    log=$$dir/sim.$$start.log; \
	    if [ $$start = default ]; then \
	      $(call sim_run,$(FD_BUILD)/files.f,,tb,$$seed,+vectors=$$dir +test=$$test) > $$log 2>&1 \
	        && status=0 || status=$$?; \
	    else \
	      $(call sim_run_random,$(FD_BUILD)/files.f,,tb,$$seed,+vectors=$$dir +test=$$test,$(FD_DUT)) \
	        > $$log 2>&1 && status=0 || status=$$?; \
	    fi; \
	    if [ $$status -eq 0 ] && grep -q "^TEST $$test PASSED" $$log; then \
	      passed=$$((passed + 1)); echo "PASS feed_decoder $$run $$start"; \
	    else \
	      failed="$$failed $$run.$$start"; echo "FAIL feed_decoder $$run $$start ($$log)"; \
	    fi; \
	  done; \
	done; \
	echo "feed_decoder: $$passed passed, $$(echo $$failed | wc -w) failed"; \
	[ -z "$$failed" ] || { echo "failing:$$failed"; exit 1; }

# the same tests in Verilator, for line and branch coverage
$(FD_BUILD)/verilator/Vtb: $(FD_BUILD)/files.f $(shell grep -E '$(FD_RTL_PATTERN)' rtl/lpt.f) $(FD_TB)
	@mkdir -p $(@D)
	$(FD_VERILATOR) --binary --timing --assert --coverage-line -Wno-fatal \
	  --top-module tb -Mdir $(@D) -o Vtb -f $(FD_BUILD)/files.f > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

test-feed-decoder-verilator: $(FD_BUILD)/verilator/Vtb $(foreach run,$(FD_RUNS),$(FD_BUILD)/$(run)/vectors.done)
	@failed=""; \
	for run in $(FD_RUNS); do \
	  test=$${run%.*}; seed=$${run##*.}; dir=$(FD_BUILD)/$$run; log=$$dir/verilator.log; \
	  if $(FD_BUILD)/verilator/Vtb +vectors=$$dir +test=$$test +verilator+seed+$$seed \
	       +verilator+rand+reset+2 +verilator+coverage+file+$$dir/coverage.dat > $$log 2>&1 \
	     && grep -q "^TEST $$test PASSED" $$log; then \
	    echo "PASS feed_decoder $$run verilator"; \
	  else \
	    failed="$$failed $$run"; echo "FAIL feed_decoder $$run verilator ($$log)"; \
	  fi; \
	done; \
	[ -z "$$failed" ] || { echo "failing:$$failed"; exit 1; }
