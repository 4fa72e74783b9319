# Host unit: dsy_hod_req
export DESIGN_NAME = dsy_hod_req
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
# 803 port bits need a 77 um perimeter, and 40% gave 66 um (PPL-0024)
export CORE_UTILIZATION = 25
include $(DSY_ROOT)/syn/unit.mk
