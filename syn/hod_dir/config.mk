# Host unit: dsy_hod_dir
export DESIGN_NAME = dsy_hod_dir
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32
# With a 2 um halo at 40% two buffers of a RAM's read data found no legal site between
# the 128 directory macros (DPL-0036)
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 4 4
include $(DSY_ROOT)/syn/unit.mk
