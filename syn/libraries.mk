# ASAP7 libraries for synthesis at the slow corner, in the flow's variable names

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM

# Standard cells, RVT only
WC_NLDM_LIB_FILES := \
    $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Macros behind the RAM wrappers, one per simulation model. Their Liberty files
# hold a typical corner only, and the flow uses them at the slow corner too.
MACRO_NAMES := $(basename $(notdir $(shell cat rtl/sim_macros.f)))
ADDITIONAL_LIBS := $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))

DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
