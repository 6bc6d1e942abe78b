# layout of the reduced build block by block, outside CI

include syn/pnr/blocks.mk

PNR_SDC = syn/pnr/lpt_block.sdc
PNR_CONFIG = syn/pnr/config.mk
PNR_JOBS ?= 2
PNR_CORES ?= 2

PNR_LEF_DIR = $(PNR_BUILD)/lef
PNR_REGFILES = $(foreach macro,32x46 64x64 128x64,$(FLOW_HOME)/platforms/asap7/lef/fakeregfile_$(macro).lef)

pnr_synth_dir = $(PNR_BUILD)/$(1)/synth
pnr_flow = $(abspath $(PNR_BUILD)/$(1)/flow)

.PHONY: pnr pnr-synth pnr-layout pnr-check

# every block synthesized first, then laid out side by side
pnr:
	start=$$(date +%s)
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-layout || true
	echo "pnr: wall time $$(( $$(date +%s) - start )) s" | tee $(PNR_BUILD)/wall_time.txt
	$(MAKE) --no-print-directory pnr-check

pnr-synth: $(addprefix pnr-synth-,$(PNR_BLOCKS))

pnr-layout: $(addprefix pnr-layout-,$(PNR_BLOCKS))

# synthesis at the slow corner, with the stages that guide the equivalence check
pnr-synth-%:
	@rm -rf $(call pnr_synth_dir,$*)
	mkdir -p $(call pnr_synth_dir,$*)
	printf -- '-f rtl/lpt_reduced.f\n%s\n' $(PNR_SOURCES_$*) > $(call pnr_synth_dir,$*)/files.f
	$(call synth_stages_run,$(call pnr_synth_dir,$*)/files.f,$(PNR_TOP_$*),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),$(PNR_SDC) $(PNR_SYNTH_SDC_$*),$(call pnr_netlist,$*),$(call pnr_synth_dir,$*)/cells.txt,$(call pnr_stages,$*)) \
	  > $(call pnr_synth_dir,$*)/synth.log 2>&1 || { tail -n 20 $(call pnr_synth_dir,$*)/synth.log; exit 1; }
	$(call synth_summary,$(call pnr_synth_dir,$*)/synth.log) | sed 's/^/$*: /'

# register-file abstracts that the router can reach
$(PNR_LEF_DIR)/fakeregfile_128x64.lef: syn/pnr/regfile_lef.py
	python3 syn/pnr/regfile_lef.py $(PNR_LEF_DIR) $(PNR_REGFILES)

# the stock flow from the netlist to GDS, started afresh
pnr-layout-%: $(PNR_LEF_DIR)/fakeregfile_128x64.lef
	@test -s $(call pnr_netlist,$*)
	rm -rf $(call pnr_flow,$*)
	mkdir -p $(call pnr_flow,$*)
	echo "$*: layout started $$(date +%H:%M:%S)"
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C $(call pnr_flow,$*) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_BLOCK=$* PNR_LEF_DIR=$(abspath $(PNR_LEF_DIR)) WORK_HOME=$(call pnr_flow,$*) \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_netlist,$*)) OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { echo "$*: layout failed"; tail -n 30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	echo "$*: layout finished $$(date +%H:%M:%S)"

# one table of every block's figures, failing on a missing figure or a violation
pnr-check:
	python3 syn/pnr/check_layout.py $(PNR_BUILD) $(PNR_BLOCKS) --output $(PNR_BUILD)/layout.txt

# the whole reduced build synthesized once, for the netlist simulations
PNR_NETLIST = $(PNR_BUILD)/top/lpt_top.v
PNR_STAGES = $(PNR_BUILD)/top/stages

.PHONY: pnr-synth-top

pnr-synth-top:
	rm -rf $(PNR_BUILD)/top
	mkdir -p $(PNR_BUILD)/top
	$(call synth_stages_run,rtl/lpt_reduced.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/pnr/lpt_reduced.sdc,$(PNR_NETLIST),$(PNR_BUILD)/top/cells.txt,$(PNR_STAGES)) \
	  > $(PNR_BUILD)/top/synth.log 2>&1 || { tail -n 20 $(PNR_BUILD)/top/synth.log; exit 1; }
	$(call synth_summary,$(PNR_BUILD)/top/synth.log)
