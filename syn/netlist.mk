# checks of the reduced build's netlists, outside CI

GLS_BUILD = $(BUILD)/gls
GLS_SYNTH = $(GLS_BUILD)/synth
GLS_NETLIST ?= $(GLS_SYNTH)/lpt_top.v
GLS_TEST ?= orders_directed
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v

.PHONY: pnr-eq gls gls-xstart gls-files gls-synth

# routed netlist against the RTL of the reduced build
pnr-eq:
	test -s $(PNR_ROUTED)
	$(call eq_run,$(PNR_BUILD)/eq,rtl/lpt_reduced.f,lpt_top,$(PNR_ROUTED),$(PNR_STAGES),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))

# whole reduced build at the slow corner, with the top-level constraints
gls-synth:
	rm -rf $(GLS_SYNTH)
	mkdir -p $(GLS_SYNTH)
	$(call synth_run,rtl/lpt_reduced.f,lpt_top,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(ASAP7_DONT_USE),syn/lpt.sdc,$(GLS_SYNTH)/lpt_top.v,$(GLS_SYNTH)/cells.txt) \
	  > $(GLS_SYNTH)/synth.log 2>&1 || { tail -n 20 $(GLS_SYNTH)/synth.log; exit 1; }
	$(call synth_summary,$(GLS_SYNTH)/synth.log)

# netlist, cell models and macro models in place of the RTL
gls-files:
	test -s $(GLS_NETLIST) || { echo "gls: $(GLS_NETLIST) missing, run make gls-synth"; exit 1; }
	mkdir -p $(GLS_BUILD)
	{
	  grep '^+define+' rtl/lpt_reduced.f
	  grep '_pkg\.sv$$' rtl/lpt.f
	  echo $(GLS_NETLIST)
	  for model in $(GLS_CELL_MODELS); do echo "-v $$model"; done
	  for model in $(MACRO_MODELS); do echo "-v $$model"; done
	} > $(GLS_BUILD)/netlist.f

# one top-level test of the reduced build on the netlist
gls: gls-files
	grep -m 1 '^$(GLS_TEST) ' $(TB_TESTS) > $(GLS_BUILD)/tests.txt
	$(MAKE) --no-print-directory tb-test TB_TESTS=$(GLS_BUILD)/tests.txt TB_BUILD=$(GLS_BUILD) \
	  TB_DEFINES="+define+TB_REDUCED +define+TB_NETLIST $(GLS_SIM_OPTIONS)" TB_RTL_FILES="-f $(GLS_BUILD)/netlist.f"

# every output port after reset, with the netlist started from unknown values
gls-xstart: gls-files
	mkdir -p $(GLS_BUILD)/xstart
	rm -f $(GLS_BUILD)/xstart/ports.txt
	{ cat $(GLS_BUILD)/netlist.f; echo dv/gls/tb_xstart.sv; } > $(GLS_BUILD)/xstart/files.f
	$(call gls_xstart_run,$(GLS_BUILD)/xstart/files.f,$(GLS_BUILD)/xstart/ports.txt) \
	  > $(GLS_BUILD)/xstart/sim.log 2>&1 || { tail -n 20 $(GLS_BUILD)/xstart/sim.log; exit 1; }
	python3 dv/gls/check_xstart.py dv/gls/xstart_ports.txt $(GLS_BUILD)/xstart/ports.txt
