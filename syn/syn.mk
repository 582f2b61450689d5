# =============================================================================
# syn.mk  Synthesis settings for the ASAP7 slow corner
# =============================================================================

SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR      := $(SYN_PLATFORM_DIR)/lib/NLDM

# Slow corner, regular threshold voltage
SYN_CELL_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros that the RAM wrappers instantiate in the macro build
SYN_MACROS     := fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_MACRO_LEFS := $(foreach m,$(SYN_MACROS),$(SYN_PLATFORM_DIR)/lef/$(m).lef)

# The platform's own exclusions: fractional drive strengths, scan flops and
# clock gates (the clock-gate wrapper instantiates its cell itself)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC     := syn/kh_hnf.sdc
SYN_TOP     := $(TOP)
SYN_DEFINES := KH_RAM_MACROS KH_CLKGATE_CELL $(if $(filter reduced,$(CFG)),KH_CFG_REDUCED)
SYN_THREADS ?= 4
SYN_EFFORT  ?= medium
SYN_OUT     := $(BUILD)/syn/$(CFG)
