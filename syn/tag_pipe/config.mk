# Tag pipeline alone, 1 MiB unless DSY_CAPACITY_KIB is given, with its RAMs on the platform's macros
export PLATFORM = asap7
export DESIGN_NAME = dsy_tag_pipe
export DESIGN_NICKNAME = dsy_tag_pipe

export VERILOG_FILES = $(DSY_ROOT)/rtl/common/dsy_ram_1r1w.v \
  $(wildcard $(DSY_ROOT)/rtl/pipe/*.v)
export VERILOG_INCLUDE_DIRS = $(DSY_ROOT)/rtl/include
export VERILOG_DEFINES = -D DSY_ASAP7_MACROS
export VERILOG_TOP_PARAMS = CAPACITY_KIB $(or $(DSY_CAPACITY_KIB),1024)
export SDC_FILE = $(DSY_ROOT)/syn/tag_pipe/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# At 40% global route left 7,544 tracks overflowing, most of them on M6
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
