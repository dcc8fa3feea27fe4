# =============================================================================
# formal.mk : SymbiYosys proofs and SVA simulation of their harnesses
# =============================================================================

SBY           ?= sby
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_ROOT   := $(abspath $(FORMAL_BUILD))
FORMAL_LIMIT  ?= 1800

# proof tasks, as harness:task
FORMAL_PROOFS := fifo:depth1 fifo:depth2 fifo:depth3 fifo:cover \
                 spad_arb:clients2 spad_arb:clients3 spad_arb:clients4 spad_arb:tight3 \
                 spad_arb:cover \
                 agu:index8 agu:index32 agu:cover \
                 store_limbs:busy store_limbs:cover \
                 store_port:fence store_port:track store_port:cover \
                 store_fence:fence store_fence:steps store_fence:cover \
                 integrity:outcome integrity:strict integrity:cover \
                 key_window:prove key_window:cover

# simulation runs of the same harnesses with their concurrent SVA, as
# run:harness:parameters (commas stand for spaces)
FORMAL_SIMS   := fifo_d1:fifo:-GDepth=1 fifo_d3:fifo:-GDepth=3 \
                 spad_arb_n3:spad_arb:-GNumClients=3 \
                 agu_i8:agu:-GIndexW=8,-GBaseW=16,-GShift=4 agu_i32:agu: \
                 store_limbs:store_limbs: store_port:store_port: integrity:integrity: \
                 integrity_strict:integrity:-DFV_UNITS_STRICT

FV_SRC_fifo        := rtl/pkg/vz_pkg.sv rtl/common/vz_fifo.sv
FV_SRC_spad_arb    := rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv rtl/spad/vz_spad_side.sv
FV_SRC_agu         := rtl/pkg/vz_pkg.sv rtl/common/vz_agu.sv
FV_SRC_store_limbs := rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/store/vz_store_limbs.sv \
                      dv/formal/store_limbs/fv_store_entry.sv
FV_SRC_store_port  := rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/common/vz_ram_1r1w.sv \
                      rtl/store/vz_store_port.sv
FV_SRC_integrity   := rtl/pkg/vz_pkg.sv rtl/common/vz_fifo.sv $(shell cat rtl/integrity/integrity.f)

.PHONY: formal

# A proof passes only on PASS. FAIL, UNKNOWN, ERROR and a run past the time
# limit all count as failures, and so does a simulation that stops on an
# assertion or finishes without exercising its harness.
formal:
	@mkdir -p $(FORMAL_BUILD)/logs $(FORMAL_BUILD)/sim
	@pass=0; fail=0; \
	for check in $(FORMAL_PROOFS); do \
	  name=$${check%%:*}; task=$${check#*:}; \
	  log=$(FORMAL_ROOT)/logs/$$name-$$task.log; \
	  start=$$(date +%s); \
	  ( cd dv/formal/$$name && timeout $(FORMAL_LIMIT) $(SBY) -f --prefix $(FORMAL_ROOT)/$$name \
	      $$name.sby $$task ) > $$log 2>&1; \
	  status=$$(cat $(FORMAL_ROOT)/$${name}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	  if [ "$$status" = PASS ]; then pass=$$((pass + 1)); verdict=ok; \
	  else fail=$$((fail + 1)); verdict=FAILED; \
	    grep -E 'failed assertion|unreached cover|DONE' $$log | sed 's/^/    /'; fi; \
	  printf '%-26s %-7s %5ss  sby %s\n' "$$name:$$task" "$$verdict" \
	    "$$(( $$(date +%s) - start ))" "$${status:-none}"; \
	done; \
	for run in $(FORMAL_SIMS); do \
	  name=$${run%%:*}; rest=$${run#*:}; harness=$${rest%%:*}; params=$${rest#*:}; \
	  log=$(FORMAL_ROOT)/logs/sim-$$name.log; \
	  start=$$(date +%s); \
	  case $$harness in \
	    fifo) src="$(FV_SRC_fifo)";; \
	    spad_arb) src="$(FV_SRC_spad_arb)";; \
	    agu) src="$(FV_SRC_agu)";; \
	    store_limbs) src="$(FV_SRC_store_limbs)";; \
	    store_port) src="$(FV_SRC_store_port)";; \
	    integrity) src="$(FV_SRC_integrity)";; \
	  esac; \
	  if $(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module fv_$$harness $${params//,/ } \
	       -Mdir $(FORMAL_BUILD)/sim/$$name -o sim $$src dv/formal/$$harness/fv_$$harness.sv \
	       > $$log 2>&1 && \
	     timeout $(FORMAL_LIMIT) $(FORMAL_BUILD)/sim/$$name/sim $(VL_RUN) >> $$log 2>&1; then \
	    pass=$$((pass + 1)); verdict=ok; \
	  else fail=$$((fail + 1)); verdict=FAILED; tail -n 5 $$log | sed 's/^/    /'; fi; \
	  printf '%-26s %-7s %5ss  %s\n' "sva:$$name" "$$verdict" "$$(( $$(date +%s) - start ))" \
	    "$$(grep -E '^fv_' $$log | tail -n 1)"; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
