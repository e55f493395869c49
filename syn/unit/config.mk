# The Makefile passes SMP_ROOT, the repository root, SMP_UNIT, one of the
# units below, and SMP_UNIT_BUILD, the build whose parameters it takes (small
# unless given). Layout runs the small build only.
SMP_UNIT_BUILD ?= small
SMP_BUILD := $(SMP_UNIT_BUILD)
include $(SMP_ROOT)/syn/common.mk

# UNITS
# Every unit of smp_top at the parameters of the build. Links of one type are
# the same netlist, so one barrel and one endcap link stand for all of them.
SMP_UNITS := timing regs link_barrel link_endcap calib cand_dec overlap xchg sort mult out_fmt l1 rate spy

module_timing := smp_timing
module_regs := smp_regs
module_link_barrel := smp_link
module_link_endcap := smp_link
module_calib := smp_calib
module_cand_dec := smp_cand_dec
module_overlap := smp_overlap
module_xchg := smp_xchg
module_sort := smp_sort
module_mult := smp_mult
module_out_fmt := smp_out_fmt
module_l1 := smp_l1
module_rate := smp_rate
module_spy := smp_spy

# The parameters smp_top passes at each build (rtl/include/smp_build.vh).
links_small := NUM_BARREL 8 NUM_ENDCAP 16
links_large := NUM_BARREL 32 NUM_ENDCAP 72
bounds_small := 40
bounds_large := 176
sort_small := KPS 20 NOUT 16 REC_W 24 KEY_W 11 SLICE_START 2
sort_large := KPS 88 NOUT 16 REC_W 26 KEY_W 13 SLICE_START 1
LINK_PARAMS := $(links_$(SMP_UNIT_BUILD))

params_timing := $(LINK_PARAMS)
params_regs := $(LINK_PARAMS) OVL_PAIRS 2 ISO_PAIRS 2 ISO_SELF 2 NBOUND $(bounds_$(SMP_UNIT_BUILD))
params_link_barrel := LINK_TYPE 0
params_link_endcap := LINK_TYPE 1
params_calib := $(LINK_PARAMS)
params_cand_dec := $(LINK_PARAMS)
params_overlap := $(LINK_PARAMS) OVL_PAIRS 2 ISO_PAIRS 2 ISO_SELF 2
params_xchg := $(LINK_PARAMS)
params_sort := $(sort_$(SMP_UNIT_BUILD))
params_mult := $(LINK_PARAMS)
params_out_fmt := $(LINK_PARAMS)
params_l1 := $(LINK_PARAMS)
params_rate := $(LINK_PARAMS) CNT_W 32
params_spy := $(LINK_PARAMS)

ifeq ($(filter $(SMP_UNIT),$(SMP_UNITS)),)
$(error SMP_UNIT must be one of: $(SMP_UNITS))
endif
ifeq ($(LINK_PARAMS),)
$(error SMP_UNIT_BUILD must be small or large)
endif

export DESIGN_NAME = $(module_$(SMP_UNIT))
export DESIGN_NICKNAME = smp_$(SMP_UNIT)
export VERILOG_TOP_PARAMS = $(params_$(SMP_UNIT))
export SDC_FILE = $(SMP_ROOT)/syn/unit/unit.sdc

# FLOORPLAN
# Units of registers and short paths place at 50% and a density of 0.60. The
# calibration engine, the overlap removal and the sorter are wide multiplexers
# and compare trees whose routing is the limit, so they start at 40% and 0.55. The
# register file, the candidate decoder and the exchange unit are bound by
# their pins (2,316, 2,071 and 1,878 at the small build's parameters) rather
# than their cells, and their die must be large enough to place every pin two
# tracks apart on its edge. The level-1 unit leaves room for its two macros
# and their halos, and so does the rate unit for its two counter banks.
utilization_default := 50
density_default := 0.60
utilization_calib := 40
density_calib := 0.55
utilization_overlap := 40
density_overlap := 0.55
utilization_sort := 40
density_sort := 0.55
utilization_regs := 25
density_regs := 0.55
utilization_cand_dec := 10
density_cand_dec := 0.55
utilization_xchg := 30
density_xchg := 0.55
utilization_l1 := 35
density_l1 := 0.55
utilization_rate := 35
density_rate := 0.55
utilization_spy := 35
density_spy := 0.55

export CORE_UTILIZATION = $(or $(utilization_$(SMP_UNIT)),$(utilization_default))
export PLACE_DENSITY = $(or $(density_$(SMP_UNIT)),$(density_default))

# REPAIR
# Hold is repaired with 20 ps to spare, because routing and extraction move
# short paths (outputs straight from registers) by a few picoseconds after
# the repair.
export HOLD_SLACK_MARGIN = 20
