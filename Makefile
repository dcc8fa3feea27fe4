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
UNIT_TESTS := test-common test-modmul test-spad test-ntt test-cmd test-load test-store test-integrity \
              test-vmu test-aut test-bcu test-regs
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
# Continuous integration: every check, a few at a time, one closing line
# =============================================================================

# coverage runs the unit suites and the test-top cases on its own build with
# the same verdicts, so they are not run a second time
CI_CHECKS  := coverage mutants formal mutants-eqy lint elab test-regs
CI_PAR     ?= 3
# each check builds with a share of the cores, to keep the memory of parallel
# C++ builds within the machine
CI_JOBS    ?= 4

ci:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/*.verdict
	@printf '%s\n' $(CI_CHECKS) | xargs -P $(CI_PAR) -I{} sh -c '\
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory {} JOBS=$(CI_JOBS) > $(BUILD)/results/{}.log 2>&1; then v=ok; else v=FAILED; fi; \
	  line=$$(grep -E "^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed" $(BUILD)/results/{}.log | tail -n 1); \
	  printf "%-16s %-7s %5ss  %s\n" {} $$v $$(( $$(date +%s) - start )) "$$line" \
	    | tee $(BUILD)/results/{}.verdict'
	@for t in $(CI_CHECKS); do \
	  if ! grep -q ' ok ' $(BUILD)/results/$$t.verdict 2>/dev/null; then \
	    echo "=== $$t"; tail -n 40 $(BUILD)/results/$$t.log; fi; \
	done
	@pass=$$(cat $(BUILD)/results/*.verdict | grep -c ' ok '); \
	 total=$(words $(CI_CHECKS)); \
	 echo "ci: $$pass passed, $$((total - pass)) failed"; \
	 test $$pass -eq $$total

-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include dv/tb/vmu.mk
-include dv/murphi/model.mk
-include dv/mutants/mutants.mk
-include dv/mutants/eqy/eqy.mk
-include dv/formal/formal.mk
-include dv/cov/cov.mk
-include syn/syn.mk
