# One data bank with its atomic ALU and data RAMs. The tile keeps the other parameters at
# their defaults, as it was signed off; at a given capacity the bank's rows do not depend on them.
export DESIGN_NAME = dsy_data_bank
UNIT_PARAMS =

# The bank's outputs driven through its issue logic came out up to 27 ps faster on
# extracted parasitics than on the global-route estimate that hold repair uses
export HOLD_SLACK_MARGIN = 40
include $(DSY_ROOT)/syn/unit.mk
