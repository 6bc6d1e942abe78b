# one block of the reduced build, named by PNR_BLOCK (see blocks.mk)
export PLATFORM = asap7
export DESIGN_NAME = lpt_blk_$(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)

# the netlist comes from synthesis of the block's wrapper over rtl/lpt_reduced.f
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))lpt_block.sdc

# macros behind the memory wrappers, the register files from the copies of
# syn/pnr/regfile_lef.py in PNR_LEF_DIR
export ADDITIONAL_LEFS = \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PNR_LEF_DIR)/fakeregfile_32x46.lef \
  $(PNR_LEF_DIR)/fakeregfile_64x64.lef \
  $(PNR_LEF_DIR)/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))place_regfiles.tcl
# rows end 10 um left and right of each macro, which keeps a channel free of
# cells in front of the register files' pins
export MACRO_ROWS_HALO_X = 10

# slow and fast corners, standard cells ahead of the macros
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
# The event log's 44 register files stand in two bands with their channels,
# where no rows remain, and the control block's 3,019 ports do not fit round
# a core of 30%, so both get larger cores.
ifneq ($(filter event_log control,$(PNR_BLOCK)),)
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# remove the buffers of synthesis at floorplan in place of its timing repair,
# because the reset tree is built only at placement and its recovery paths
# miss by far until then
export REMOVE_ABC_BUFFERS = 1

# repair to a small positive slack at both corners
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100

# worst slack of each corner, unrouted nets and parasitics, for the layout check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report_layout.tcl
