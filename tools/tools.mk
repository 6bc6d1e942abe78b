# in-house tool commands, included by the top Makefile

SIMULATOR := poppy
SYNTHESIS := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck
SYNTH_THREADS ?= 4

# $(call sim_run,file list,c sources,top,seed,extra arguments)
sim_run = $(SIMULATOR) sim -f $(1) $(2) --top $(3) --seed $(4) $(5)

# as sim_run, with every register of the named module started from a random value
sim_run_random = $(SIMULATOR) sim -f $(1) $(2) --top $(3) --seed $(4) --two-state=random:$(4) --two-state-module $(6) $(5)

# $(call elab_run,file list,top,trusted models)
elab_run = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches $(foreach model,$(3),--ours $(model)) -f $(1)

tool_versions = $(SIMULATOR) --version; $(SYNTHESIS) --version; $(ROUTER) -version; $(EQUIVALENCE) --version

# $(call synth_run,file list,top,libraries,dont-use patterns,sdc,netlist,cell report)
synth_run = $(SYNTHESIS) --top $(2) $(foreach lib,$(3),--lib $(lib)) $(foreach cell,$(4),--dont-use '$(cell)') --sdc $(5) --same-polarity --threads $(SYNTH_THREADS) --stat $(7) -o $(6) -f $(1)

# as synth_run, with every module kept whole so that the cell report gives each unit's own cells
synth_units_run = $(SYNTHESIS) --top $(2) $(foreach lib,$(3),--lib $(lib)) $(foreach cell,$(4),--dont-use '$(cell)') --sdc $(5) --same-polarity --threads $(SYNTH_THREADS) --hierarchical --stat $(7) -o $(6) -f $(1)

# top-level testbench: the command, its top-module flag, and the random-start form of a seed
TB_SIM = $(SIMULATOR) sim
TB_TOP_FLAG = --top
TB_SIM_RANDOM = $(SIMULATOR) sim --seed $(1) --two-state=random:$(1) --two-state-module lpt_top

# top-level tests in one batch a build: $(call TB_SIM_BATCH,jobs,seconds a row,rows,results) followed by the build's options
TB_SIM_BATCH = SIMULATOR=$(SIMULATOR) tools/sim_batch.sh $(1) $(2) $(3) $(4) -- --top tb
# the options of a batch row that starts every register of the engine from random values
TB_ROW_RANDOM = --seed $(1) --two-state=random:$(1) --two-state-module lpt_top
# the reference model, compiled once into a library that each run loads
TB_SIM_LIB = -sv_lib $(basename $(1))
# layout: the flow's OpenROAD executable
ROUTER_EXE = $(shell command -v $(ROUTER))

# $(call timing_run,script): an OpenROAD script in the router's timer, with no layout
timing_run = $(ROUTER) -no_init -no_splash -exit $(1)

# $(call synth_stages_run,file list,top,libraries,dont-use patterns,sdc files,netlist,cell report,stages folder)
# as synth_run, keeping the inner stages that guide the equivalence check
synth_stages_run = $(SYNTHESIS) --top $(2) $(foreach lib,$(3),--lib $(lib)) $(foreach cell,$(4),--dont-use '$(cell)') $(foreach sdc,$(5),--sdc $(sdc)) --same-polarity --threads $(SYNTH_THREADS) --stat $(7) --stages $(8) -o $(6) -f $(1)

# cells, registers, estimated slack and latest path of a synthesis log
synth_summary = grep -E 'FLOW-04[06]' $(1)

# $(call eq_run,work folder,file list,top,netlist,stages folder,libraries)
eq_run = tools/eq_run.sh $(1) $(2) $(3) $(4) $(5) $(6)

# $(call eq_rtl_run,work folder,old tree,file list,top,parameter or -,libraries)
eq_rtl_run = tools/eq_rtl.sh $(1) $(2) $(3) $(4) $(5) $(6)

# gate-level simulation: the cell models run without their specify blocks
GLS_SIM_OPTIONS = -nospecify

# $(call gls_xstart_run,file list,dump file): the X-start testbench on a netlist
gls_xstart_run = $(SIMULATOR) sim -f $(1) --top tb_xstart -nospecify +ports=$(2)
