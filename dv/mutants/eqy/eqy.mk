# =============================================================================
# eqy.mk : equivalence proofs of the surviving mutants
# =============================================================================

# Each dv/mutants/eqy/<id>.eqy compares the module as in the tree (gold) with
# build/eqy/<id>/gate.sv, the same file with the row's one-line fault made
# here at run time. The .eqy files name that path, so the work area is always
# build/eqy, whatever BUILD is.

EQY       ?= eqy
EQY_JOBS  ?= $(shell nproc)
EQY_TABLE := dv/mutants/mutants.tsv
EQY_CTRL  := dv/mutants/eqy/controls.tsv
EQY_DIR   := build/eqy
EQY_IDS   := $(sort $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy))))

# gate of mutant $(1) into $(2), from table $(3) or else the mutant table: the
# row's line takes the new text, found by number or else as the one line still
# holding the old text, as run.sh does
eqy_gate = mkdir -p $(dir $(2)) && \
  file=$$(awk -F'\t' -v id=$(1) '$$1 == id { print $$4 }' $(or $(3),$(EQY_TABLE))) && \
  test -n "$$file" && \
  awk -F'\t' -v id=$(1) ' \
    NR == FNR { if ($$1 == id) { n = $$5; old = $$6; new = $$7 } next } \
    { text[FNR] = $$0; code = $$0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$$/, "", code); \
      if (code == old) { hits[++h] = FNR; if (FNR == n) at = FNR } } \
    END { if (!at && h == 1) at = hits[1]; if (!at) exit 1; \
      for (i = 1; i <= FNR; i++) { \
        if (i == at) { match(text[i], /^[ \t]*/); text[i] = substr(text[i], 1, RLENGTH) new } \
        print text[i] } }' $(or $(3),$(EQY_TABLE)) $$file > $(2)

.PHONY: mutants-eqy mutants-eqy-controls eqy-always

eqy-always:

$(EQY_DIR)/%/gate.sv: eqy-always
	@$(call eqy_gate,$*,$@) || { echo "$* has no line to change"; rm -f $@; exit 1; }

# passed: eqy proved the mutant equivalent to the design
mutants-eqy:
	@mkdir -p $(EQY_DIR)
	@pass=0; fail=0; \
	for id in $(EQY_IDS); do \
	  start=$$(date +%s); \
	  if ! { $(call eqy_gate,$$id,$(EQY_DIR)/$$id/gate.sv); }; then \
	    verdict=no-gate; \
	  elif timeout 600 $(EQY) -f -j $(EQY_JOBS) -d $(EQY_DIR)/$$id/work dv/mutants/eqy/$$id.eqy \
	         > $(EQY_DIR)/$$id/eqy.log 2>&1 && test -f $(EQY_DIR)/$$id/work/PASS; then \
	    verdict=equivalent; \
	  elif test -f $(EQY_DIR)/$$id/work/FAIL; then \
	    verdict=not-equivalent; \
	  else \
	    verdict=unknown; \
	  fi; \
	  if [ $$verdict = equivalent ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  printf '%-4s %-15s %4ss  %s\n' "$$id" "$$verdict" "$$(( $$(date +%s) - start ))" "$(EQY_DIR)/$$id/eqy.log"; \
	done; \
	echo "mutants-eqy: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Each proof runs once more on its control gate, the same file with the real
# change of its row in controls.tsv, and passes only if eqy finds that gate
# different. The control gate takes the place of the mutant's gate.
mutants-eqy-controls:
	@mkdir -p $(EQY_DIR)
	@pass=0; fail=0; \
	for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' $(EQY_CTRL)); do \
	  start=$$(date +%s); \
	  if ! { $(call eqy_gate,$$id,$(EQY_DIR)/$$id/gate.sv,$(EQY_CTRL)); }; then \
	    verdict=no-gate; \
	  elif timeout 600 $(EQY) -f -j $(EQY_JOBS) -d $(EQY_DIR)/$$id/work dv/mutants/eqy/$$id.eqy \
	         > $(EQY_DIR)/$$id/control.log 2>&1; test -f $(EQY_DIR)/$$id/work/FAIL; then \
	    verdict=different; \
	  elif test -f $(EQY_DIR)/$$id/work/PASS; then \
	    verdict=passed; \
	  else \
	    verdict=unknown; \
	  fi; \
	  if [ $$verdict = different ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  rm -f $(EQY_DIR)/$$id/gate.sv; \
	  printf '%-4s %-15s %4ss  %s\n' "$$id" "$$verdict" "$$(( $$(date +%s) - start ))" "$(EQY_DIR)/$$id/control.log"; \
	done; \
	echo "mutants-eqy-controls: $$pass failed as they should, $$fail did not"; \
	test $$fail -eq 0
