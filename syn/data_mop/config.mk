# Miss-operation table of the data array at 4 slots. The array builds it with 8, which is
# 79,585 cells, because every bank has its own pick over all the slots' sectors. Each slot
# is the same row at either size, and the pick is 4:1 here instead of 8:1.
export DESIGN_NAME = dsy_data_mop
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 SLOTS 4 MOP_W 2 FILL_WAIT 16
# 6,078 port bits need pins one track apart, and a die larger than the cells need
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
include $(DSY_ROOT)/syn/unit.mk
