# Ingress arbiter tile. It takes every source's request whole, about 6,000 port bits
# against 850 um2 of cells, so the die is sized for its pins rather than its cells.
export DESIGN_NAME = dsy_ingress
export CORE_UTILIZATION = 10
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The only congestion is along the pin ring, which cell inflation cannot relieve. With
# routability-driven placement the placer went back to its snapshot at every round and
# was still at 58% overflow after 5,000 iterations.
export GPL_ROUTABILITY_DRIVEN = 0
include $(DSY_ROOT)/syn/unit.mk
