# One data bank with its atomic ALU and data RAMs. The tile keeps the other parameters at
# their defaults, as it was signed off; at a given capacity the bank's rows do not depend on them.
export DESIGN_NAME = dsy_data_bank
UNIT_PARAMS =
include $(DSY_ROOT)/syn/unit.mk
