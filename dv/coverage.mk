COV_BUILD := $(BUILD)/coverage
COV_MIN ?= 90
COV_JOBS ?= 3
COV_BUILD_JOBS ?= 4
COV_TB_BUILD_JOBS ?= 2
COV_EXCLUSIONS ?= dv/coverage_exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

# random register start per seed (+verilator+rand+reset+2)
COV_VERILATOR_FLAGS := --binary --timing --assert --no-stop-fail --coverage-line --coverage-user -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique
COV_RANDOM_START = +verilator+seed+$(1) +verilator+rand+reset+2 +verilator+error+limit+100000

# a failed assertion or $error does not stop a run, and any report in its log fails it

COV_TB_DIR := $(COV_BUILD)/tb
COV_TB_SOURCES := $(shell grep -h -E '^(rtl|dv)/' rtl/lpt.f dv/tb.f) $(wildcard dv/tb/*.svh) $(wildcard rtl/macros/*.sv)

COV_IE_DIR := $(COV_BUILD)/index_est
COV_IE_SIM := $(COV_IE_DIR)/obj/Vtb
COV_KALMAN_DIR := $(COV_BUILD)/kalman
COV_KALMAN_SIM := $(COV_KALMAN_DIR)/obj/Vtb
COV_KALMAN_SEEDS ?= $(shell seq 1 12)
COV_FB_DIR := $(COV_BUILD)/fut_book
COV_FB_SIM := $(COV_FB_DIR)/obj/Vtb

COV_DATA = $(COV_TB_DIR)/merged.dat $(COV_BUILD)/feed_decoder.dat $(COV_IE_DIR)/merged.dat \
  $(COV_BUILD)/order_tx/verilator/coverage.dat $(COV_KALMAN_DIR)/merged.dat $(COV_FB_DIR)/merged.dat

.PHONY: coverage coverage-tb coverage-tb-images coverage-tb-runs coverage-units coverage-feed-decoder \
  coverage-index-est coverage-order-tx coverage-kalman coverage-fut-book coverage-report

# top-level images first, then their runs beside the unit testbenches, whose builds leave cores idle
coverage:
	@$(MAKE) --no-print-directory coverage-tb-images
	$(MAKE) --no-print-directory -j2 coverage-tb-runs coverage-units
	$(MAKE) --no-print-directory coverage-report

coverage-units:
	@$(MAKE) --no-print-directory coverage-feed-decoder coverage-index-est coverage-order-tx coverage-kalman \
	  coverage-fut-book

# $(call cov_run_list,commands file,status file[,known file]): each line of the commands file is one run, COV_JOBS
# at a time. A failing run named in the known file (test.seed per line) is reported and does not fail the list.
define cov_run_list
rm -f $(2); \
xargs -d '\n' -P $(COV_JOBS) -n 1 bash -c < $(1); \
passed=0; failed=0; known=0; failures=""; \
while read -r status name log; do \
  other=$$(grep -E 'Assertion failed|%Error' $$log | grep -v -E 'Verilog \$$stop' || true); \
  if [ "$$status" = 0 ] && [ -z "$$other" ] && grep -q "^TEST $${name%%.*} PASSED" $$log; then passed=$$((passed + 1)); \
  elif [ -n "$(3)" ] && grep -qx "$$name" $(3); then known=$$((known + 1)); echo "KNOWN FAIL $$name ($$log)"; \
  else failed=$$((failed + 1)); failures="$$failures $$name"; echo "FAIL $$name ($$log)"; fi; \
done < $(2); \
[ $$((passed + failed + known)) -eq $$(wc -l < $(1)) ] || { echo "coverage: a run left no status"; exit 1; }; \
echo "$(notdir $(patsubst %/,%,$(dir $(1)))): $$passed passed, $$failed failed, $$known known failures"; \
[ -z "$$failures" ]
endef

# top-level testbench with the C model, one image per part of dv/tb/tb_coverage.svh
# the tests are inlined into one coroutine that compiles only without optimization and grows with the tests it holds
COV_TB_PARTS := 1 2 3 4
COV_TB_IMAGES := $(foreach part,$(COV_TB_PARTS),$(COV_TB_DIR)/part$(part)/obj/Vtb)

# Build two images at a time, part 3 first, and the others one after the other beside it.
# Part 3 needs about as much compiler memory as parts 1 and 2 together, so three at once could exceed the machine.
COV_TB_IMAGE_JOBS ?= 2
COV_TB_BUILD_ORDER := 3 1 2 4
cov_tb_part_tests = $(shell awk '/^`(ifdef|elsif) TB_COVERAGE_PART_$(1)$$/ { on = 1; next } /^`/ { on = 0 } on' \
  dv/tb/tb_coverage.svh | grep -o '^ *"[a-z0-9_]*"' | tr -d ' "')

$(COV_TB_DIR)/part%/obj/Vtb: $(COV_TB_SOURCES) $(MODEL_LIB)
	@mkdir -p $(@D)
	start=$$(date +%s)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -j $(COV_TB_BUILD_JOBS) --top-module tb -Mdir $(@D) -o Vtb --MAKEFLAGS OPT_FAST=-O0 \
	  rtl/lint/verilator.vlt -f rtl/lpt.f $(wildcard rtl/macros/*.sv) -f dv/tb.f +define+TB_MODEL +define+TB_COVERAGE \
	  +define+TB_COVERAGE_PART_$* -LDFLAGS "$(abspath $(MODEL_LIB)) -Wl,-rpath,$(abspath $(dir $(MODEL_LIB)))" \
	  > $(COV_TB_DIR)/part$*/build.log 2>&1 || { tail -n 40 $(COV_TB_DIR)/part$*/build.log; exit 1; }
	echo "coverage: part $* built in $$(( $$(date +%s) - start )) s"

# every test of a part is in the list and in no other part, to avoid a renamed test dropping out unnoticed
coverage-tb-images: $(MODEL_LIB)
	@mkdir -p $(COV_TB_DIR)
	rm -f $(COV_TB_DIR)/parts.txt
	$(foreach part,$(COV_TB_PARTS),for name in $(call cov_tb_part_tests,$(part)); do echo "$$name $(part)"; done >> $(COV_TB_DIR)/parts.txt;)
	grep -v '^#' $(TB_TESTS) | awk '{ print $$1 }' | sort -u > $(COV_TB_DIR)/listed.txt
	twice=$$(awk '{ print $$1 }' $(COV_TB_DIR)/parts.txt | sort | uniq -d)
	[ -z "$$twice" ] || { echo "coverage: in more than one part:" $$twice; exit 1; }
	unlisted=$$(awk '{ print $$1 }' $(COV_TB_DIR)/parts.txt | sort | comm -23 - $(COV_TB_DIR)/listed.txt)
	[ -z "$$unlisted" ] || { echo "coverage: in a part but not in $(TB_TESTS):" $$unlisted; exit 1; }
	left=$$(awk '{ print $$1 }' $(COV_TB_DIR)/parts.txt | sort | comm -13 - $(COV_TB_DIR)/listed.txt)
	echo "coverage: $$(echo $$left | wc -w) tests of the list in no part:" $$left
	$(MAKE) --no-print-directory -j$(COV_TB_IMAGE_JOBS) $(foreach part,$(COV_TB_BUILD_ORDER),$(COV_TB_DIR)/part$(part)/obj/Vtb)

coverage-tb: coverage-tb-images
	@$(MAKE) --no-print-directory coverage-tb-runs

coverage-tb-runs:
	@for image in $(COV_TB_IMAGES); do [ -x $$image ] || { echo "coverage: $$image is missing"; exit 1; }; done
	rm -f $(COV_TB_DIR)/*.dat $(COV_TB_DIR)/commands.txt
	: > $(COV_TB_DIR)/known.txt
	grep -v '^#' $(TB_TESTS) | while read -r name seed cycles marks; do
	  part=$$(awk -v name=$$name '$$1 == name { print $$2 }' $(COV_TB_DIR)/parts.txt)
	  [ -n "$$part" ] || continue
	  run=$$name.$$seed
	  case " $$marks " in *" known "*) echo $$run >> $(COV_TB_DIR)/known.txt ;; esac
	  echo "$(COV_TB_DIR)/part$$part/obj/Vtb +test=$$name +seed=$$seed +cycles=$$cycles +pcap=$(COV_TB_DIR)/$$run.pcap \
	    $(call COV_RANDOM_START,$$seed) +verilator+coverage+file+$(COV_TB_DIR)/$$run.dat \
	    > $(COV_TB_DIR)/$$run.log 2>&1; echo \$$? $$run $(COV_TB_DIR)/$$run.log >> $(COV_TB_DIR)/status.txt" \
	    >> $(COV_TB_DIR)/commands.txt
	done
	$(call cov_run_list,$(COV_TB_DIR)/commands.txt,$(COV_TB_DIR)/status.txt,$(COV_TB_DIR)/known.txt)
	$(VERILATOR_COVERAGE) --write $(COV_TB_DIR)/merged.dat $(COV_TB_DIR)/*.*.dat > $(COV_TB_DIR)/merge.log 2>&1

# feed decoder testbench, in a folder of its own to run beside its simulator tests
coverage-feed-decoder:
	@rm -f $(foreach run,$(FD_RUNS),$(COV_BUILD)/feed_decoder/$(run)/coverage.dat)
	@$(MAKE) --no-print-directory test-feed-decoder-verilator FD_BUILD=$(COV_BUILD)/feed_decoder
	@for run in $(FD_RUNS); do \
	  [ -s $(COV_BUILD)/feed_decoder/$$run/coverage.dat ] || { echo "FAIL coverage: no data from $$run"; exit 1; }; \
	done
	@$(VERILATOR_COVERAGE) --write $(COV_BUILD)/feed_decoder.dat \
	  $(foreach run,$(FD_RUNS),$(COV_BUILD)/feed_decoder/$(run)/coverage.dat) > $(COV_BUILD)/feed_decoder.log 2>&1

# index estimator testbench, default configuration with its C reference
# its tests make one coroutine of 280,000 lines, which is compiled without optimization
$(COV_IE_SIM): $(shell grep -E '^(rtl|dv)/' $(INDEX_EST_FILES)) $(INDEX_EST_C) $(wildcard dv/index_est/*.svh)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -j $(COV_BUILD_JOBS) --top-module tb -Mdir $(@D) -o Vtb --MAKEFLAGS OPT_FAST=-O0 \
	  +define+ESTTB_INDICES=4 +define+ESTTB_CONSTITUENTS=512 -f $(INDEX_EST_FILES) $(abspath $(INDEX_EST_C)) \
	  > $(COV_IE_DIR)/build.log 2>&1 || { tail -n 40 $(COV_IE_DIR)/build.log; exit 1; }

coverage-index-est: $(COV_IE_SIM)
	@rm -f $(COV_IE_DIR)/*.dat $(COV_IE_DIR)/commands.txt
	@grep -v '^#' $(INDEX_EST_TESTS) | while read -r name config seed start; do \
	  [ "$$config" = default ] || continue; \
	  run=$$name.$$seed; \
	  echo "$(COV_IE_SIM) +test=$$name +seed=$$seed $(call COV_RANDOM_START,$$seed) \
	    +verilator+coverage+file+$(COV_IE_DIR)/$$run.dat > $(COV_IE_DIR)/$$run.log 2>&1; \
	    echo \$$? $$run $(COV_IE_DIR)/$$run.log >> $(COV_IE_DIR)/status.txt" >> $(COV_IE_DIR)/commands.txt; \
	done
	@$(call cov_run_list,$(COV_IE_DIR)/commands.txt,$(COV_IE_DIR)/status.txt)
	@$(VERILATOR_COVERAGE) --write $(COV_IE_DIR)/merged.dat $(COV_IE_DIR)/*.*.dat > $(COV_IE_DIR)/merge.log 2>&1

coverage-order-tx:
	@rm -f $(COV_BUILD)/order_tx/verilator/coverage.dat
	@$(MAKE) --no-print-directory test-order-tx-verilator ORDER_TX_BUILD=$(COV_BUILD)/order_tx
	@[ -s $(COV_BUILD)/order_tx/verilator/coverage.dat ] || { echo "FAIL coverage: no data from the order transmitter"; exit 1; }

# basis filter testbench on the vectors of each seed
$(COV_KALMAN_SIM): $(shell grep -E '^(rtl|dv)/' $(KALMAN_FILES))
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -j $(COV_BUILD_JOBS) --top-module tb -Mdir $(@D) -o Vtb -f $(KALMAN_FILES) \
	  > $(COV_KALMAN_DIR)/build.log 2>&1 || { tail -n 40 $(COV_KALMAN_DIR)/build.log; exit 1; }

coverage-kalman: $(COV_KALMAN_SIM)
	@rm -f $(COV_KALMAN_DIR)/*.dat $(COV_KALMAN_DIR)/commands.txt
	@for seed in $(COV_KALMAN_SEEDS); do \
	  python3 dv/kalman/gen_vectors.py $$seed $(COV_KALMAN_DIR)/vectors.$$seed.txt > $(COV_KALMAN_DIR)/vectors.$$seed.log 2>&1 \
	    || { cat $(COV_KALMAN_DIR)/vectors.$$seed.log; exit 1; }; \
	  echo "$(COV_KALMAN_SIM) +vectors=$(COV_KALMAN_DIR)/vectors.$$seed.txt $(call COV_RANDOM_START,$$seed) \
	    +verilator+coverage+file+$(COV_KALMAN_DIR)/kalman.$$seed.dat > $(COV_KALMAN_DIR)/kalman.$$seed.log 2>&1; \
	    echo \$$? kalman.$$seed $(COV_KALMAN_DIR)/kalman.$$seed.log >> $(COV_KALMAN_DIR)/status.txt" \
	    >> $(COV_KALMAN_DIR)/commands.txt; \
	done
	@$(call cov_run_list,$(COV_KALMAN_DIR)/commands.txt,$(COV_KALMAN_DIR)/status.txt)
	@$(VERILATOR_COVERAGE) --write $(COV_KALMAN_DIR)/merged.dat $(COV_KALMAN_DIR)/*.*.dat > $(COV_KALMAN_DIR)/merge.log 2>&1

# futures book testbench
$(COV_FB_SIM): $(shell grep -E '^(rtl|dv)/' $(FUT_BOOK_FILES))
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VERILATOR_FLAGS) -j $(COV_BUILD_JOBS) --top-module tb -Mdir $(@D) -o Vtb -f $(FUT_BOOK_FILES) \
	  > $(COV_FB_DIR)/build.log 2>&1 || { tail -n 40 $(COV_FB_DIR)/build.log; exit 1; }

coverage-fut-book: $(COV_FB_SIM)
	@rm -f $(COV_FB_DIR)/*.dat $(COV_FB_DIR)/commands.txt
	@for seed in $(FUT_BOOK_SEEDS); do \
	  echo "$(COV_FB_SIM) +seed=$$seed +cycles=$(FUT_BOOK_CYCLES) $(call COV_RANDOM_START,$$seed) \
	    +verilator+coverage+file+$(COV_FB_DIR)/fut_book.$$seed.dat > $(COV_FB_DIR)/fut_book.$$seed.log 2>&1; \
	    echo \$$? fut_book.$$seed $(COV_FB_DIR)/fut_book.$$seed.log >> $(COV_FB_DIR)/status.txt" \
	    >> $(COV_FB_DIR)/commands.txt; \
	done
	@$(call cov_run_list,$(COV_FB_DIR)/commands.txt,$(COV_FB_DIR)/status.txt)
	@$(VERILATOR_COVERAGE) --write $(COV_FB_DIR)/merged.dat $(COV_FB_DIR)/*.*.dat > $(COV_FB_DIR)/merge.log 2>&1

# every run merged, then the figures of each file and unit of the default build and the cover points
coverage-report:
	@for data in $(COV_DATA); do [ -s $$data ] || { echo "coverage: $$data is missing"; exit 1; }; done
	@$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_DATA) > $(COV_BUILD)/merge.log 2>&1
	@grep -E '^rtl/' rtl/lpt.f > $(COV_BUILD)/files.txt
	@python3 dv/coverage_report.py --dat $(COV_BUILD)/merged.dat \
	  --files $(COV_BUILD)/files.txt --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) | tee $(COV_BUILD)/report.txt
