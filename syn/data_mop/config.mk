# Miss-operation table of the data array, with the slot count the array gives it
export DESIGN_NAME = dsy_data_mop
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 SLOTS 8 MOP_W 3 FILL_WAIT 16
include $(DSY_ROOT)/syn/unit.mk
