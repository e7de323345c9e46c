# ASAP7 libraries for synthesis and timing: RVT cells at the slow corner, then the macros
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,\
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_256x32.lib fakeram7_128x64.lib fakeram_512x8.lib fakeregfile_128x64.lib fakeram7_2048x39.lib)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
