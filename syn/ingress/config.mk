# Ingress arbiter tile. It takes every source's request whole, about 6,000 port bits
# against 850 um2 of cells, so the die is sized for its pins rather than its cells.
export DESIGN_NAME = dsy_ingress
export CORE_UTILIZATION = 10
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
include $(DSY_ROOT)/syn/unit.mk
