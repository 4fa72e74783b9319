# Memory-port scheduler tile
export DESIGN_NAME = dsy_mem_sched
include $(DSY_ROOT)/syn/unit.mk
