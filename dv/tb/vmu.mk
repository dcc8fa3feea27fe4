# =============================================================================
# vmu.mk : full-scratchpad testbench, 2^16 key switch and read-port use
# =============================================================================

TB_FULL_BUILD := $(BUILD)/top_full
TB_FULL_OBJ   := $(TB_FULL_BUILD)/obj
TB_FULL_BIN   := $(TB_FULL_OBJ)/Vtb_vz_top
KEY_LIST      := dv/tests/cases/keyswitch.list
KEY_PERF_LIST := dv/tests/cases/keyswitch_perf.list
PERF_LATENCY  := 200

.PHONY: tb-build-full test-keyswitch perf-keyswitch

# ---------------------------------------------------------------------------
# Testbench with the full 16 MiB scratchpad
# ---------------------------------------------------------------------------

tb-build-full: $(TB_FULL_BIN)

$(TB_FULL_BIN): $(TB_SRCS) $(TB_RTL)
	@mkdir -p $(TB_FULL_OBJ)
	$(VERILATOR) $(VL_SIM) +define+VZ_TB_FULL_SPAD --timescale 1ns/1ps --top-module tb_vz_top \
	  -Mdir $(TB_FULL_OBJ) -o Vtb_vz_top -f $(RTL_F) $(TB_SRCS) > $(TB_FULL_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_FULL_BUILD)/build.log; exit 1; }

# ---------------------------------------------------------------------------
# Cases of a list on that testbench, known failures of the list set apart
# ---------------------------------------------------------------------------

define run_full_list
	@grep -v '^\s*\(#\|$$\)' $(1) \
	  | PYTHON=$(PYTHON) SIM_ARGS="$(VL_RUN) $(2)" xargs -P $(TB_PAR) -L 1 \
	    $(TB_DIR)/run_case.sh $(TB_FULL_BIN) $(TB_FULL_BUILD) > $(TB_FULL_BUILD)/$(3).txt; \
	grep -v '^\s*\(#\|$$\)' $(1) | awk '{print $$1}' | grep -F -w -f - $(TB_KNOWN) \
	  > $(TB_FULL_BUILD)/$(3)_known.txt; \
	$(TB_DIR)/report.sh $(TB_FULL_BUILD)/$(3).txt $(1) $(TB_FULL_BUILD)/$(3)_known.txt
endef

test-keyswitch: $(TB_FULL_BIN)
	$(call run_full_list,$(KEY_LIST),,results)

# read ports during the key inner product for one, two and three digits
perf-keyswitch: $(TB_FULL_BIN)
	$(call run_full_list,$(KEY_PERF_LIST),+read_latency=$(PERF_LATENCY),perf); \
	status=$$?; \
	grep -h 'BUSY' $(TB_FULL_BUILD)/vmu_perf_d*/sim.log | sed 's/^\[[0-9]*\] //'; \
	exit $$status
