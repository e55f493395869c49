# WRAPPER UNIT TESTS
BUILD ?= build
WRAPPERS_TB := dv/unit/wrappers

$(eval $(call VLT_TEST,test-sync,tb_smp_sync,$(WRAPPERS_TB)/tb_smp_sync.sv rtl/smp_sync.v))
$(eval $(call VLT_TEST,test-rst-sync,tb_smp_rst_sync,$(WRAPPERS_TB)/tb_smp_rst_sync.sv rtl/smp_rst_sync.v))
$(eval $(call VLT_TEST,test-ram-2c,tb_smp_ram_2c,$(WRAPPERS_TB)/tb_smp_ram_2c.sv rtl/smp_ram_2c.v))
$(eval $(call VLT_TEST,test-ram-sp,tb_smp_ram_sp,$(WRAPPERS_TB)/tb_smp_ram_sp.sv rtl/smp_ram_sp.v $(SIM_MODELS)))

TEST_TARGETS += test-sync test-rst-sync test-ram-2c test-ram-sp
