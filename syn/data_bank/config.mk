# One data bank with its atomic ALU, 1 MiB unless DSY_CAPACITY_KIB is given, with its RAMs on the platform's macros
export PLATFORM = asap7
export DESIGN_NAME = dsy_data_bank
export DESIGN_NICKNAME = dsy_data_bank

BANK_FILES = common/dsy_fifo.v common/dsy_ram_1p.v data/dsy_secded_enc.v data/dsy_secded_dec.v \
  data/dsy_atomic_unpack.v data/dsy_atomic_alu.v data/dsy_atomic_stage.v data/dsy_data_modify.v \
  data/dsy_data_word.v data/dsy_data_bank_queue.v data/dsy_data_bank_issue.v \
  data/dsy_data_bank_read.v data/dsy_data_bank_merge.v data/dsy_data_bank_scrub.v \
  data/dsy_data_bank_event.v data/dsy_data_bank.v
export VERILOG_FILES = $(addprefix $(DSY_ROOT)/rtl/,$(BANK_FILES))
export VERILOG_INCLUDE_DIRS = $(DSY_ROOT)/rtl/include
export VERILOG_DEFINES = -D DSY_ASAP7_MACROS
export VERILOG_TOP_PARAMS = CAPACITY_KIB $(or $(DSY_CAPACITY_KIB),1024)
export SDC_FILE = $(DSY_ROOT)/syn/data_bank/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

MACROS = fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
