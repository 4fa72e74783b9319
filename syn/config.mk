# OpenROAD flow configuration of the slice; the build size comes from DSY_CAPACITY_KIB
export PLATFORM = asap7
export DESIGN_NAME = dsy_l2_slice
export DESIGN_NICKNAME = dsy_l2_slice_$(DSY_CAPACITY_KIB)k

export VERILOG_FILES = $(shell sed -n 's|^\$${DSY_ROOT}|$(DSY_ROOT)|p' $(DSY_ROOT)/rtl/dsy_l2_slice.f)
export VERILOG_INCLUDE_DIRS = $(DSY_ROOT)/rtl/include
export VERILOG_DEFINES = -D DSY_ASAP7_MACROS
export VERILOG_TOP_PARAMS = CAPACITY_KIB $(DSY_CAPACITY_KIB)

export SDC_FILE = $(DSY_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1

# ABC maps with the area script: the speed script did not finish the ordering queue
# (about 130,000 gates into ABC) in 50 minutes. The area script still sizes and
# buffers against the clock.
export ABC_AREA = 1

# Memory macros used by the RAM wrappers
MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
# With a 2 um halo and two levels of clusters the macro placer found no place for the
# directory's macros (MPL-0040 on the u_hod.u_dir cluster), and with 1 um and one level it did
export MACRO_PLACE_HALO = 1 1
export RTLMP_MAX_LEVEL = 1
export GDS_ALLOW_EMPTY = fake.*
