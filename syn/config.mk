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
MCB_MACROS_mcb_link_rx = fakeram7_64x28
MCB_MACROS_mcb_fabric_port =
MCB_MACROS_mcb_csr =
MCB_MACROS_mcb_out_tracker = fakeram7_128x64
MCB_MACROS_mcb_in_proxy = fakeram7_128x64
MCB_MACROS_mcb_snoop_engine = fakeram7_64x28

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
