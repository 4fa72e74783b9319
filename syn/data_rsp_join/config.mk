# Response join of the data array
export DESIGN_NAME = dsy_data_rsp_join
include $(DSY_ROOT)/syn/unit.mk
