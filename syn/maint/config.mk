# Maintenance engine tile
export DESIGN_NAME = dsy_maint
include $(DSY_ROOT)/syn/unit.mk
