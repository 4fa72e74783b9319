# One client port; the ports differ only in the source number they compare and stamp
export DESIGN_NAME = dsy_client_port
include $(DSY_ROOT)/syn/unit.mk
