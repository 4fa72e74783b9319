# One client port; the ports differ only in the source number they compare and stamp
export DESIGN_NAME = dsy_client_port
# At 40% global route left 135 tracks overflowing around the 25 response-queue RAMs
export CORE_UTILIZATION = 30
include $(DSY_ROOT)/syn/unit.mk
