# =============================================================================
# mutants.mk : run the mutant table against the tests named in it
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS := $(shell cat dv/mutants/enabled.txt 2>/dev/null)
# a row's build takes up to 2.5 GiB, so at most six run at once
MUTANT_JOBS  ?= $(shell echo $$(( $(JOBS) < 6 ? $(JOBS) : 6 )))

.PHONY: mutants

mutants:
	@test -f $(MUTANT_TABLE) || { echo "missing $(MUTANT_TABLE)"; exit 1; }
	@mkdir -p $(BUILD)/mutants
	@awk -F'\t' 'NR > 1 { print $$1, $$2 }' $(MUTANT_TABLE) | \
	  while read -r id unit; do \
	    if grep -qx "$$unit" dv/mutants/enabled.txt; then echo "$$id"; fi; \
	  done | xargs -r -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh | sort | tee $(BUILD)/mutants/results.txt
	@killed=$$(grep -c ' killed$$' $(BUILD)/mutants/results.txt); \
	 waived=0; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/waivers.tsv); do \
	   if grep -q "^$$id .* survived$$" $(BUILD)/mutants/results.txt; then waived=$$((waived + 1)); fi; \
	 done; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/equivalent.tsv); do \
	   if [ -f dv/mutants/eqy/$$id.eqy ] && grep -q "^$$id .* survived$$" $(BUILD)/mutants/results.txt; then \
	     echo "$$id survives its test; its equivalence proof runs in make mutants-eqy"; \
	     waived=$$((waived + 1)); \
	   fi; \
	 done; \
	 known=0; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/known_survivors.tsv); do \
	   if grep -q "^$$id .* survived$$" $(BUILD)/mutants/results.txt; then known=$$((known + 1)); fi; \
	 done; \
	 other=$$(grep -vc ' killed$$' $(BUILD)/mutants/results.txt); \
	 echo "known issues: $$known"; \
	 echo "mutants: $$killed passed, $$((other - waived - known)) failed"; \
	 test $$((other - waived - known)) -eq 0
