# Protocol model checks

MODEL_DIR := model
MODEL_BUILD := build/model
MODELS := hub_msg hub_cycle
MODEL_LIMIT := 300

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model $(MODELS:%=model-%)

model: $(MODELS:%=model-%)
	@echo "model: PASS ($(MODELS))"

# Run each verifier under a wall-clock limit. A time-out, an unhit cover,
# a missing tool or a log without the verdict line all fail the target.
$(MODELS:%=model-%): model-%: $(MODEL_DIR)/%.m
	@command -v $(RUMUR) > /dev/null || { echo "model $*: FAIL, $(RUMUR) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@echo "model $*: generating verifier"
	@$(RUMUR) --deadlock-detection stuck --colour off --output $(MODEL_BUILD)/$*.c $<
	@echo "model $*: compiling"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@echo "model $*: checking, limit $(MODEL_LIMIT) s, log in $(MODEL_BUILD)/$*.log"
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	grep -E 'cover "|states, ' $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/model $*: /'; \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: FAIL, stopped after $(MODEL_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  grep -E -A3 'error trace for|violated|not hit' $(MODEL_BUILD)/$*.log | head -20; \
	  echo "model $*: FAIL after $$elapsed s (exit $$status)"; exit 1; \
	fi; \
	echo "model $*: PASS in $$elapsed s"
