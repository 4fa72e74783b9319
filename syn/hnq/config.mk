# Ordering queue at 40 entries instead of 128. At 32 and 36 the unit bench fails, on its
# throughput check behind a stalled source at 32 and on an assertion at 36.
export DESIGN_NAME = dsy_hnq
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1 HNQ_DEPTH 40
include $(DSY_ROOT)/syn/unit.mk
