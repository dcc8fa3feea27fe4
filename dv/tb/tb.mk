# =============================================================================
# tb.mk : top-level testbench and reference-model targets
# =============================================================================

TB_DIR    := dv/tb
TB_BUILD  := $(BUILD)/top
TB_OBJ    := $(TB_BUILD)/obj
TB_BIN    := $(TB_OBJ)/Vtb_vz_top
TB_BIN_FULL := $(TB_OBJ)_full/Vtb_vz_top
TB_LIST   := dv/tests/cases/top.list
TB_LONG_LIST := dv/tests/cases/top_long.list
TB_FULL_LIST := dv/tests/cases/top_full.list
TB_KNOWN  := dv/tests/cases/known_failures.txt
TB_PAR    ?= $(JOBS)
TB_SRCS   := $(TB_DIR)/vz_tb_pkg.sv \
             $(TB_DIR)/vz_tb_axi_mem.sv \
             $(TB_DIR)/vz_tb_axi_check.sv \
             $(TB_DIR)/vz_tb_host.sv \
             $(TB_DIR)/tb_vz_top.sv
TB_RTL    := $(RTL_F) $(wildcard rtl/*/*.sv rtl/*/*.f)
MODEL_DIR := dv/model
TBF_BUILD := $(BUILD)/top_full
TBF_LIST  := dv/tests/cases/perf_ntt24.list

.PHONY: test-top test-top-long test-top-full tb-build perf-ntt24 model-selftest

# ---------------------------------------------------------------------------
# Testbench build, once for every case
# ---------------------------------------------------------------------------

tb-build: $(TB_BIN) $(TB_BIN_FULL)

$(TB_BIN): $(TB_SRCS) $(TB_RTL)
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module tb_vz_top -Mdir $(TB_OBJ) -o Vtb_vz_top \
	  -f $(RTL_F) $(TB_SRCS) > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; exit 1; }

# the same testbench on the full scratchpad, for cases whose regions need it
$(TB_BIN_FULL): $(TB_SRCS) $(TB_RTL)
	@mkdir -p $(TB_OBJ)_full
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module tb_vz_top -Mdir $(TB_OBJ)_full \
	  -o Vtb_vz_top +define+VZ_TB_FULL_SPAD -f $(RTL_F) $(TB_SRCS) > $(TB_BUILD)/build_full.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build_full.log; exit 1; }

# ---------------------------------------------------------------------------
# Cases: model files into $(TB_BUILD)/<case>/, then one simulation each
# ---------------------------------------------------------------------------

# the cases of a list into a build folder, known failures set apart
define run_case_list
	@mkdir -p $(2)
	@grep -v '^\s*\(#\|$$\)' $(1) \
	  | PYTHON=$(PYTHON) SIM_ARGS="$(VL_RUN)" xargs -P $(TB_PAR) -L 1 \
	    $(TB_DIR)/run_case.sh $(TB_BIN) $(2) > $(2)/results.txt; \
	$(TB_DIR)/report.sh $(2)/results.txt $(1) $(TB_KNOWN)
endef

test-top: $(TB_BIN)
	$(call run_case_list,$(TB_LIST),$(TB_BUILD))

# the longer cases of the reduced scratchpad: random programs, 2^16 sweeps,
# throughput and transfer-share cases; outside CI for their run time
test-top-long: $(TB_BIN)
	$(call run_case_list,$(TB_LONG_LIST),$(TB_BUILD)_long)

# cases whose regions need the full scratchpad, on its own build; outside CI,
# which builds one testbench only
test-top-full: $(TB_BIN) $(TB_BIN_FULL)
	$(call run_case_list,$(TB_FULL_LIST),$(TB_BUILD)_full_cases)

# 24 resident limbs at 2^16, alone and beside another job's transfers; too
# long for CI, so outside test-top
perf-ntt24: $(TB_BIN) $(TB_BIN_FULL)
	$(call run_case_list,$(TBF_LIST),$(TBF_BUILD))
	@grep -h '^\[[0-9]*\] \(RATE\|WAIT\)' $(TBF_BUILD)/*/sim.log

# ---------------------------------------------------------------------------
# Reference-model self-tests
# ---------------------------------------------------------------------------

model-selftest:
	@mkdir -p $(BUILD)/model
	@cd $(MODEL_DIR) && PYTHONDONTWRITEBYTECODE=1 $(PYTHON) test_model.py
