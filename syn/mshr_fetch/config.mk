# MSHR fetch unit
export DESIGN_NAME = dsy_mshr_fetch
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
include $(DSY_ROOT)/syn/unit.mk
