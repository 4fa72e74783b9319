# Ingress arbiter tile
export DESIGN_NAME = dsy_ingress
include $(DSY_ROOT)/syn/unit.mk
