# LINK PATH TESTS AND PROOF
# Receiver, synchronization buffer and frame monitor. Usable alone with
# make -f mk/link.mk.
BUILD ?= build
LINK_OUT := $(BUILD)/link
LINK_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
LINK_SBY ?= sby
LINK_SEED ?= 1
LINK_RTL := rtl/smp_link.v rtl/smp_link_rx.v rtl/smp_sync_buf.v rtl/smp_frame_mon.v \
            rtl/smp_crc8.v rtl/smp_sync.v rtl/smp_rst_sync.v rtl/smp_ram_2c.v
LINK_DV := dv/checkers/smp_link_rx_chk.sv dv/checkers/smp_sync_buf_chk.sv \
           dv/unit/link/tb_link_models.sv
LINK_DEPS := $(LINK_RTL) $(LINK_DV) $(wildcard rtl/include/*.vh)

# The include files hold constants of every unit, and Verilator 5.052 does
# not apply the include-file waiver to a design with bound checkers, so the
# testbenches waive UNUSEDPARAM themselves. Modules without a timescale run
# on the picosecond scale of the testbenches.
LINK_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) --x-assign unique --x-initial unique \
                  +incdir+rtl/include -Wno-UNUSEDPARAM --timescale 1ps/1fs
LINK_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(LINK_SEED)

.PHONY: test-link test-link-build test-sync-buf test-sync-buf-build formal-sync-buf formal-link-rx-eqv

$(LINK_OUT)/test-link/Vtb_smp_link: $(LINK_DEPS) dv/unit/link/tb_smp_link.sv $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(LINK_VERILATOR) $(LINK_VLT_FLAGS) --top-module tb_smp_link -Mdir $(@D) -o Vtb_smp_link \
	  $(LINK_RTL) $(LINK_DV) dv/unit/link/tb_smp_link.sv

# The model functions are inlined into one large process, which takes longer
# to compile at -Os than the whole test takes to run at -O1.
$(LINK_OUT)/test-sync-buf/Vtb_smp_sync_buf: $(LINK_DEPS) dv/unit/sync_buf/tb_smp_sync_buf.sv $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(LINK_VERILATOR) $(LINK_VLT_FLAGS) --top-module tb_smp_sync_buf -Mdir $(@D) -o Vtb_smp_sync_buf \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $(LINK_RTL) $(LINK_DV) dv/unit/sync_buf/tb_smp_sync_buf.sv

test-link-build: $(LINK_OUT)/test-link/Vtb_smp_link

test-sync-buf-build: $(LINK_OUT)/test-sync-buf/Vtb_smp_sync_buf

test-link: test-link-build
	cd $(LINK_OUT)/test-link && ./Vtb_smp_link $(LINK_RUN_FLAGS) $(call COVER_FILE,test-link)

# The phase map is written to build/link/test-sync-buf/sync_buf_map.txt.
test-sync-buf: test-sync-buf-build
	cd $(LINK_OUT)/test-sync-buf && ./Vtb_smp_sync_buf $(LINK_RUN_FLAGS) $(call COVER_FILE,test-sync-buf)

# Unbounded proofs (k-induction) for both link types with the slot read of
# each build, and cover traces that show the assumptions leave the window
# edges reachable.
formal-sync-buf:
	@rm -rf $(LINK_OUT)/formal-sync-buf
	@mkdir -p $(LINK_OUT)/formal-sync-buf
	@cd formal/sync_buf && $(LINK_SBY) -f --prefix ../../$(LINK_OUT)/formal-sync-buf/sync_buf \
	  sync_buf.sby > ../../$(LINK_OUT)/formal-sync-buf/sby.log 2>&1; \
	grep -E "DONE|ERROR" ../../$(LINK_OUT)/formal-sync-buf/sby.log
	@tasks=$$(grep -c "DONE (PASS" $(LINK_OUT)/formal-sync-buf/sby.log); \
	if [ "$$tasks" -eq 8 ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(LINK_OUT)/formal-sync-buf/sby.log; then \
	  echo "PASS: formal-sync-buf"; \
	else \
	  echo "FAIL: formal-sync-buf $$tasks of 8 tasks passed"; exit 1; \
	fi

# Mutant M023 against the design, with eqy (EQY_MUTANT in the Makefile).
$(eval $(call EQY_MUTANT,formal-link-rx-eqv,M023,link_rx_eqv,link_rx,smp_link_rx.v))

TEST_TARGETS += test-link test-sync-buf
FORMAL_TARGETS += formal-sync-buf
