# Copy-engine AXI port, source 4 of the small build
export DESIGN_NAME = dsy_axi_port
export DESIGN_NICKNAME = dsy_axi_port_ce
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 NUM_PARTS 1 SRC_ID 4
include $(DSY_ROOT)/syn/unit.mk
