# OpenROAD-flow-scripts setup for mvu_top and its units on ASAP7

export PLATFORM      = asap7
export DESIGN_NAME  ?= mvu_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources
# SOURCE_ROOT holds a copy of rtl/, taken by the Makefile at the start of each run.
export SOURCE_ROOT  ?= $(abspath $(dir $(DESIGN_CONFIG))..)
export VERILOG_FILES = $(addprefix $(SOURCE_ROOT)/,$(filter %.sv,$(file < $(SOURCE_ROOT)/rtl/mvu_top.f)))
export VERILOG_INCLUDE_DIRS = $(SOURCE_ROOT)/rtl
export SDC_FILE      = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

# Reduced size, as a list of parameter and value pairs (ROB_DEPTH 16)
export VERILOG_TOP_PARAMS ?= $(DESIGN_SIZE)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export SYNTH_MEMORY_MAX_BITS ?= 4096

# SRAM and register-file macros. MVU_RAM_MACRO builds the RAM wrapper from
# fakeregfile_128x64 macros. Only synthesis defines it, so simulation, lint
# and elab keep the flop body.
export VERILOG_DEFINES = -D MVU_RAM_MACRO
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# The macro Liberty files have one corner only, so they are read at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# Placement and repair
# The target density is set a fifth of the way from an even spread of the
# cells over the core towards full rows (0.54 at 40 % utilization), below the
# platform's 0.60, to leave the detailed router room at the M1 pins.
export PLACE_DENSITY_LB_ADDON = 0.20
# Timing is repaired 20 ps past zero, because the routed, extracted
# parasitics differ from the global-route estimate that repair works on.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20

# Full-size netlist
# The top is synthesized with its units kept as modules, so cell counts and
# paths can be given per unit.
ifeq ($(DESIGN_NAME),mvu_top)
export SYNTH_HIERARCHICAL = 1
endif
