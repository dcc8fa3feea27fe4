# =============================================================================
# unit.mk : unit test of the common library modules
# =============================================================================

COMMON_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(wildcard dv/macros/*.sv) \
              dv/unit/common/tb_vz_common.sv

.PHONY: test-common

test-common:
	mkdir -p $(BUILD)/common
	$(VERILATOR) $(VL_SIM) $(call unit_opt,common) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_common -Mdir $(BUILD)/common -o Vtb_vz_common $(COMMON_SRC)
	$(BUILD)/common/Vtb_vz_common $(VL_RUN) $(UNIT_SEL)
