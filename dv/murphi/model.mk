# Murphi models of the link layer, run outside CI

MODEL_DIR := dv/murphi
MODEL_BUILD = $(BUILD)/murphi
MODELS := $(basename $(notdir $(wildcard $(MODEL_DIR)/*.m)))
MODEL_TIMEOUT := 300

.PHONY: model

# deadlock is checked by the liveness property of each model, because the end state of a run only
# stutters and would be reported as a deadlock
model:
	@command -v rumur >/dev/null || { apt-get update && DEBIAN_FRONTEND=noninteractive apt-get install -y rumur; }
	@mkdir -p $(MODEL_BUILD)
	@for model in $(MODELS); do \
	  rumur --deadlock-detection off --output $(MODEL_BUILD)/$$model.c $(MODEL_DIR)/$$model.m || exit 1; \
	  cc -std=c11 -O2 -mcx16 -pthread -o $(MODEL_BUILD)/$$model $(MODEL_BUILD)/$$model.c || exit 1; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$model >$(MODEL_BUILD)/$$model.log 2>&1; \
	  status=$$?; \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$$model.log | tail -1); \
	  echo "model $$model: $$states, $$(( $$(date +%s) - start )) s, exit $$status"; \
	  [ $$status -eq 0 ] || { grep -v '^\s*thread' $(MODEL_BUILD)/$$model.log | head -60; exit 1; }; \
	done
