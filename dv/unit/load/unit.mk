# =============================================================================
# unit.mk : load engine unit test
# =============================================================================

LOAD_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/load/load.f) \
            dv/unit/load/tb_vz_load.sv

.PHONY: test-load

test-load:
	mkdir -p $(BUILD)/load
	$(VERILATOR) $(VL_SIM) $(call unit_opt,load) +incdir+dv/unit/common --top-module tb_vz_load -Mdir $(BUILD)/load -o Vtb_vz_load $(LOAD_SRC)
	$(BUILD)/load/Vtb_vz_load $(VL_RUN) $(UNIT_SEL)
