# Maunder-CCB ASAP7 flow config

MCB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
MCB_FILELIST ?= $(MCB_ROOT)/rtl/mcb_2s.f

export PLATFORM = asap7
export DESIGN_NAME ?= mcb_bridge_4s
export TMPDIR = /tmp

# Sources from the file list, without the simulation models
MCB_SOURCES := $(filter %.v %.sv,$(shell cat $(MCB_FILELIST)))
export VERILOG_FILES = $(addprefix $(MCB_ROOT)/,$(filter-out rtl/common/sim/%,$(MCB_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(MCB_ROOT)/rtl/include $(MCB_ROOT)/rtl/common
export VERILOG_DEFINES = -DMCB_ASAP7
export SDC_FILE = $(MCB_ROOT)/syn/constraint.sdc

# Top parameters of a unit run, as name and value pairs (MCB_TOP_PARAMS="SETS 256")
export VERILOG_TOP_PARAMS = $(MCB_TOP_PARAMS)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep the units of a full top
# A flattened top is too large for one ABC run, so every module above about
# 1,000 NAND2 equivalents keeps its boundary and is mapped by its own ABC run.
# Timing is still of the whole netlist, across the kept boundaries.
MCB_FULL_TOPS = mcb_bridge_2s mcb_bridge_4s
ifneq ($(filter $(DESIGN_NAME),$(MCB_FULL_TOPS)),)
  export SYNTH_HIERARCHICAL ?= 1
  export SYNTH_MINIMUM_KEEP_SIZE ?= 1000
endif

# RAM macros picked by mcb_ram_sp in each design
MCB_MACROS_ALL = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
                 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
                 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
MCB_MACROS_mcb_link_tx = fakeram7_128x64
MCB_MACROS_mcb_link_rx = fakeram7_64x28 fakeram7_64x256
MCB_MACROS_mcb_fabric_port =
MCB_MACROS_mcb_csr =
MCB_MACROS_mcb_out_tracker = fakeram7_128x64 fakeram7_64x28 fakeram7_64x256
MCB_MACROS_mcb_in_proxy = fakeram7_128x64 fakeram7_64x28 fakeram7_64x256
MCB_MACROS_mcb_snoop_engine = fakeram7_64x28 fakeram7_64x256

# A design without its own list gets every macro the wrapper can pick.
# Unused LEFs and LIBs cost nothing, and a missing one stops synthesis.
ifeq ($(origin MCB_MACROS_$(DESIGN_NAME)),undefined)
  MCB_MACROS = $(MCB_MACROS_ALL)
else
  MCB_MACROS = $(MCB_MACROS_$(DESIGN_NAME))
endif

export ADDITIONAL_LEFS = $(foreach macro,$(MCB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MCB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export MACRO_PLACE_HALO = 2 2

# Layout build
# The 2S bridge at these sizes gives each unit its parameters. The filter keeps
# 4,096 entries as 256 sets of 16 ways.
MCB_PNR_PARAMS ?= FILTER_SETS 256 FILTER_WAYS 16 \
                  TRACKER_ENTRIES 16 RSNP_ENTRIES 8 PROXY_ENTRIES 16 GRANT_ENTRIES 16 \
                  SNOOP_ENTRIES 16 SNOOP_RESERVED 4 REQ_CREDITS_MAX 16 SNP_CREDITS 8 \
                  RSP_CREDITS 16 DAT_CREDITS 16 RSP_DEPTH 16 DAT_DEPTH 16 SEQ_W 8
MCB_PNR_UNITS ?= mcb_reset_sync mcb_csr mcb_bridge_rx_route mcb_bridge_tx_route \
                 mcb_bridge_events mcb_fabric_port mcb_link_tx mcb_link_rx \
                 mcb_filter_top mcb_snoop_engine mcb_out_tracker mcb_in_proxy

ifeq ($(MCB_PNR),1)
  # Smaller arrays can map to other macro shapes than the full build
  MCB_MACROS = $(MCB_MACROS_ALL)

  # Floorplan and placement
  # The reset synchronizer is two flops, too few for a core drawn from its
  # utilization to hold a row, so its die is given.
  ifeq ($(DESIGN_NAME),mcb_reset_sync)
    export DIE_AREA ?= 0 0 20 20
    export CORE_AREA ?= 2 2 18 18
  else ifneq ($(filter $(DESIGN_NAME),mcb_bridge_rx_route mcb_bridge_tx_route),)
    # The two route units are mostly wiring between about 4,000 pins, so their
    # die is sized for the pins rather than for the cells
    export DIE_AREA ?= 0 0 70 70
    export CORE_AREA ?= 5 5 65 65
  else
    export CORE_UTILIZATION ?= 40
  endif
  export PLACE_DENSITY_LB_ADDON ?= 0.20

  # Pack pins one track apart, because the die that the cells need is too
  # small for the wide buses of most units at the default two
  export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

  # Repair every violating endpoint, with some hold margin left for routing
  export TNS_END_PERCENT = 100
  export SETUP_SLACK_MARGIN ?= 0
  export HOLD_SLACK_MARGIN ?= 20

  export PRE_CTS_TCL = $(MCB_ROOT)/syn/pnr_repair.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(MCB_ROOT)/syn/pnr_repair.tcl

  # Corner figures and routing completeness for the sign-off check
  export POST_FINAL_REPORT_TCL = $(MCB_ROOT)/syn/pnr_report.tcl
endif
