# ============================================================================
# config.mk : OpenROAD flow settings for one unit on ASAP7
# ============================================================================
# Set by the project Makefile: UNIT (module name), PNR_FILES (sources and
# file lists, relative to the project root) and PNR_ROOT (project root).

ifeq ($(strip $(UNIT)),)
  $(error config.mk: UNIT is not set)
endif
ifeq ($(strip $(PNR_FILES)),)
  $(error config.mk: PNR_FILES is not set for $(UNIT))
endif

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# File lists hold one path per line with // comments
pnr_expand = $(if $(filter %.f,$(1)),$(shell sed -e 's|//.*||' $(PNR_ROOT)/$(1)),$(1))
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(foreach file,$(PNR_FILES) rtl/prim/macros.f,$(call pnr_expand,$(file))))
export VERILOG_DEFINES = -D GSB_ASAP7_MACROS
export SDC_FILE        = $(PNR_ROOT)/syn/gsb.sdc

# Units past about 40,000 cells take a reduced configuration
PNR_CFG_gsb_probe_chk     = GSB_CFG_LAYOUT
PNR_CFG_gsb_probe_gen     = GSB_CFG_LAYOUT
PNR_CFG_gsb_sample_router = GSB_CFG_LAYOUT
PNR_CFG_gsb_hist          = GSB_CFG_LAYOUT
PNR_CFG_gsb_correlator    = GSB_CFG_LAYOUT
PNR_CFG_gsb_classifier    = GSB_CFG_LAYOUT
PNR_CFG = $(or $(PNR_CFG_$(UNIT)),GSB_CFG_FULL)
export VERILOG_TOP_PARAMS = CFG gsb_pkg::$(PNR_CFG)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
PNR_FLAT_UNITS            = gsb_control gsb_dma
export SYNTH_HIERARCHICAL = $(if $(filter $(UNIT),$(PNR_FLAT_UNITS)),0,1)

# The platform adder map is left out, as in the estimate of make synth
export ADDER_MAP_FILE :=

# ----------------------------------------------------------------------------
# Libraries and corners
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM macros carry no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Pin-bound units get a larger die so that every port finds a slot
PNR_UTIL_gsb_control = 30
export CORE_UTILIZATION  = $(or $(PNR_UTIL_$(UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(or $(PNR_DENSITY_$(UNIT)),0.60)
export MACRO_PLACE_HALO  = 2 2

# ----------------------------------------------------------------------------
# Build area
# ----------------------------------------------------------------------------
export WORK_HOME = $(PNR_ROOT)/build/pnr/$(UNIT)
export NUM_CORES ?= $(shell nproc)
