# =============================================================================
# unit.mk : integrity unit testbench
# =============================================================================

INTEG_BUILD := $(BUILD)/integrity
INTEG_SRC   := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) \
               $(shell cat rtl/integrity/integrity.f) dv/unit/integrity/tb_vz_integrity.sv

.PHONY: test-integrity

test-integrity:
	mkdir -p $(INTEG_BUILD)/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,integrity) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_integrity \
	  -Mdir $(INTEG_BUILD)/obj -o tb_vz_integrity $(INTEG_SRC)
	$(INTEG_BUILD)/obj/tb_vz_integrity $(VL_RUN) $(UNIT_SEL)
