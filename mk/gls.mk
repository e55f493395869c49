# GATE-LEVEL CHECKS
# The ORFS synthesis netlist of the small build, as make synth-small writes it,
# runs under its RTL name through dv/gls/smp_top.v with the ASAP7 cell models
# of the platform and the macro models of dv/models. Not in CI.
BUILD ?= build
GLS_OUT := $(BUILD)/gls
GLS_ORFS_NETLIST := $(BUILD)/synth-small/orfs/results/asap7/smp_small/base/1_2_yosys.v
GLS_NETLIST := $(GLS_OUT)/smp_top_netlist.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_IVERILOG ?= iverilog
GLS_VVP ?= vvp
GLS_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
GLS_PYTHON ?= python3
GLS_VLT_JOBS ?= 4

GLS_X_TB := dv/gls/tb_smp_gls.v dv/gls/smp_gls_link.v
GLS_RTL := $(shell grep -E '^rtl/.*\.v$$' rtl/smp_small.f)
GLS_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v dv/models/fakeram_256x64.v \
              dv/models/fakeram7_64x28.v

# Icarus takes the platform models as they are, flops included. Verilator has
# no UDP tables, so dv/gls/smp_gls_cells.v stands in for the sequential cell
# file with the two flop cells that the netlist uses.
GLS_ICARUS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_VLT_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GLS_CELL_DIR)/*RVT*.v)) \
                $(GLS_CELL_DIR)/empty.v dv/gls/smp_gls_cells.v

# The top-level test and its model options are those of test-top-l1.
GLS_TOP_TEST := l1
GLS_TOP_SEED := 31
GLS_TOP_WATCHDOG := 1200000
GLS_TOP_MODEL_OPTS = --constant-age --readout --require record_compared,event_checked,busy_from_threshold,busy_low
GLS_TOP_TB := dv/gls/tb_smp_gls.vlt dv/top/tb_smp_top.vlt dv/top/smp_tb_pkg.sv dv/top/smp_tb_if.sv \
              dv/top/smp_tb_env_pkg.sv dv/top/smp_tb_link.sv dv/top/smp_tb_txmon.sv dv/top/smp_tb_romon.sv \
              dv/top/tb_smp_top.sv dv/checkers/smp_apb_chk.sv dv/checkers/smp_axis_chk.sv
GLS_TOP_VLT_FLAGS := --binary --timing -Wall --assert --x-assign unique --x-initial unique \
                     -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1' -DSMP_GLS \
                     +incdir+dv/top -GNUM_BARREL=8 -GNUM_ENDCAP=16

.PHONY: gls gls-netlist gls-x-rtl gls-x-netlist gls-top

gls: gls-x-rtl gls-x-netlist gls-top

# NETLIST
# The whole-build step of synth-small, in its work folder, without the unit
# runs. ORFS redoes it when the RTL has changed. The copy renames the module
# so that the wrapper can take the RTL name.
gls-netlist:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: gls-netlist FLOW_HOME does not name an OpenROAD-flow-scripts flow directory"; exit 1; }
	@mkdir -p $(GLS_OUT)
	$(MAKE) -j$(ORFS_JOBS) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/small/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/synth-small/orfs SMP_ROOT=$(CURDIR) synth > $(GLS_OUT)/synth.log 2>&1 || \
	  { tail -n 20 $(GLS_OUT)/synth.log; echo "FAIL: gls-netlist synthesis"; exit 1; }
	@test -s $(GLS_ORFS_NETLIST) || { echo "FAIL: gls-netlist $(GLS_ORFS_NETLIST) missing"; exit 1; }
	@sed -E 's/^module smp_top *\(/module smp_top_netlist(/' $(GLS_ORFS_NETLIST) > $(GLS_NETLIST).tmp
	@grep -q '^module smp_top_netlist(' $(GLS_NETLIST).tmp || { echo "FAIL: gls-netlist no module smp_top in $(GLS_ORFS_NETLIST)"; exit 1; }
	@cmp -s $(GLS_NETLIST).tmp $(GLS_NETLIST) && rm $(GLS_NETLIST).tmp || mv $(GLS_NETLIST).tmp $(GLS_NETLIST)

# RESET FROM UNKNOWN STATE
# $(1) target, $(2) sources under test
define GLS_X_RUN
	@rm -rf $(GLS_OUT)/$(1)
	@mkdir -p $(GLS_OUT)/$(1)
	$(GLS_IVERILOG) -g2005-sv -s tb_smp_gls -I rtl/include -I rtl -o $(GLS_OUT)/$(1)/sim \
	  $(GLS_X_TB) $(2) $(GLS_MODELS) > $(GLS_OUT)/$(1)/build.log 2>&1 || \
	  { tail -n 40 $(GLS_OUT)/$(1)/build.log; echo "FAIL: $(1) build"; exit 1; }
	@$(GLS_VVP) -n $(GLS_OUT)/$(1)/sim > $(GLS_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|FAIL|SIM-|gls:)' $(GLS_OUT)/$(1)/sim.log || true
	@grep -q '^SIM-PASS' $(GLS_OUT)/$(1)/sim.log && echo "PASS: $(1)" || { echo "FAIL: $(1)"; exit 1; }
endef

gls-x-rtl:
	$(call GLS_X_RUN,gls-x-rtl,$(GLS_RTL))

gls-x-netlist: gls-netlist
	@test -d "$(GLS_CELL_DIR)" || { echo "FAIL: gls-x-netlist no cell models in $(GLS_CELL_DIR)"; exit 1; }
	$(call GLS_X_RUN,gls-x-netlist,dv/gls/smp_top.v $(GLS_NETLIST) $(GLS_ICARUS_CELLS))

# TOP-LEVEL TEST ON THE NETLIST
# Verilating the netlist takes 10 to 16 minutes and 3.4 GB, so the binary is
# rebuilt only when the netlist copy or a testbench file has changed.
GLS_TOP_BIN := $(GLS_OUT)/top-build/Vtb_smp_top
GLS_TOP_DEPS := $(GLS_TOP_TB) $(wildcard dv/top/*.svh) dv/gls/smp_top.v dv/gls/smp_gls_cells.v $(GLS_MODELS)

$(GLS_TOP_BIN): $(GLS_NETLIST) $(GLS_TOP_DEPS)
	@test -d "$(GLS_CELL_DIR)" || { echo "FAIL: gls-top no cell models in $(GLS_CELL_DIR)"; exit 1; }
	@mkdir -p $(@D)
	$(GLS_VERILATOR) $(GLS_TOP_VLT_FLAGS) -j $(GLS_VLT_JOBS) --top-module tb_smp_top -Mdir $(@D) \
	  -o Vtb_smp_top $(GLS_TOP_TB) dv/gls/smp_top.v $(GLS_NETLIST) $(GLS_VLT_CELLS) $(GLS_MODELS) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; echo "FAIL: gls-top build"; exit 1; }

gls-top: gls-netlist
	@$(MAKE) $(GLS_TOP_BIN)
	@rm -rf $(GLS_OUT)/gls-top
	@mkdir -p $(GLS_OUT)/gls-top
	@$(GLS_TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$(GLS_TOP_SEED) +seed=$(GLS_TOP_SEED) \
	  +test=$(GLS_TOP_TEST) +watchdog=$(GLS_TOP_WATCHDOG) +logdir=$(GLS_OUT)/gls-top > $(GLS_OUT)/gls-top/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|%Error|%Warning)' $(GLS_OUT)/gls-top/sim.log || true
	@$(GLS_PYTHON) dv/model/smp_check.py $(GLS_OUT)/gls-top --name gls-top $(GLS_TOP_MODEL_OPTS)
