SHELL := /bin/bash
.ONESHELL:
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
SEEDS ?= 1 2 3
SWEEP_SEEDS ?= $(shell seq 1 50)
VERILATOR ?= verilator
SLANG ?= slang

BUILDS := lpt lpt_reduced
MACRO_MODELS := $(wildcard rtl/macros/*.sv)

include tools/tools.mk
include syn/asap7.mk
include syn/pnr.mk
include syn/netlist.mk

.PHONY: all ci lint elab test test-builds tb-test-random doc regs help synth sweep

all: ci

# ci steps side by side, each with its own log and PASS or FAIL line
CI_STEPS := coverage formal mutants mutants-tx tb tb-random builds unit elab lint doc
CI_JOBS ?= $(words $(CI_STEPS))
CI_LOGS = $(BUILD)/ci
CI_TARGETS_lint := lint
CI_TARGETS_doc := doc
CI_TARGETS_elab := elab
CI_TARGETS_unit := model-test test-feed-decoder test-index-est test-order-tx test-kalman test-fut-book \
  test-failover test-resp-decoder
CI_TARGETS_tb := tb-test tb-pcap-check kalman-accuracy
CI_TARGETS_tb-random := tb-test-random
CI_TARGETS_builds := test-builds
# The unit testbenches' coverage runs go beside the top-level images rather than after them,
# one unit at a time, because the two image compilers at work at once take up to about 16 GB.
CI_TARGETS_coverage := coverage-tb-images coverage-units + coverage-tb-runs + coverage-report
CI_TARGETS_mutants := mutants
CI_TARGETS_mutants-tx := mutants-tx-extra
CI_TARGETS_formal := formal
CI_FLAGS_formal := -j4
CI_FLAGS_builds = -j$(words $(TB_VARIANTS)) -O
CI_FLAGS_unit := -j5 -O
CI_FLAGS_coverage := -j2 -O
# the filter accuracy check runs its tests again in the same folder, so the step keeps its order
CI_FLAGS_tb := -j1
CI_TB_JOBS ?= 6
CI_COV_JOBS ?= 6

# The steps of many short simulations run at a lower priority. The coverage builds and the proofs of
# the formal and mutant steps are long single-threaded chains that set the end of the run, and
# they should keep a whole core each while the short runs fill the rest of the machine.
CI_NICE ?= 10
CI_NICE_STEPS := tb tb-random builds unit

ci:
	@rm -rf $(CI_LOGS)
	mkdir -p $(CI_LOGS)
	$(MAKE) --no-print-directory $(MODEL_LIB)
	start=$$(date +%s)
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-,$(CI_STEPS)) || true
	passed=0; failed=0; failures=""
	for step in $(CI_STEPS); do
	  if grep -q '^PASS ' $(CI_LOGS)/$$step.status 2>/dev/null; then passed=$$((passed + 1))
	  else failed=$$((failed + 1)); failures="$$failures $$step"; fi
	done
	cat $(addprefix $(CI_LOGS)/,$(addsuffix .status,$(CI_STEPS))) 2>/dev/null || true
	echo "ci: $$passed passed, $$failed failed in $$(( $$(date +%s) - start )) s"
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }

# the targets of a step run in stages separated by +, one stage after the other
ci-%:
	@start=$$(date +%s)
	mkdir -p $(CI_LOGS)
	: > $(CI_LOGS)/$*.log
	status=0
	IFS=+ read -r -a stages <<< "$(CI_TARGETS_$*)"
	for stage in "$${stages[@]}"; do
	  $(if $(filter $*,$(CI_NICE_STEPS)),nice -n $(CI_NICE)) $(MAKE) --no-print-directory $(CI_FLAGS_$*) \
	    TB_JOBS=$(CI_TB_JOBS) COV_JOBS=$(CI_COV_JOBS) $$stage >> $(CI_LOGS)/$*.log 2>&1 || { status=$$?; break; }
	done
	seconds=$$(( $$(date +%s) - start ))
	if [ $$status -eq 0 ]; then line="PASS $* ($$seconds s)"; else line="FAIL $* ($$seconds s, $(CI_LOGS)/$*.log)"; fi
	echo "$$line" > $(CI_LOGS)/$*.status
	echo "$$line"
	[ $$status -eq 0 ]

help:
	@echo "targets: ci lint doc test elab mutants coverage formal sweep synth regs"

# unit testbenches, reference model and top-level testbench
TB_BUILD = $(BUILD)/tb
MODEL_BUILD = $(BUILD)/model
-include dv/model/model.mk
-include dv/feed_decoder/feed_decoder.mk
-include dv/index_est/index_est.mk
-include dv/order_tx/order_tx.mk
-include dv/kalman/kalman.mk
-include dv/fut_book/fut_book.mk
-include dv/failover/failover.mk
-include dv/resp_decoder/resp_decoder.mk
-include dv/tb/tb.mk
-include dv/tb/kalman_accuracy.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/coverage.mk

# lint of each shipped build
lint:
	mkdir -p $(BUILD)/lint
	python3 rtl/gen_kalman_seed.py $(BUILD)/lint/lpt_kalman_seed.sv
	diff -u rtl/lpt_kalman_seed.sv $(BUILD)/lint/lpt_kalman_seed.sv
	for build in $(BUILDS); do
	  echo "lint: $$build"
	  $(VERILATOR) --lint-only -Wall --top-module lpt_top rtl/lint/verilator.vlt $(MACRO_MODELS) -f rtl/$$build.f
	  $(SLANG) --quiet --top lpt_top -Werror=default $(MACRO_MODELS) -f rtl/$$build.f
	done

# synthesis read of the whole design: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	for build in $(BUILDS); do
	  echo "elab: $$build"
	  $(call elab_run,rtl/$$build.f,lpt_top,$(MACRO_MODELS)) > $(BUILD)/elab/$$build.log 2>&1 || { cat $(BUILD)/elab/$$build.log; exit 1; }
	  tail -n 3 $(BUILD)/elab/$$build.log
	done

# software register header from the register tables
regs: sw/lpt_regs.h

sw/lpt_regs.h: sw/gen_regs.py $(wildcard doc/regs/*.csv)
	python3 sw/gen_regs.py doc/regs $@

# every self-checking test on fixed seeds
test: model-test test-feed-decoder test-index-est test-order-tx test-kalman test-fut-book test-failover \
  test-resp-decoder tb-test tb-pcap-check kalman-accuracy test-builds tb-test-random

# the whole top-level list again with every register of the engine started from random values
tb-test-random:
	$(MAKE) --no-print-directory tb-test TB_START=random TB_BUILD=$(BUILD)/tb_random

# The top level again in the reduced build, the largest index build and the
# corners of the build ranges, side by side under make -j.
BUILD_CORNERS ?= 1x32x1 8x1024x8 8x32x8 1x1024x1
TB_VARIANTS := reduced large $(addprefix corner_,$(BUILD_CORNERS))
TB_VARIANT_JOBS ?= 2
TB_ONLY_reduced := orders_directed orders_random reset_mid_traffic reset_model_compare
TB_DEFINES_reduced := +define+TB_REDUCED
TB_ONLY_large := orders_directed orders_random
TB_DEFINES_large := +define+TB_NUM_INDICES=8 +define+TB_NUM_CONSTITUENTS=1024 +define+TB_NUM_CONTRACTS=1

test-builds: $(addprefix tb-build-,$(TB_VARIANTS))

tb-build-%: $(if $(TB_MODEL_FILES),$(MODEL_LIB))
	$(MAKE) --no-print-directory tb-test TB_BUILD=$(BUILD)/tb_$* TB_JOBS=$(TB_VARIANT_JOBS) \
	  TB_ONLY="$(or $(TB_ONLY_$*),orders_directed orders_random)" \
	  TB_DEFINES="$(or $(TB_DEFINES_$*),$(call corner_defines,$(subst x, ,$(patsubst corner_%,%,$*))))"

corner_defines = +define+TB_NUM_INDICES=$(word 1,$(1)) +define+TB_NUM_CONSTITUENTS=$(word 2,$(1)) \
  +define+TB_NUM_CONTRACTS=$(word 3,$(1))

# documents build without a docutils warning, and the generated files are in step
doc:
	python3 doc/check_docs.py doc $(BUILD)/doc
	python3 sw/gen_regs.py doc/regs $(BUILD)/doc/lpt_regs.h
	diff -u sw/lpt_regs.h $(BUILD)/doc/lpt_regs.h
	python3 dv/tb/gen_reg_table.py doc/regs $(BUILD)/doc/lpt_tb_regs.svh
	diff -u dv/tb/lpt_tb_regs.svh $(BUILD)/doc/lpt_tb_regs.svh
	rm -rf $(BUILD)/doc/cases
	python3 dv/tests/gen_cases.py $(BUILD)/doc/cases
	python3 dv/tests/gen_session.py $(BUILD)/doc/cases
	diff -r dv/tests/cases $(BUILD)/doc/cases

# full-size design at the slow corner, outside CI
synth:
	mkdir -p $(BUILD)/synth/units
	$(call synth_run,rtl/lpt.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/lpt.sdc,$(BUILD)/synth/lpt_top.v,$(BUILD)/synth/cells.txt) > $(BUILD)/synth/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	$(call synth_summary,$(BUILD)/synth/synth.log)
	$(call synth_units_run,rtl/lpt.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/lpt.sdc,$(BUILD)/synth/units/lpt_top.v,$(BUILD)/synth/units/cells.txt) > $(BUILD)/synth/units.log 2>&1 || { tail -n 20 $(BUILD)/synth/units.log; exit 1; }
	python3 syn/unit_cells.py $(BUILD)/synth/units/cells.txt lpt_top | tee $(BUILD)/synth/units.txt

# a module against the same module at revision EQ_REV, after a change that must keep
# every output in every cycle, outside CI
EQ_REV ?= HEAD
EQ_TOP ?= lpt_hdr_parser
EQ_PARAMETERS ?= Port=0 Port=2
.PHONY: eq-rtl
eq-rtl:
	rm -rf $(BUILD)/eq_rtl
	mkdir -p $(BUILD)/eq_rtl/old
	git archive $(EQ_REV) rtl | tar -x -C $(BUILD)/eq_rtl/old
	failed=""
	for parameter in $(EQ_PARAMETERS); do
	  $(call eq_rtl_run,$(BUILD)/eq_rtl/$${parameter//=/_},$(BUILD)/eq_rtl/old,rtl/lpt.f,$(EQ_TOP),$$parameter,$(ASAP7_SLOW_LIBS)) \
	    || failed="$$failed $$parameter"
	done
	[ -z "$$failed" ] || { echo "eq-rtl: failed for$$failed"; exit 1; }

# the random top-level tests over many more seeds, outside CI
SWEEP_TESTS ?= orders_random orders_dense orders_same_cycle feed_align_bubbles throughput
sweep:
	failed=""
	for seed in $(SWEEP_SEEDS); do
	  $(MAKE) --no-print-directory tb-test TB_ONLY="$(SWEEP_TESTS)" TB_SEED=$$seed TB_BUILD=$(BUILD)/sweep/$$seed || failed="$$failed $$seed"
	done
	[ -z "$$failed" ] || { echo "sweep: failing seeds:$$failed"; exit 1; }
