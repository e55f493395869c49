# The Makefile passes SMP_ROOT, the repository root.
SMP_BUILD := small
include $(SMP_ROOT)/syn/common.mk

export VERILOG_TOP_PARAMS = NUM_BARREL 8 NUM_ENDCAP 16

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
