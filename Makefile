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

.PHONY: all ci lint elab test test-builds doc regs help synth sweep

all: ci

ci: lint doc test elab mutants coverage
	$(MAKE) --no-print-directory -j3 formal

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
test: model-test test-feed-decoder test-index-est test-order-tx test-kalman tb-test tb-pcap-check kalman-accuracy test-builds

# the top level again in the reduced build, the largest index build and the corners of the build ranges
BUILD_CORNERS ?= 1x32x1 8x1024x8 8x32x8 1x1024x1
test-builds:
	$(MAKE) --no-print-directory tb-test TB_ONLY="orders_directed orders_random reset_mid_traffic reset_model_compare" \
	  TB_DEFINES="+define+TB_REDUCED" TB_BUILD=$(BUILD)/tb_reduced
	$(MAKE) --no-print-directory tb-test TB_ONLY="orders_directed orders_random" \
	  TB_DEFINES="+define+TB_NUM_INDICES=8 +define+TB_NUM_CONSTITUENTS=1024 +define+TB_NUM_CONTRACTS=1" \
	  TB_BUILD=$(BUILD)/tb_large
	for corner in $(BUILD_CORNERS); do
	  read -r indices constituents contracts <<< "$${corner//x/ }"
	  $(MAKE) --no-print-directory tb-test TB_ONLY="orders_directed orders_random" \
	    TB_DEFINES="+define+TB_NUM_INDICES=$$indices +define+TB_NUM_CONSTITUENTS=$$constituents +define+TB_NUM_CONTRACTS=$$contracts" \
	    TB_BUILD=$(BUILD)/tb_corner_$$corner
	done

# documents build without a docutils warning, and the register header is in step
doc:
	python3 doc/check_docs.py doc $(BUILD)/doc
	python3 sw/gen_regs.py doc/regs $(BUILD)/doc/lpt_regs.h
	diff -u sw/lpt_regs.h $(BUILD)/doc/lpt_regs.h

# full-size design at the slow corner, outside CI
synth:
	mkdir -p $(BUILD)/synth/units
	$(call synth_run,rtl/lpt.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/lpt.sdc,$(BUILD)/synth/lpt_top.v,$(BUILD)/synth/cells.txt) > $(BUILD)/synth/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	grep -E 'FLOW-04[06]' $(BUILD)/synth/synth.log
	$(call synth_units_run,rtl/lpt.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/lpt.sdc,$(BUILD)/synth/units/lpt_top.v,$(BUILD)/synth/units/cells.txt) > $(BUILD)/synth/units.log 2>&1 || { tail -n 20 $(BUILD)/synth/units.log; exit 1; }
	python3 syn/unit_cells.py $(BUILD)/synth/units/cells.txt lpt_top | tee $(BUILD)/synth/units.txt

# the random top-level tests over many more seeds, outside CI
SWEEP_TESTS ?= orders_random orders_dense orders_same_cycle feed_align_bubbles throughput
sweep:
	failed=""
	for seed in $(SWEEP_SEEDS); do
	  $(MAKE) --no-print-directory tb-test TB_ONLY="$(SWEEP_TESTS)" TB_SEED=$$seed TB_BUILD=$(BUILD)/sweep/$$seed || failed="$$failed $$seed"
	done
	[ -z "$$failed" ] || { echo "sweep: failing seeds:$$failed"; exit 1; }
