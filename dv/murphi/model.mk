# MURPHI MODELS

BUILD ?= build
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_TIMEOUT ?= 600
MODEL_DIR := dv/murphi
MODEL_OUT := $(BUILD)/murphi
MODELS := store_path fetch_inval
MODEL_CHECKS := $(addprefix model-,$(MODELS))

.PHONY: model $(MODEL_CHECKS)
.PRECIOUS: $(MODEL_OUT)/%.c

model: $(MODEL_CHECKS)

$(MODEL_OUT)/%.c: $(MODEL_DIR)/%.m
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found, install the rumur package" >&2; exit 1; }
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --quiet --deadlock-detection stuck --output $@ $<

$(MODEL_OUT)/%: $(MODEL_OUT)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

# The verifier exits non-zero on an error, and a run that hits the timeout
# counts as a failure, not a pass.
$(MODEL_CHECKS): model-%: $(MODEL_OUT)/%
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found, install the rumur package" >&2; exit 1; }
	@echo "model: checking $*"
	@status=0; timeout $(MODEL_TIMEOUT) $< > $(MODEL_OUT)/$*.log 2>&1 || status=$$?; \
	grep -A 3 -E '^(Status|State Space Explored):' $(MODEL_OUT)/$*.log | grep -v '^--$$'; \
	if [ $$status -eq 124 ]; then \
	  echo "model: $* did not finish within $(MODEL_TIMEOUT) s" >&2; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$*.log; then \
	  echo "model: $* failed, see $(MODEL_OUT)/$*.log" >&2; exit 1; \
	fi
