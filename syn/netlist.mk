# checks of the reduced build's netlists, outside CI

GLS_BUILD = $(BUILD)/gls
GLS_NETLIST ?= $(PNR_NETLIST)
GLS_TESTS ?= orders_directed ab_fill_basic review_fo6
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v

.PHONY: pnr-eq gls gls-xstart gls-files

# Each block's netlist against its wrapper and the RTL of the reduced build,
# PNR_EQ_JOBS blocks side by side. PNR_EQ_NETLIST=synth takes the synthesized
# netlists in place of the routed ones, and PNR_EQ_FROM names the build folder
# that holds the layouts.
PNR_EQ_NETLIST ?= routed
PNR_EQ_FROM ?= $(BUILD)
PNR_EQ_JOBS ?= 2
PNR_EQ_THREADS ?= 1
PNR_EQ_MEM_GB ?= 4
PNR_EQ_BUDGET ?= 1200
PNR_EQ_BUILD = $(BUILD)/pnr-eq/$(PNR_EQ_NETLIST)

pnr_eq_netlist = $(patsubst $(PNR_BUILD)/%,$(PNR_EQ_FROM)/pnr/%,$(if $(filter synth,$(PNR_EQ_NETLIST)),$(call pnr_netlist,$(1)),$(call pnr_routed,$(1))))
pnr_eq_stages = $(patsubst $(PNR_BUILD)/%,$(PNR_EQ_FROM)/pnr/%,$(call pnr_stages,$(1)))

pnr-eq:
	@mkdir -p $(PNR_EQ_BUILD)
	start=$$(date +%s)
	$(MAKE) --no-print-directory -k -j$(PNR_EQ_JOBS) $(addprefix pnr-eq-block-,$(PNR_BLOCKS)) || true
	seconds=$$(( $$(date +%s) - start ))
	failed=0
	printf '%-16s %-8s %-6s %s\n' block netlist wall result
	for block in $(PNR_BLOCKS); do
	  if [ -s $(PNR_EQ_BUILD)/$$block.status ]; then
	    IFS='|' read -r name status result wall < $(PNR_EQ_BUILD)/$$block.status
	  else
	    status=-; result="failed, no result"; wall=-
	  fi
	  case "$$status $$result" in "0 passed"*) ;; *) failed=$$((failed + 1)) ;; esac
	  printf '%-16s %-8s %-6s %s\n' $$block $(PNR_EQ_NETLIST) "$$wall" "$$result"
	done
	echo "pnr-eq: $$(( $(words $(PNR_BLOCKS)) - failed )) of $(words $(PNR_BLOCKS)) blocks proved equal on the $(PNR_EQ_NETLIST) netlists, $$failed failed, in $$seconds s"
	[ $$failed -eq 0 ]

pnr-eq-block-%:
	@start=$$(date +%s)
	rm -f $(PNR_EQ_BUILD)/$*.status
	{ echo "-f rtl/lpt_reduced.f"; echo $(PNR_SOURCES_$*); } > $(PNR_EQ_BUILD)/$*.f
	EQ_BUDGET_S=$(or $(PNR_EQ_BUDGET_$*),$(PNR_EQ_BUDGET)) EQ_THREADS=$(PNR_EQ_THREADS) EQ_MEM_GB=$(PNR_EQ_MEM_GB) \
	  $(call eq_run,$(PNR_EQ_BUILD)/$*,$(PNR_EQ_BUILD)/$*.f,$(PNR_TOP_$*),$(call pnr_eq_netlist,$*),$(call pnr_eq_stages,$*),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(PNR_EQ_BUILD)/$*.log 2>&1 && status=0 || status=$$?
	result=$$(sed -n 's/^equivalence: //p' $(PNR_EQ_BUILD)/$*.log | tail -n 1)
	case "$$result" in passed*) ;; *) [ $$status -ne 0 ] || status=1 ;; esac
	echo "$*|$$status|$${result:-failed, no result line}|$$(( $$(date +%s) - start ))" > $(PNR_EQ_BUILD)/$*.status
	echo "pnr-eq: $* $${result:-failed, no result line}"
	[ $$status -eq 0 ]

# netlist, cell models and macro models in place of the RTL
gls-files:
	test -s $(GLS_NETLIST) || { echo "gls: $(GLS_NETLIST) missing, run make pnr-synth-top"; exit 1; }
	mkdir -p $(GLS_BUILD)
	{
	  grep '^+define+' rtl/lpt_reduced.f
	  grep '_pkg\.sv$$' rtl/lpt.f
	  echo $(GLS_NETLIST)
	  for model in $(GLS_CELL_MODELS); do echo "-v $$model"; done
	  for model in $(MACRO_MODELS); do echo "-v $$model"; done
	} > $(GLS_BUILD)/netlist.f
	# A bind into lpt_top reads nets inside the engine, which the flat netlist
	# does not keep, so such files are left out of the testbench's list.
	while read -r line; do
	  if [ -f "$$line" ] && grep -q '^ *bind lpt_top ' "$$line"; then continue; fi
	  echo "$$line"
	done < dv/tb.f > $(GLS_BUILD)/tb.f

