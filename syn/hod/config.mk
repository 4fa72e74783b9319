# Host-ownership unit whole, for make time_unit
export DESIGN_NAME = dsy_hod
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
include $(DSY_ROOT)/syn/unit.mk
