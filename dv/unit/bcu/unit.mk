# =============================================================================
# unit.mk : basis conversion unit test
# =============================================================================

BCU_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/bcu/bcu.f) \
           dv/unit/bcu/tb_vz_bcu.sv
BCU_VEC := $(BUILD)/bcu/vec

.PHONY: test-bcu

$(BCU_VEC)/mod_q.hex: dv/unit/bcu/gen_vectors.py
	$(PYTHON) dv/unit/bcu/gen_vectors.py $(BCU_VEC)

test-bcu: $(BCU_VEC)/mod_q.hex
	mkdir -p $(BUILD)/bcu/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,bcu) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_bcu -Mdir $(BUILD)/bcu/obj -o Vtb_vz_bcu $(BCU_SRC)
	$(BUILD)/bcu/obj/Vtb_vz_bcu $(VL_RUN) $(UNIT_SEL) +vec=$(BCU_VEC)
