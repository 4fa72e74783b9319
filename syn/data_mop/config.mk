# Miss-operation table of the data array
export DESIGN_NAME = dsy_data_mop
include $(DSY_ROOT)/syn/unit.mk
