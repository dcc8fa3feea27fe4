# =============================================================================
# mutants.mk : run the mutant table against the tests named in it
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv
# a row's build takes up to 2.5 GiB, so at most six run at once
MUTANT_JOBS  ?= $(shell echo $$(( $(JOBS) < 6 ? $(JOBS) : 6 )))
# C++ optimization of a row's build, its unit testbench's level when empty
MUTANT_OPT   ?=

.PHONY: mutants mutants-ci

# the rows of the units in enabled.txt that also meet condition $(1)
mutant_rows = awk -F'\t' 'NR == FNR { on[$$1] = 1; next } FNR > 1 && on[$$2] $(1) { print $$1 }' \
                dv/mutants/enabled.txt $(MUTANT_TABLE)

# run the rows that $(1) lists into results file $(2), then count the verdicts;
# listed survivors count as known issues only where $(3) is yes
define run_mutant_rows
	@test -f $(MUTANT_TABLE) || { echo "missing $(MUTANT_TABLE)"; exit 1; }
	@mkdir -p $(BUILD)/mutants
	@$(1) | MUTANT_OPT='$(MUTANT_OPT)' xargs -r -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh | sort | tee $(2)
	@killed=$$(grep -c ' killed$$' $(2)); \
	 waived=0; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/waivers.tsv); do \
	   if grep -q "^$$id .* survived$$" $(2); then waived=$$((waived + 1)); fi; \
	 done; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/equivalent.tsv); do \
	   if [ -f dv/mutants/eqy/$$id.eqy ] && grep -q "^$$id .* survived$$" $(2); then \
	     echo "$$id survives its test; its equivalence proof runs in make mutants-eqy"; \
	     waived=$$((waived + 1)); \
	   fi; \
	 done; \
	 known=0; \
	 for id in $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/known_survivors.tsv); do \
	   if [ $(3) = yes ] && grep -q "^$$id .* survived$$" $(2); then known=$$((known + 1)); fi; \
	 done; \
	 other=$$(grep -vc ' killed$$' $(2)); \
	 echo "known issues: $$known"; \
	 echo "mutants: $$killed passed, $$((other - waived - known)) failed"; \
	 test $$((other - waived - known)) -eq 0
endef

# every row, outside CI; listed survivors are reported as known issues
mutants:
	$(call run_mutant_rows,$(call mutant_rows,),$(BUILD)/mutants/results.txt,yes)

# the CI set, where a listed survivor fails the run like any other
mutants-ci:
	$(call run_mutant_rows,$(call mutant_rows,&& $$9 == "yes"),$(BUILD)/mutants/results_ci.txt,no)
