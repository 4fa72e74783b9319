# Ordering queue at 32 entries. At 128 entries it is about 180,000 cells, and every entry
# is the same row of the collapsing array, so a short queue keeps each path of the full one.
export DESIGN_NAME = dsy_hnq
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1 HNQ_DEPTH 32
include $(DSY_ROOT)/syn/unit.mk
