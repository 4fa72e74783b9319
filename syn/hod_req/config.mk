# Host unit: dsy_hod_req
export DESIGN_NAME = dsy_hod_req
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
# 803 port bits against 117 um2 of cells: at 40% and again at 25% pin placement found too
# few sites (PPL-0024), so the pins go one track apart as in the ingress tile
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
include $(DSY_ROOT)/syn/unit.mk
