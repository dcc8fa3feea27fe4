# =============================================================================
# Makefile : lint, elaboration, simulation and flow targets
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

RTL_F      := rtl/vz.f
TOP        := vz_top
LINT_VLT   := rtl/lint.vlt

# simulation builds start from random state with assertions on
VL_SIM     := --binary --timing --assert -j $(JOBS) --x-initial unique --x-assign unique \
              -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
VL_RUN     := +verilator+rand+reset+2

# unit and top-level suites run by make test
UNIT_TESTS := test-common test-modmul test-spad test-ntt test-cmd test-load test-store test-integrity
TOP_TESTS  := test-top

.PHONY: all ci lint lint-verilator lint-slang elab test model mutants synth pnr clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $(RTL_F) --top-module $(TOP)

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) --error-limit 50

# =============================================================================
# Elaboration checks
# =============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# =============================================================================
# Simulation
# =============================================================================

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# =============================================================================
# Continuous integration: every check in turn, one closing line
# =============================================================================

CI_CHECKS  := lint elab $(UNIT_TESTS) $(TOP_TESTS) mutants

ci:
	@mkdir -p $(BUILD)/results
	@pass=0; fail=0; \
	for t in $(CI_CHECKS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$t > $(BUILD)/results/$$t.log 2>&1; then \
	    pass=$$((pass + 1)); verdict=ok; \
	  else \
	    fail=$$((fail + 1)); verdict=FAILED; tail -n 60 $(BUILD)/results/$$t.log; \
	  fi; \
	  line=$$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' $(BUILD)/results/$$t.log | tail -n 1); \
	  printf '%-14s %-7s %4ss  %s\n' "$$t" "$$verdict" "$$(( $$(date +%s) - start ))" "$$line"; \
	done; \
	echo "ci: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include dv/murphi/model.mk
-include dv/mutants/mutants.mk
-include dv/mutants/eqy/eqy.mk
-include dv/formal/formal.mk
-include dv/cov/cov.mk
-include syn/syn.mk
