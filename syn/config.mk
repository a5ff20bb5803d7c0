# Konya-LBIST on ASAP7

# Paths
KL_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
KL_ROOT := $(abspath $(KL_SYN_DIR)/..)

# Design
# KL_TOP and KL_RTL_FILES can be overridden to run a subset of the units.
KL_TOP ?= kl_top
KL_RTL_FILES ?= $(filter rtl/%.sv,$(shell cat $(KL_ROOT)/rtl/kl_rtl.f))

export DESIGN_NAME = $(KL_TOP)
export DESIGN_NICKNAME = $(KL_TOP)
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(KL_ROOT)/,$(KL_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(KL_ROOT)/rtl
export VERILOG_DEFINES = -D KL_ASAP7
export SDC_FILE = $(KL_SYN_DIR)/constraints.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2353

# Synthesis
# Keep every module so that cells can be counted per unit.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Table macros
# The seed and golden tables use one 128 x 64 macro each, the mask table
# one 64 x 256 macro.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export POST_FLOORPLAN_TCL = $(KL_SYN_DIR)/floorplan_timing.tcl
