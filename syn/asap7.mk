# ASAP7 libraries of the stock flow, slow corner first because it sets the time unit
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# fast corner, the files of the layout's BC corner
ASAP7_FAST_LIBS := $(subst _SS_,_FF_,$(ASAP7_SLOW_LIBS))

# macros behind the memory wrappers, in nanoseconds, so they come last
ASAP7_MACROS := fakeram7_128x64 fakeram_256x64 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB)/$(macro).lib)

# cells the stock flow keeps out of designs
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
