# =============================================================================
# cov.mk : line, branch and cover-point coverage of every testbench
# =============================================================================

COV_BUILD  := $(BUILD)/cov
COV_DATA   := $(COV_BUILD)/data
COV_LOGS   := $(COV_BUILD)/logs
# the top-level cases of CI and the longer ones
COV_CASES  := $(COV_BUILD)/cases.list
COV_UNITS  := common modmul spad ntt cmd load store integrity vmu aut bcu
COV_PAR    ?= 2
COV_TB_BIN := $(COV_BUILD)/top/obj/Vtb_vz_top
COV_TB_BIN_FULL := $(COV_BUILD)/top/obj_full/Vtb_vz_top
COV_MIN    ?= 90
COV_MAKE   := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# Added to VL_SIM of the existing targets. The cover points go ahead of the
# sources, which they can because they import no package.
VL_COV     := --coverage-line --coverage-user dv/cov/cov_points.sv

.PHONY: coverage cov-report cov-runs cov-top $(addprefix cov-unit-,$(COV_UNITS))

# =============================================================================
# Entry point: run everything, merge, report
# =============================================================================

coverage:
	@rm -rf $(COV_DATA) $(COV_LOGS) $(COV_TB_BIN) $(COV_TB_BIN_FULL)
	@mkdir -p $(COV_DATA)/failed $(COV_LOGS)
	@cat $(TB_LIST) $(TB_LONG_LIST) > $(COV_CASES)
	@date +%s > $(COV_LOGS)/start
	@$(COV_MAKE) -j $(COV_PAR) cov-runs
	@$(COV_MAKE) cov-report; rc=$$?; \
	echo "coverage run time $$(( $$(date +%s) - $$(cat $(COV_LOGS)/start) ))s"; \
	exit $$rc

# Merge and report the data files as they are. A unit run again with its
# cov-unit target, or a case run again as in cov-top, replaces its own data
# file, and this target then reports the run with it.
cov-report:
	@rm -rf $(COV_BUILD)/annotate $(COV_BUILD)/merged.dat $(COV_BUILD)/coverage.info
	@shopt -s nullglob; dats=($(COV_DATA)/*.dat); \
	if [ $${#dats[@]} -gt 0 ]; then \
	  verilator_coverage -write $(COV_BUILD)/merged.dat "$${dats[@]}" && \
	  verilator_coverage -write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/merged.dat && \
	  verilator_coverage -annotate $(COV_BUILD)/annotate $(COV_BUILD)/merged.dat \
	    > $(COV_LOGS)/annotate.log; \
	fi; \
	$(PYTHON) dv/cov/cov_report.py --build $(COV_BUILD) --units "$(COV_UNITS)" \
	  --cases $(COV_CASES) --known $(TB_KNOWN) --min $(COV_MIN)

# the top-level build is the longest, so it starts first
cov-runs: cov-top $(addprefix cov-unit-,$(COV_UNITS))

# =============================================================================
# Unit testbenches, each through its own target
# =============================================================================

# The data of a failing run is kept apart and left out of the merge.
$(addprefix cov-unit-,$(COV_UNITS)): cov-unit-%:
	@mkdir -p $(COV_BUILD)/$*; \
	if $(COV_MAKE) BUILD=$(COV_BUILD) VL_SIM="$(VL_SIM) $(VL_COV)" \
	    VL_RUN="$(VL_RUN) +verilator+coverage+file+$(COV_DATA)/unit-$*.dat" test-$* \
	    > $(COV_LOGS)/unit-$*.log 2>&1; then \
	  echo "PASS test-$*"; \
	else \
	  echo "FAIL test-$* ($(COV_LOGS)/unit-$*.log)"; \
	  mv -f $(COV_DATA)/unit-$*.dat $(COV_DATA)/failed/ 2>/dev/null; \
	  echo "test-$*" >> $(COV_LOGS)/failed.txt; \
	fi

# =============================================================================
# Top-level cases, one data file each, run in parallel as test-top does
# =============================================================================

# The build leaves the jobserver of cov-runs and compiles with JOBS
# processes as test-top does, because two unit builds beside it would
# otherwise hold it to one. The case verdict is that of test-top, known
# failures included, and the report fails the run check unless it passed.
cov-top:
	@MAKEFLAGS= $(COV_MAKE) BUILD=$(COV_BUILD) JOBS=$(JOBS) PYTHON=$(PYTHON) \
	  VL_SIM="$(VL_SIM) $(VL_COV)" tb-build \
	  > $(COV_LOGS)/top-build.log 2>&1 \
	  || { echo "FAIL tb-build ($(COV_LOGS)/top-build.log)"; echo "tb-build" >> $(COV_LOGS)/failed.txt; }
	@test -x $(COV_TB_BIN) && test -x $(COV_TB_BIN_FULL) || exit 0; \
	grep -v '^\s*\(#\|$$\)' $(COV_CASES) \
	  | xargs -P $(TB_PAR) -L 1 $(SHELL) -c \
	    'dat=$(COV_DATA)/top-$${1//:/_}.dat; \
	     PYTHON=$(PYTHON) SIM_ARGS="$(VL_RUN) +verilator+coverage+file+$$dat" \
	       $(TB_DIR)/run_case.sh $(COV_TB_BIN) $(COV_BUILD)/top "$$1" "$$2" \
	       || { mv -f $$dat $(COV_DATA)/failed/ 2>/dev/null; echo "$$1" >> $(COV_LOGS)/failed.txt; }' _ \
	  > $(COV_LOGS)/top-results.txt; \
	if $(TB_DIR)/report.sh $(COV_LOGS)/top-results.txt $(COV_CASES) $(TB_KNOWN) \
	    > $(COV_LOGS)/top-report.txt; then \
	  echo "test-top $$(tail -n 1 $(COV_LOGS)/top-report.txt)" > $(COV_LOGS)/top-verdict.txt; \
	else \
	  echo "test-top FAILED $$(tail -n 1 $(COV_LOGS)/top-report.txt)" > $(COV_LOGS)/top-verdict.txt; \
	fi; \
	grep -v '^PASS' $(COV_LOGS)/top-report.txt; \
	cat $(COV_LOGS)/top-verdict.txt
