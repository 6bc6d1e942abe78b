# layout of the reduced build, outside CI

PNR_BUILD = $(BUILD)/pnr
PNR_FLOW = $(abspath $(PNR_BUILD)/flow)
PNR_RUN = asap7/lpt_reduced/base
PNR_NETLIST = $(PNR_BUILD)/synth/lpt_top.v
PNR_STAGES = $(PNR_BUILD)/synth/stages
PNR_ROUTED = $(PNR_FLOW)/results/$(PNR_RUN)/6_final.v
PNR_CORES ?= 4

.PHONY: pnr pnr-synth pnr-layout pnr-check

pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-check

# synthesis at the slow corner, with the stages that guide the equivalence check
pnr-synth:
	rm -rf $(PNR_BUILD)/synth
	mkdir -p $(PNR_BUILD)/synth
	$(call synth_stages_run,rtl/lpt_reduced.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/pnr/lpt_reduced.sdc,$(PNR_NETLIST),$(PNR_BUILD)/synth/cells.txt,$(PNR_STAGES)) \
	  > $(PNR_BUILD)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_BUILD)/synth/synth.log; exit 1; }
	$(call synth_summary,$(PNR_BUILD)/synth/synth.log)

# the stock flow from the netlist to GDS, started afresh
pnr-layout:
	test -s $(PNR_NETLIST)
	rm -rf $(PNR_FLOW)
	mkdir -p $(PNR_FLOW)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C $(PNR_FLOW) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_FLOW) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_BUILD)/flow.log 2>&1 || { tail -n 30 $(PNR_BUILD)/flow.log; exit 1; }

pnr-check:
	python3 syn/pnr/check_layout.py $(PNR_FLOW)/reports/$(PNR_RUN) $(PNR_FLOW)/logs/$(PNR_RUN) \
	  --output $(PNR_BUILD)/layout.txt
