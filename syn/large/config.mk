# The Makefile passes SMP_ROOT, the repository root.
SMP_BUILD := large
include $(SMP_ROOT)/syn/common.mk

export VERILOG_TOP_PARAMS = NUM_BARREL 32 NUM_ENDCAP 72

# Timing is checked at floorplan level only, so the core is sized loosely.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.45
