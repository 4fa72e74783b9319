# Host unit: dsy_hod_wb
export DESIGN_NAME = dsy_hod_wb
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
include $(DSY_ROOT)/syn/unit.mk
