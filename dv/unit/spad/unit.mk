# =============================================================================
# unit.mk : scratchpad unit testbench
# =============================================================================

SPAD_BUILD := $(BUILD)/spad
SPAD_SRC   := rtl/pkg/vz_pkg.sv \
              rtl/common/vz_ram_1r1w.sv \
              rtl/common/vz_secded_enc.sv \
              rtl/common/vz_secded_dec.sv \
              $(shell cat rtl/spad/spad.f) \
              dv/unit/spad/tb_vz_spad.sv

.PHONY: test-spad


test-spad:
	@mkdir -p $(SPAD_BUILD)
	$(VERILATOR) $(VL_SIM) $(call unit_opt,spad) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_spad \
	  -Mdir $(SPAD_BUILD)/obj -o tb_vz_spad $(SPAD_SRC)
	$(SPAD_BUILD)/obj/tb_vz_spad $(VL_RUN) $(UNIT_SEL) | tee $(SPAD_BUILD)/tb_vz_spad.log
	@grep -q '^[0-9]* passed, 0 failed$$' $(SPAD_BUILD)/tb_vz_spad.log
