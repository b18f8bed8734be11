# ORFS design configuration for sx_top on ASAP7

SX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME ?= sx_top
export PLATFORM    = asap7

# Sources from the shipped file list
# A .f file names one file, one nested list (-f) or one include folder per line.
# The guard on $(1) is there because ORFS expands every variable once, this
# one included, when it records the flow settings.
sx_file_list = $(if $(1),$(foreach entry,$(shell sed -e 's|//.*||' -e 's|^-f[[:space:]]*|-f=|' $(SX_ROOT)/$(1)),$(if $(filter -f=%,$(entry)),$(call sx_file_list,$(patsubst -f=%,%,$(entry))),$(entry))))
SX_ENTRIES := $(call sx_file_list,rtl/sx_top.f)

export VERILOG_FILES        = $(addprefix $(SX_ROOT)/,$(filter-out +incdir+%,$(SX_ENTRIES))) \
                              $(SX_ROOT)/syn/asap7_macros_bb.v
export VERILOG_INCLUDE_DIRS = $(addprefix $(SX_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(SX_ENTRIES))))
export VERILOG_DEFINES      = -D SX_ASAP7_MACROS
export SDC_FILE             = $(SX_ROOT)/syn/constraints.sdc

# Synthesis
# The whole block keeps its large modules as hierarchy, because ABC on the
# flattened block did not finish in an hour.
export SYNTH_HDL_FRONTEND = slang
ifeq ($(DESIGN_NAME),sx_top)
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 20000
endif
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Memory macros placed by the RAM wrappers
SX_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 \
            fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(SX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export MACRO_PLACE_HALO = 2 2

# Hold repair margin
# The last hold repair runs after global route, and detailed routing then
# moves hold slack by up to about 40 ps on a unit's outputs, so we repair
# hold to 50 ps.
export HOLD_SLACK_MARGIN ?= 50

# Layout of one unit at a time
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
