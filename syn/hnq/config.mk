# Ordering queue at 32 entries instead of 128. Below 32 the unit bench's throughput
# checks behind a stalled source fail, because too few entries are left to the others.
export DESIGN_NAME = dsy_hnq
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1 HNQ_DEPTH 32
include $(DSY_ROOT)/syn/unit.mk
