# =============================================================================
# model.mk : build and run the Murphi protocol models
# =============================================================================

BUILD         ?= build
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODEL_BUILD   := $(BUILD)/model
MODEL_NAMES   := vz_job_msg vz_store_pipe

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

# A verifier that errors, finds a violation or runs past the limit fails.
$(addprefix model-,$(MODEL_NAMES)): model-%: dv/murphi/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $< --output $(MODEL_BUILD)/$*.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	 timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	 status=$$?; \
	 end=$$(date +%s); \
	 tail -n 4 $(MODEL_BUILD)/$*.log; \
	 echo "$*: exit $$status, $$((end - start)) s"; \
	 test $$status -eq 0 && grep -q 'No error found' $(MODEL_BUILD)/$*.log
