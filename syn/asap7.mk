# ASAP7 libraries for synthesis: the slow corner (SS) of the RVT cells, then
# the RAM macros that the wrappers in rtl/common instantiate.

SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM

SYN_CELL_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYN_MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACRO_NAMES),$(SYN_LIB_DIR)/$(macro).lib)

# Cells the platform keeps out of synthesis
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC := syn/cal_top.sdc
SYN_DIR := build/synth

export SYN_CELL_LIBS SYN_MACRO_LIBS SYN_DONT_USE SYN_SDC
