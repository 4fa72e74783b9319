# Write-back buffer tile
export DESIGN_NAME = dsy_wbb
include $(DSY_ROOT)/syn/unit.mk
