# Konya-LBIST on ASAP7

# Paths
KL_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
KL_ROOT := $(abspath $(KL_SYN_DIR)/..)

# Design
# KL_TOP selects the block (kl_top or kl_mbist_top), and KL_RTL_FILES can be
# overridden to run a subset of its units.
KL_TOP ?= kl_top
ifneq ($(filter kl_mbist%,$(KL_TOP)),)
KL_RTL_LIST := rtl/kl_mbist_rtl.f
KL_MACROS := fakeram7_256x34 fakeram7_2048x39 fakeram7_64x256
else ifneq ($(filter kl_ssn%,$(KL_TOP)),)
KL_RTL_LIST := rtl/kl_ssn_rtl.f
KL_MACROS :=
else
KL_RTL_LIST := rtl/kl_rtl.f
KL_MACROS := fakeram7_128x64 fakeram7_64x256
endif
KL_RTL_FILES ?= $(filter rtl/%.sv,$(shell cat $(KL_ROOT)/$(KL_RTL_LIST)))

export DESIGN_NAME = $(KL_TOP)
export DESIGN_NICKNAME = $(KL_TOP)
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(KL_ROOT)/,$(KL_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(KL_ROOT)/rtl
export VERILOG_DEFINES = -D KL_ASAP7
export SDC_FILE = $(KL_SYN_DIR)/constraints.sdc
# The streaming-scan network runs on the 50 MHz test clock alone
ifneq ($(filter kl_ssn%,$(KL_TOP)),)
export ABC_CLOCK_PERIOD_IN_PS = 20000
else
export ABC_CLOCK_PERIOD_IN_PS = 2353
endif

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

# Macros
# The LBIST block uses one 128 x 64 macro for each of the seed and golden
# tables and one 64 x 256 macro for the mask table. The memory BIST reference
# configuration tests a 256 x 34, a 2048 x 39 and a 64 x 256 macro.
export ADDITIONAL_LEFS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# The 2048 x 39 macro of the memory BIST is 166.6 um tall, more than the side
# of a square core at 40 % utilization, so that block gets a fixed core.
ifneq ($(filter kl_mbist%,$(KL_TOP)),)
export DIE_AREA = 0 0 200 200
export CORE_AREA = 2 2 198 198
else
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export POST_FLOORPLAN_TCL = $(KL_SYN_DIR)/floorplan_timing.tcl
