# Atomic ALU alone, synthesis and timing only
export PLATFORM = asap7
export DESIGN_NAME = dsy_atomic_alu
export DESIGN_NICKNAME = dsy_atomic_alu

export VERILOG_FILES = $(DSY_ROOT)/rtl/data/dsy_atomic_unpack.v $(DSY_ROOT)/rtl/data/dsy_atomic_alu.v
export VERILOG_INCLUDE_DIRS = $(DSY_ROOT)/rtl/include
export SDC_FILE = $(DSY_ROOT)/syn/atomic_alu/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
