# =============================================================================
# eqy.mk : equivalence proofs of surviving mutants
# =============================================================================

# The gate copy of each mutant is made here from its table row; the .eqy
# files read it from a fixed place, so the work area is always build/eqy.
EQY        ?= eqy
EQY_JOBS   ?= $(shell nproc)
EQY_TABLE  := dv/mutants/mutants.tsv
EQY_DIR    := build/eqy
EQY_IDS    := $(sort $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy))))

.PHONY: mutants-eqy

# gate: the row's line with its new text, found by number or else as the one
# line that still holds the old text, as run.sh does
$(EQY_DIR)/%/gate.sv: $(EQY_TABLE) FORCE
	@mkdir -p $(@D)
	@file=$$(awk -F'\t' -v id=$* '$$1 == id { print $$4 }' $(EQY_TABLE)); \
	 test -n "$$file" || { echo "$* unknown"; exit 1; }; \
	 awk -F'\t' -v id=$* ' \
	   NR == FNR { if ($$1 == id) { n = $$5; old = $$6; new = $$7 } next } \
	   { text[FNR] = $$0; code = $$0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$$/, "", code); \
	     if (code == old) { hits[++h] = FNR; if (FNR == n) at = FNR } } \
	   END { if (!at && h == 1) at = hits[1]; if (!at) exit 1; \
	     for (i = 1; i <= FNR; i++) { \
	       if (i == at) { match(text[i], /^[ \t]*/); text[i] = substr(text[i], 1, RLENGTH) new } \
	       print text[i] } }' $(EQY_TABLE) $$file > $@ || { echo "$* gone from $$file"; rm -f $@; exit 1; }

FORCE:

mutants-eqy:
	@mkdir -p $(EQY_DIR)
	@pass=0; fail=0; \
	for id in $(EQY_IDS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $(EQY_DIR)/$$id/gate.sv && \
	     timeout 600 $(EQY) -f -j $(EQY_JOBS) -d $(EQY_DIR)/$$id/work dv/mutants/eqy/$$id.eqy > $(EQY_DIR)/$$id/eqy.log 2>&1 && \
	     test -f $(EQY_DIR)/$$id/work/PASS; then \
	    pass=$$((pass + 1)); verdict=equivalent; \
	  else \
	    fail=$$((fail + 1)); verdict=not-proved; \
	  fi; \
	  printf '%s %-11s %4ss  %s\n' "$$id" "$$verdict" "$$(( $$(date +%s) - start ))" "$(EQY_DIR)/$$id/eqy.log"; \
	done; \
	echo "mutants-eqy: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
