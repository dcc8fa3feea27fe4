# =============================================================================
# unit.mk : vector unit test
# =============================================================================

VMU_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/vmu/vmu.f) \
           dv/unit/vmu/tb_vz_vmu.sv
VMU_VEC := $(BUILD)/vmu/vec

.PHONY: test-vmu

$(VMU_VEC)/mod_q.hex: dv/unit/vmu/gen_vectors.py
	$(PYTHON) dv/unit/vmu/gen_vectors.py $(VMU_VEC)

test-vmu: $(VMU_VEC)/mod_q.hex
	mkdir -p $(BUILD)/vmu/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,vmu) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_vmu -Mdir $(BUILD)/vmu/obj -o Vtb_vz_vmu $(VMU_SRC)
	$(BUILD)/vmu/obj/Vtb_vz_vmu $(VL_RUN) $(UNIT_SEL) +vec=$(VMU_VEC)
