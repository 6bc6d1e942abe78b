# top-level testbench

TB_SIM ?= $(error TB_SIM is not set, include the tools make file)
TB_SIM_BATCH ?= $(error TB_SIM_BATCH is not set, include the tools make file)
# $(call TB_ROW_RANDOM,seed): the options of a run with every register of the engine started from random values
TB_ROW_RANDOM ?= $(error TB_ROW_RANDOM is not set, include the tools make file)
TB_TOP_FLAG ?= $(error TB_TOP_FLAG is not set, include the tools make file)
TB_JOBS ?= 3
TB_ROW_SECONDS ?= 3600
# random: every run of the list starts from random register values
TB_START ?=
TB_BUILD ?= build/tb
TB_TESTS ?= dv/tests/tests.txt
TB_DEFINES ?=
TB_RTL_FILES ?= -f rtl/lpt.f $(wildcard rtl/macros/*.sv)
MODEL_BUILD ?= $(TB_BUILD)/model
TB_MODEL_FILES ?= $(if $(MODEL_LIB),$(call TB_SIM_LIB,$(MODEL_LIB)))
TB_FILES := $(TB_RTL_FILES) -f dv/tb.f $(TB_MODEL_FILES) $(if $(TB_MODEL_FILES),+define+TB_MODEL)
TB_ONLY ?=
TB_SEED ?=

.PHONY: tb-test tb-selftest tb-regs tb-cases tb-pcap-check tb-list

tb-list:
	@grep -v '^#' $(TB_TESTS)

# every test of the list, one log each, with a summary line at the end
tb-test: tb-selftest $(if $(TB_MODEL_FILES),$(MODEL_LIB))
	@mkdir -p $(TB_BUILD)
	@rm -f $(TB_BUILD)/rows.txt $(TB_BUILD)/known.txt; touch $(TB_BUILD)/known.txt; \
	while read -r name seed cycles marks; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  if [ -n "$(TB_ONLY)" ] && ! echo " $(TB_ONLY) " | grep -q " $$name "; then continue; fi; \
	  if [ -n "$(TB_SEED)" ]; then seed=$(TB_SEED); fi; \
	  start=""; \
	  for mark in $$marks; do case "$$mark" in random) start=random ;; known) echo "$$name $$seed" >> $(TB_BUILD)/known.txt ;; esac; done; \
	  if [ -n "$(TB_START)" ]; then start=$(TB_START); fi; \
	  log=$(TB_BUILD)/$$name.$$seed.log; options=""; \
	  if [ "$$start" = random ]; then log=$(TB_BUILD)/$$name.$$seed.random.log; options="$(call TB_ROW_RANDOM,$$seed)"; fi; \
	  if [ -f $(TB_BUILD)/rows.txt ] && grep -q "^$$log " $(TB_BUILD)/rows.txt; then continue; fi; \
	  echo "$$log +test=$$name +seed=$$seed +cycles=$$cycles +pcap=$(TB_BUILD)/$$name.$$seed.pcap $$options" \
	    >> $(TB_BUILD)/rows.txt; \
	done < $(TB_TESTS); \
	[ -s $(TB_BUILD)/rows.txt ] || { echo "tb: no test of $(TB_TESTS) selected"; exit 1; }
	@$(call TB_SIM_BATCH,$(TB_JOBS),$(TB_ROW_SECONDS),$(TB_BUILD)/rows.txt,$(TB_BUILD)/batch) \
	  $(TB_DEFINES) $(TB_FILES) > $(TB_BUILD)/status.txt || { cat $(TB_BUILD)/status.txt; exit 1; }
	@passed=0; failed=0; known=0; failures=""; \
	while read -r log test seed rest; do \
	  name=$${test#+test=}; seed=$${seed#+seed=}; \
	  status=$$(awk -v path=$$log '$$1 == path { print $$2 }' $(TB_BUILD)/status.txt); \
	  if [ "$$status" = 0 ] && grep -q "^TEST $$name PASSED" $$log; then \
	    passed=$$((passed + 1)); echo "PASS $$name"; \
	  elif grep -qx "$$name $$seed" $(TB_BUILD)/known.txt; then \
	    known=$$((known + 1)); echo "KNOWN FAIL $$name ($$log)"; \
	  else \
	    failed=$$((failed + 1)); failures="$$failures $$name"; echo "FAIL $$name ($$log)"; \
	  fi; \
	done < $(TB_BUILD)/rows.txt; \
	echo "tb: $$passed passed, $$failed failed, $$known known failures"; \
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }

# the testbench components looped into each other, without the design
tb-selftest:
	@mkdir -p $(TB_BUILD)
	@$(TB_SIM) $(TB_TOP_FLAG) tb_selftest dv/tb/lpt_tb_pkg.sv dv/tb/lpt_tb_axil_master.sv \
	  dv/tb/lpt_tb_axis_monitor.sv dv/tb/lpt_tb_selftest.sv > $(TB_BUILD)/selftest.log 2>&1 \
	  && grep -q "^selftest passed" $(TB_BUILD)/selftest.log \
	  || { cat $(TB_BUILD)/selftest.log; exit 1; }
	@echo "PASS selftest"

# generated inputs, committed with their generators
tb-regs:
	python3 dv/tb/gen_reg_table.py doc/regs dv/tb/lpt_tb_regs.svh

tb-cases:
	python3 dv/tests/gen_cases.py dv/tests/cases
	python3 dv/tests/gen_session.py dv/tests/cases

# checksums and sequence numbers of the order port frames. The captures of TB_PCAP_TESTS must exist, because their
# venue segments are what the acknowledgment check is there for, and those of TB_PCAP_PORT3_TESTS must have a
# capture of port 3 (NAME.SEED.port3.pcap) as well.
TB_PCAP_TESTS ?= session_trim_ack fo_segments
TB_PCAP_PORT3_TESTS ?= fo_segments

tb-pcap-check:
	@for pcap in $(wildcard $(TB_BUILD)/orders_*.pcap); do \
	  python3 dv/tests/check_pcap.py $$pcap || exit 1; \
	done
	@for name in $(TB_PCAP_TESTS); do \
	  ls $(TB_BUILD)/$$name.*.pcap > /dev/null 2>&1 || { echo "tb-pcap-check: no capture of $$name"; exit 1; }; \
	  for pcap in $(TB_BUILD)/$$name.*.pcap; do python3 dv/tests/check_pcap.py $$pcap || exit 1; done; \
	done
	@for name in $(TB_PCAP_PORT3_TESTS); do \
	  ls $(TB_BUILD)/$$name.*.port3.pcap > /dev/null 2>&1 || { echo "tb-pcap-check: no port 3 capture of $$name"; exit 1; }; \
	done
