# Tag pipeline of the default way count, 16 ways at 128 KiB
export DESIGN_NAME = dsy_tag_pipe
export DESIGN_NICKNAME = dsy_tag_pipe16
export CORE_UTILIZATION = 30
# With a 2 um halo two leaf clock buffers found no legal site in the channels between
# the register-file macros after the clock tree (DPL-0036)
export MACRO_PLACE_HALO = 4 4
UNIT_PARAMS = NUM_WAYS 16 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1
include $(DSY_ROOT)/syn/unit.mk
