# =============================================================================
# unit.mk : modular multiplier unit test
# =============================================================================

MODMUL_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) dv/unit/modmul/tb_vz_modmul.sv

.PHONY: test-modmul

test-modmul:
	mkdir -p $(BUILD)/modmul
	$(VERILATOR) $(VL_SIM) $(call unit_opt,modmul) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_modmul -Mdir $(BUILD)/modmul -o Vtb_vz_modmul $(MODMUL_SRC)
	$(BUILD)/modmul/Vtb_vz_modmul $(VL_RUN) $(UNIT_SEL)
