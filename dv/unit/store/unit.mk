# =============================================================================
# unit.mk : store engine unit testbench
# =============================================================================

STORE_BUILD := $(BUILD)/store
STORE_SRC   := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) \
               $(shell cat rtl/store/store.f) dv/unit/store/tb_vz_store.sv

.PHONY: test-store

test-store:
	mkdir -p $(STORE_BUILD)/obj
	$(VERILATOR) $(VL_SIM) $(call unit_opt,store) +incdir+dv/unit/common --top-module tb_vz_store -Mdir $(STORE_BUILD)/obj \
	  -o tb_vz_store $(STORE_SRC)
	$(STORE_BUILD)/obj/tb_vz_store $(VL_RUN) $(UNIT_SEL)
