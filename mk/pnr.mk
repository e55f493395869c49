# SYNTHESIS
# Flop count of the receivers, buffers and monitors, ORFS synthesis and timing
# of the synthesized large build at both corners, and the cells and area of
# every unit at the parameters of the large build.
FLOP_LIMIT := 80000
FLOP_MODULES := smp_link_rx smp_sync_buf smp_frame_mon
# The flow's make gets its own job count, so that an outer -j never starts a
# rule of the flow twice into one work folder (its synthesis rule writes the
# netlist and the SDC file as two targets).
ORFS_JOBS ?= 1
ORFS_MAKE = $(MAKE) -j$(ORFS_JOBS) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
            WORK_HOME=$(CURDIR)/$(BUILD)/$(2) SMP_ROOT=$(CURDIR)
FLOW_CHECK = test -d "$(FLOW_HOME)" || \
  { echo "$(1): FAIL FLOW_HOME does not name an OpenROAD-flow-scripts flow directory"; exit 1; }

synth: synth-flops synth-timing synth-units-large

synth-flops:
	@$(PYTHON) scripts/flops.py --filelist rtl/smp_large.f $(addprefix --param ,$(PARAMS_large)) \
	  --limit $(FLOP_LIMIT) --out $(BUILD)/synth/flops.txt $(FLOP_MODULES)

# Cell count and area of a synthesized build: $(1) work folder, $(2) build.
SYNTH_STAT = awk '/ cells$$/ { cells = $$1 } /Chip area for module/ { area = $$NF } \
  END { if (cells == "" || area == "") { print "synth $(2): FAIL no cell count in $(1)"; exit 1 } \
  printf "synth $(2): %d cells, %.0f um2\n", cells, area }' \
  $(1)/reports/asap7/smp_$(2)/base/synth_stat.txt

# The synthesized netlist is timed as it is. The floorplan step of the flow
# adds nothing before placement but an hour of repair on the unbuffered reset
# network of the large build, whose recovery is not timed before placement.
synth-timing:
	@$(call FLOW_CHECK,synth)
	$(call ORFS_MAKE,large,synth/orfs) synth
	@$(call SYNTH_STAT,$(BUILD)/synth/orfs,large)
	@bash scripts/sta.sh large $(BUILD)/synth/orfs synth $(BUILD)/synth/timing.txt

# Synthesis of the small build, for its cell count before layout, and the
# cells and area of its units.
synth-small: synth-units-small
	@$(call FLOW_CHECK,synth)
	$(call ORFS_MAKE,small,synth-small/orfs) synth
	@$(call SYNTH_STAT,$(BUILD)/synth-small/orfs,small)

# UNITS
# Every unit of smp_top is synthesized alone from syn/unit/config.mk at the
# parameters of a build, and scripts/pnr_table.py multiplies the links by
# their count. Unit runs are single-threaded, so SYNTH_JOBS run at once.
PNR_UNITS := sort overlap link_endcap link_barrel regs calib l1 rate spy mult cand_dec xchg out_fmt timing
SYNTH_JOBS ?= 2
UNIT_COUNTS_small := link_barrel=8 link_endcap=16
UNIT_COUNTS_large := link_barrel=32 link_endcap=72
UNIT_MAKE = $(MAKE) -j$(ORFS_JOBS) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk SMP_ROOT=$(CURDIR) \
            SMP_UNIT=$(1) SMP_UNIT_BUILD=$(2) WORK_HOME=$(CURDIR)/$(BUILD)/$(3)

define UNIT_SYNTH
.PHONY: synth-unit-$(1)-$(2)
synth-unit-$(1)-$(2):
	@$$(call FLOW_CHECK,synth)
	@mkdir -p $(BUILD)/synth-units-$(1)
	@echo "synth $(1) $(2)"
	@$$(call UNIT_MAKE,$(2),$(1),synth-units-$(1)/$(2)) synth > $(BUILD)/synth-units-$(1)/$(2).log 2>&1 < /dev/null || \
	  { echo "synth $(1) $(2): FAIL see $(BUILD)/synth-units-$(1)/$(2).log"; exit 1; }
endef
$(foreach build,small large,$(foreach unit,$(PNR_UNITS),$(eval $(call UNIT_SYNTH,$(build),$(unit)))))

define UNIT_SYNTH_TABLE
.PHONY: synth-units-$(1)
synth-units-$(1):
	@$$(MAKE) -k -j$$(SYNTH_JOBS) $$(addprefix synth-unit-$(1)-,$$(PNR_UNITS)) || true
	@$$(PYTHON) scripts/pnr_table.py synth --work $$(BUILD)/synth-units-$(1) --build $(1) \
	  $$(addprefix --count ,$$(UNIT_COUNTS_$(1))) --out $$(BUILD)/synth-units-$(1)/table.md $$(PNR_UNITS)
endef
$(foreach build,small large,$(eval $(call UNIT_SYNTH_TABLE,$(build))))

# LAYOUT
# The small build is laid out unit by unit, each from syn/unit/config.mk and
# syn/unit/unit.sdc, up to the final database with extracted parasitics, and
# timed at both corners. PNR_JOBS units run side by side with PNR_CORES
# threads each. The largest units come first in PNR_UNITS.
PNR_JOBS ?= 2
PNR_CORES ?= 4

define UNIT_PNR
.PHONY: pnr-$(1)
pnr-$(1):
	@$$(call FLOW_CHECK,pnr)
	@mkdir -p $(BUILD)/pnr
	@echo "pnr $(1), log $(BUILD)/pnr/$(1).log"
	@$$(call UNIT_MAKE,$(1),small,pnr/$(1)) NUM_CORES=$(PNR_CORES) finish > $(BUILD)/pnr/$(1).log 2>&1 < /dev/null || \
	  { echo "pnr $(1): FAIL see $(BUILD)/pnr/$(1).log"; exit 1; }
	@bash scripts/sta.sh $(1) $(BUILD)/pnr/$(1) final $(BUILD)/pnr/$(1)/timing.txt
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call UNIT_PNR,$(unit))))

pnr:
	@$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	@$(PYTHON) scripts/pnr_table.py pnr --work $(BUILD)/pnr --out $(BUILD)/pnr/table.md $(PNR_UNITS)
