# ASAP7 libraries and macros used by synthesis and layout
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
ASAP7_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64

ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(foreach m,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
ASAP7_MACRO_LEFS := $(foreach m,$(ASAP7_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_CELL_MODELS := $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v $(PLATFORM_DIR)/verilog/stdcell/empty.v
