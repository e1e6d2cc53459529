MODEL_DIR := model
MODEL_BUILD := build/model
MODEL_NAMES := order_msg order_ingress order_egress ats_translation
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR_FLAGS := --threads $(MODEL_THREADS) --deadlock-detection off
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model model-faults
.PRECIOUS: $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.bin

# The models run one after another, each on MODEL_THREADS threads. A run
# passes only on the checker's own closing line, so a violation, a crash or
# a time-out fails the target.
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .bin,$(MODEL_NAMES)))
	@failed=0; \
	for name in $(MODEL_NAMES); do \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) ./$(MODEL_BUILD)/$$name.bin > $(MODEL_BUILD)/$$name.log 2>&1; rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -Eo '^[[:space:]]*[0-9]+ states' $(MODEL_BUILD)/$$name.log | tail -1 | awk '{print $$1}'); \
	  if [ $$rc -eq 0 ] && grep -q '^[[:space:]]*No error found' $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: pass, $$states states, $$((end - start)) s"; \
	  else \
	    echo "$$name: FAIL (exit $$rc), see $(MODEL_BUILD)/$$name.log"; \
	    grep -m5 -iE 'error|failed|violated' $(MODEL_BUILD)/$$name.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# Fault copies in the build folder, each of which the checker must reject.
model-faults: $(MODEL_BUILD)/rumur.ok
	bash $(MODEL_DIR)/faults.sh $(MODEL_DIR) $(MODEL_BUILD)/faults $(MODEL_THREADS) $(MODEL_TIMEOUT)

$(MODEL_BUILD)/rumur.ok:
	@mkdir -p $(MODEL_BUILD)
	@command -v rumur >/dev/null 2>&1 || apt-get install -y rumur \
	  || (apt-get update && apt-get install -y rumur)
	@command -v rumur >/dev/null 2>&1
	@touch $@

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m | $(MODEL_BUILD)/rumur.ok
	rumur $(RUMUR_FLAGS) $< --output $@

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread
