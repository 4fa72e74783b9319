# Tag pipeline with its tag, mask and PLRU RAMs, 8 ways
export DESIGN_NAME = dsy_tag_pipe
export DESIGN_NICKNAME = dsy_tag_pipe
# At 40% global route left 7,544 tracks overflowing, most of them on M6
export CORE_UTILIZATION = 30
include $(DSY_ROOT)/syn/unit.mk
