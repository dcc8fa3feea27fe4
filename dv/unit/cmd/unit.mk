# =============================================================================
# unit.mk : command processor unit test
# =============================================================================

CMD_BUILD := $(BUILD)/cmd
CMD_SRC   := rtl/pkg/vz_pkg.sv $(shell cat rtl/common/common.f) $(shell cat rtl/cmd/cmd.f) \
             dv/unit/cmd/tb_vz_cmd.sv

.PHONY: test-cmd

test-cmd:
	@mkdir -p $(CMD_BUILD)
	$(VERILATOR) $(VL_SIM) $(call unit_opt,cmd) --timescale 1ns/1ps +incdir+dv/unit/common --top-module tb_vz_cmd \
	  -Mdir $(CMD_BUILD)/obj -o Vtb_vz_cmd $(CMD_SRC)
	$(CMD_BUILD)/obj/Vtb_vz_cmd $(VL_RUN) $(UNIT_SEL) | tee $(CMD_BUILD)/tb_vz_cmd.log
	@grep -q '^[0-9]* passed, 0 failed' $(CMD_BUILD)/tb_vz_cmd.log
