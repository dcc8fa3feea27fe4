# =============================================================================
# unit.mk : automorphism unit test
# =============================================================================

AUT_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/aut/aut.f) \
           dv/unit/aut/tb_vz_aut.sv
AUT_VEC := $(BUILD)/aut/vec

.PHONY: test-aut

$(AUT_VEC)/tp16_exp.hex: dv/unit/aut/gen_vectors.py
	$(PYTHON) dv/unit/aut/gen_vectors.py $(AUT_VEC)

test-aut: $(AUT_VEC)/tp16_exp.hex
	mkdir -p $(BUILD)/aut/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,aut) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_aut -Mdir $(BUILD)/aut/obj -o Vtb_vz_aut $(AUT_SRC)
	$(BUILD)/aut/obj/Vtb_vz_aut $(VL_RUN) $(UNIT_SEL) +vec=$(AUT_VEC)
