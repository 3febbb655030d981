# ASAP7 settings for synthesis, named as in OpenROAD-flow-scripts

PLATFORM = asap7
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
CORNER = WC

# slow corner, RVT
WC_LIB_FILES = $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# memory macros that the RAM wrappers can pick
MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 \
  fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 \
  fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)

TECH_LEF = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF = $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SDC_FILE = syn/erf.sdc
