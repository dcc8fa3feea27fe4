# =============================================================================
# vmu.mk : 2^16 key switch and read-port use in the key inner product
# =============================================================================

KEY_LIST      := dv/tests/cases/keyswitch.list
KEY_PERF_LIST := dv/tests/cases/keyswitch_perf.list

.PHONY: test-keyswitch perf-keyswitch

# cases of a list, with the known failures of that list set apart
define run_key_list
	@grep -v '^\s*\(#\|$$\)' $(1) \
	  | PYTHON=$(PYTHON) SIM_ARGS="$(VL_RUN) $(2)" xargs -P $(TB_PAR) -L 1 \
	    $(TB_DIR)/run_case.sh $(TB_BIN) $(TB_BUILD) > $(TB_BUILD)/$(3).txt; \
	grep -v '^\s*\(#\|$$\)' $(1) | awk '{print $$1}' | grep -F -w -f - $(TB_KNOWN) \
	  > $(TB_BUILD)/$(3)_known.txt; \
	$(TB_DIR)/report.sh $(TB_BUILD)/$(3).txt $(1) $(TB_BUILD)/$(3)_known.txt
endef

# every case of the list runs on the full scratchpad, so the reduced build is
# not needed
test-keyswitch: $(TB_BIN_FULL)
	$(call run_key_list,$(KEY_LIST),,keyswitch)

# one, two and three digits at a fixed read latency, and at latencies drawn
# up to the same bound (the _rand cases set their own latency)
perf-keyswitch: $(TB_BIN) $(TB_BIN_FULL)
	$(call run_key_list,$(KEY_PERF_LIST),,keyswitch_perf); \
	status=$$?; \
	for log in $(TB_BUILD)/vmu_perf_d*/sim.log; do \
	  line=$$(grep -h 'BUSY' $$log | sed 's/^\[[0-9]*\] //'); \
	  echo "$$(basename $$(dirname $$log)): $${line:-no measurement}"; \
	  grep -h 'PERF' $$log | sed 's/^\[[0-9]*\] /  /'; \
	done; \
	exit $$status
