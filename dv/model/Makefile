# Murphi models of the protocol and of the pipeline's line state. Each model is
# compiled to C by rumur, built and run. A model that reports an error, or whose
# verifier cannot be built, fails the run.

MODEL_BUILD ?= ../../build/model
RUMUR       ?= rumur
CC          ?= cc
MODEL_CFLAGS := -O2 -mcx16

MODELS := protocol pipeline

.PHONY: all clean $(MODELS)

all: $(MODELS)

define model_rule
$(1):
	@mkdir -p $(MODEL_BUILD)
	@$(RUMUR) --output $(MODEL_BUILD)/$(1).c $(1).m
	@$(CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@start=$$$$(date +%s); \
	if $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; then \
	  echo "passed   $(1) ($$$$(( $$$$(date +%s) - start )) s)"; \
	  grep -E "states, .* rules fired" $(MODEL_BUILD)/$(1).log; \
	else \
	  echo "FAILED   $(1), see $(MODEL_BUILD)/$(1).log"; \
	  grep -A 2 "error trace for" $(MODEL_BUILD)/$(1).log; \
	  exit 1; \
	fi
endef

$(foreach model,$(MODELS),$(eval $(call model_rule,$(model))))

clean:
	rm -rf $(MODEL_BUILD)
