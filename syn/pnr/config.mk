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
PNR_CFG_gsb_port          = GSB_CFG_LAYOUT

# Sub-modules of the correlator, classifier and port, laid out one at a time
PNR_PARTS = gsb_corr_bank gsb_corr_regs gsb_corr_ring \
            gsb_cls_parse gsb_pnr_cls_match gsb_cls_key gsb_cls_regs gsb_cls_exit \
            gsb_port_rx gsb_port_tx gsb_time_replica gsb_port_rx_admit gsb_port_asm \
            gsb_port_regs gsb_pnr_port_rec_fifo gsb_pnr_port_ptx_fifo
PNR_CFG = $(or $(PNR_CFG_$(UNIT)),$(if $(filter $(UNIT),$(PNR_PARTS)),GSB_CFG_LAYOUT,GSB_CFG_FULL))

# Top parameters, CFG unless the sub-module takes sizes of its own. A name
# that the top does not declare is ignored by the slang frontend.
PNR_PARAMS_gsb_cls_key  = NUM_PROFILES gsb_pkg::$(PNR_CFG).num_profiles
PNR_PARAMS_gsb_cls_exit = NP gsb_pkg::$(PNR_CFG).num_ports
export VERILOG_TOP_PARAMS = $(or $(PNR_PARAMS_$(UNIT)),CFG gsb_pkg::$(PNR_CFG))

# Port-domain sub-modules are timed against the port clock (see the SDC)
PNR_PORT_CLOCK_gsb_port_rx          = clk
PNR_PORT_CLOCK_gsb_port_tx          = clk
PNR_PORT_CLOCK_gsb_time_replica     = clk
PNR_PORT_PINS_gsb_pnr_port_rec_fifo = push wdata full wr_free
PNR_PORT_PINS_gsb_pnr_port_ptx_fifo = pop valid rdata rd_count
export GSB_PORT_CLOCK = $(PNR_PORT_CLOCK_$(UNIT))
export GSB_PORT_PINS  = $(PNR_PORT_PINS_$(UNIT))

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
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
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
# Pin-bound units get a larger die so that every port finds a slot. The
# die edge offers about ten pin slots per micron, and these settings leave
# a little under half of them free.
PNR_UTIL_gsb_control       = 30
PNR_UTIL_gsb_corr_regs     = 40
PNR_UTIL_gsb_cls_parse     = 16
PNR_UTIL_gsb_pnr_cls_match = 25
PNR_UTIL_gsb_cls_key       = 25
PNR_UTIL_gsb_cls_regs      = 9
PNR_UTIL_gsb_port_asm      = 35
# The correlator bank's die is set below instead
ifneq ($(UNIT),gsb_corr_bank)
  export CORE_UTILIZATION = $(or $(PNR_UTIL_$(UNIT)),45)
endif

# The detailed router's memory grows with the core area, about half a GB per
# 1,000 um2, so a die sized for its pins on one layer pair outgrows the
# machine. The units with the most pins place them on two layer pairs, one
# track apart, which gives about 36 slots per micron of edge.
PNR_WIDE_PINS = gsb_pnr_cls_match
ifneq ($(filter $(UNIT),$(PNR_WIDE_PINS)),)
  export IO_PLACER_H     = M4 M6
  export IO_PLACER_V     = M5 M7
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export CORE_ASPECT_RATIO = 1

# The correlator bank's 16 RAM tiles are 64-word macros at the layout size,
# which hold its sub-arrays without padding. They stand in two columns with
# their pins facing the logic between them, on a die of about 50%
# utilization. With 256-word macros its die outgrew the detailed router's
# memory at 45% and congested at 70%.
ifeq ($(UNIT),gsb_corr_bank)
  export DIE_AREA            = 0 0 190.08 400.14
  export CORE_AREA           = 2.16 2.16 187.92 397.98
  export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/gsb_corr_bank_macros.tcl
  # Ports on the left and right edges would pull their cells in behind the
  # tile columns, where no row is free
  export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
endif
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(or $(PNR_DENSITY_$(UNIT)),0.60)
export MACRO_PLACE_HALO  = 2 2

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# The RAMs get a clock tree of their own. With the default clusters of four
# pins and buffers kept off the macros, its long leaf nets clocked the
# statistics RAMs about 190 ps after the flops that write them, past what hold
# repair can buffer. One cluster per RAM, buffers over the RAM rows and a
# buffer every 40 um bring that skew within reach of the hold repair.
PNR_CTS_ARGS_gsb_hist = -sink_clustering_enable -repair_clock_nets \
                        -macro_clustering_size 2 -macro_clustering_max_diameter 10 \
                        -no_obstruction_aware -num_static_layers 1 \
                        -distance_between_buffers 40 -branching_point_buffers_distance 20
ifneq ($(strip $(PNR_CTS_ARGS_$(UNIT))),)
  export CTS_ARGS = $(PNR_CTS_ARGS_$(UNIT))
endif

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired after global routing against estimated parasitics, and the
# detailed route can take a few picoseconds back (a RAM macro's write port, 50
# ps of library hold time behind a heavily loaded clock leaf, lost 2.2 ps at
# BC this way). Repairing to a margin of 15 ps (the platform's time unit is
# the picosecond) keeps the routed design at or above zero.
export HOLD_SLACK_MARGIN = 15

# ----------------------------------------------------------------------------
# Build area
# ----------------------------------------------------------------------------
export WORK_HOME = $(PNR_ROOT)/build/pnr/$(UNIT)
export NUM_CORES ?= $(shell nproc)
