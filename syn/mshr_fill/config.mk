# MSHR fill unit with its beat FIFO and keep-mask RAMs, as the MSHR file builds it
export DESIGN_NAME = dsy_mshr_fill
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 FILL_DEPTH 4
include $(DSY_ROOT)/syn/unit.mk
