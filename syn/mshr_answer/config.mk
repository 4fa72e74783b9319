# MSHR answer unit with the slot counts that the MSHR file gives it
export DESIGN_NAME = dsy_mshr_answer
UNIT_PARAMS = NUM_WAYS 8 NUM_PORTS 4 NUM_MSHRS 32 ANSWER_SLOTS 16 LIST_SLOTS 4
include $(DSY_ROOT)/syn/unit.mk
