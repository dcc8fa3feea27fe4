# =============================================================================
# unit.mk : NTT unit test
# =============================================================================

NTT_SRC := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/ntt/ntt.f) \
           dv/unit/ntt/tb_vz_ntt.sv
NTT_VEC := $(BUILD)/ntt/vec

.PHONY: test-ntt

$(NTT_VEC)/seed.hex: dv/unit/ntt/gen_vectors.py
	$(PYTHON) dv/unit/ntt/gen_vectors.py $(NTT_VEC)

test-ntt: $(NTT_VEC)/seed.hex
	mkdir -p $(BUILD)/ntt/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,ntt) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_ntt -Mdir $(BUILD)/ntt/obj -o Vtb_vz_ntt $(NTT_SRC)
	$(BUILD)/ntt/obj/Vtb_vz_ntt $(VL_RUN) $(UNIT_SEL) +vec=$(NTT_VEC)