# top-level tests of the reduced build on the netlist
gls: gls-files
	: > $(GLS_BUILD)/tests.txt
	for test in $(GLS_TESTS); do
	  grep -m 1 "^$$test " $(TB_TESTS) >> $(GLS_BUILD)/tests.txt || { echo "gls: $$test is not in $(TB_TESTS)"; exit 1; }
	done
	$(MAKE) --no-print-directory tb-test TB_TESTS=$(GLS_BUILD)/tests.txt TB_BUILD=$(GLS_BUILD) \
	  TB_DEFINES="+define+TB_REDUCED +define+TB_NETLIST $(GLS_SIM_OPTIONS)" \
	  TB_FILES="-f $(GLS_BUILD)/netlist.f -f $(GLS_BUILD)/tb.f $(TB_MODEL_FILES) $(if $(TB_MODEL_FILES),+define+TB_MODEL)"

# every output port after reset, with the netlist started from unknown values
gls-xstart: gls-files
	mkdir -p $(GLS_BUILD)/xstart
	rm -f $(GLS_BUILD)/xstart/ports.txt
	{ cat $(GLS_BUILD)/netlist.f; echo dv/gls/tb_xstart.sv; } > $(GLS_BUILD)/xstart/files.f
	$(call gls_xstart_run,$(GLS_BUILD)/xstart/files.f,$(GLS_BUILD)/xstart/ports.txt) \
	  > $(GLS_BUILD)/xstart/sim.log 2>&1 || { tail -n 20 $(GLS_BUILD)/xstart/sim.log; exit 1; }
	python3 dv/gls/check_xstart.py dv/gls/xstart_ports.txt $(GLS_BUILD)/xstart/ports.txt

# Setup and hold at every output of a synthesized netlist under its own SDC,
# at the slow and the fast corner, with an ideal clock and no wires. The
# netlists are those of make pnr-synth-top (reduced), make synth (default) and
# make synth-kalman (kalman).
OUTPUT_TIMING_BUILD = $(BUILD)/output_timing
OUTPUT_NETLIST_reduced = $(PNR_NETLIST)
OUTPUT_TOP_reduced = lpt_top
OUTPUT_SDC_reduced = syn/pnr/lpt_reduced.sdc
OUTPUT_NETLIST_default = $(BUILD)/synth/lpt_top.v
OUTPUT_TOP_default = lpt_top
OUTPUT_SDC_default = syn/lpt.sdc
OUTPUT_NETLIST_kalman = $(KALMAN_SYNTH)/lpt_kalman.v
OUTPUT_TOP_kalman = lpt_kalman
OUTPUT_SDC_kalman = syn/lpt_kalman.sdc

output-timing-%:
	@test -n "$(OUTPUT_TOP_$*)" || { echo "output-timing: no netlist named $*"; exit 1; }
	test -s $(OUTPUT_NETLIST_$*) || { echo "output-timing: $(OUTPUT_NETLIST_$*) missing"; exit 1; }
	rm -rf $(OUTPUT_TIMING_BUILD)/$*
	mkdir -p $(OUTPUT_TIMING_BUILD)/$*
	start=$$(date +%s)
	OUTPUT_TIMING_NETLIST=$(OUTPUT_NETLIST_$*) OUTPUT_TIMING_TOP=$(OUTPUT_TOP_$*) OUTPUT_TIMING_SDC=$(OUTPUT_SDC_$*) \
	  OUTPUT_TIMING_WC_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" OUTPUT_TIMING_BC_LIBS="$(ASAP7_FAST_LIBS) $(ASAP7_MACRO_LIBS)" \
	  OUTPUT_TIMING_REPORT=$(OUTPUT_TIMING_BUILD)/$*/timing.rpt \
	  $(call timing_run,syn/output_timing.tcl) > $(OUTPUT_TIMING_BUILD)/$*/timing.log 2>&1 \
	  || { tail -n 20 $(OUTPUT_TIMING_BUILD)/$*/timing.log; exit 1; }
	echo "output-timing: $* timed in $$(( $$(date +%s) - start )) s"
	python3 syn/check_output_timing.py $(OUTPUT_TIMING_BUILD)/$*/timing.rpt --output $(OUTPUT_TIMING_BUILD)/$*/summary.txt
