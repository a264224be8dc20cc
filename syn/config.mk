# Appleby-LLC slice layout at 256 KiB

APL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
APL_ROOT := $(abspath $(APL_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = apl_slice
export DESIGN_NICKNAME = apl_slice_256k

# One slice of the test configuration: 256 sets of 16 ways (256 KiB)
export VERILOG_TOP_PARAMS = SETS 256 NUM_SLICES 2 SLICE_ID 0
export VERILOG_DEFINES = -DAPL_SYNTH_MACROS
export VERILOG_INCLUDE_DIRS = $(APL_ROOT)/rtl/include
export VERILOG_FILES = $(addprefix $(APL_ROOT)/,$(filter-out +% -%,$(shell sed 's://.*::' $(APL_ROOT)/rtl/apl_llc.f)))
export SDC_FILE = $(APL_SYN_DIR)/apl.sdc

# RAM macros that the slice uses at this size
APL_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(APL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(APL_MACROS),$(LIB_DIR)/$(macro).lib)

# Slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with a margin of 15 ps. Without it the routed slice missed hold at the fast
# corner by up to 3.2 ps on short paths between neighbouring registers, whose clock skew
# grew after the repair.
export HOLD_SLACK_MARGIN = 15

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# The macros have no GDS of their own in the platform
export GDS_ALLOW_EMPTY = fake.*
