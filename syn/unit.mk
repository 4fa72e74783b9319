# Flow configuration shared by the hardened tiles. A tile's syn/<tile>/config.mk sets
# DESIGN_NAME and whatever differs from here, then includes this file.
export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(shell sed -n 's|^\$${DSY_ROOT}|$(DSY_ROOT)|p' $(DSY_ROOT)/rtl/dsy_l2_slice.f)
export VERILOG_INCLUDE_DIRS = $(DSY_ROOT)/rtl/include
export VERILOG_DEFINES = -D DSY_ASAP7_MACROS

# The small build, 128 KiB unless DSY_CAPACITY_KIB is given
UNIT_KIB = $(or $(DSY_CAPACITY_KIB),128)
UNIT_PARAMS ?= NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1
export VERILOG_TOP_PARAMS = CAPACITY_KIB $(UNIT_KIB) $(UNIT_PARAMS)
export SDC_FILE = $(DSY_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO ?= 2 2

# Hold is repaired 20 ps past zero, because the fast corner moves by about that much
# from placement estimates to extracted parasitics
export HOLD_SLACK_MARGIN ?= 20
export GDS_ALLOW_EMPTY = fake.*
