# Register and error-log tile
export DESIGN_NAME = dsy_regs
include $(DSY_ROOT)/syn/unit.mk
