# Murphi models of the protocol and of the pipeline's line state. Each model is
# compiled to C by rumur, built and run on one thread. A model that reports an
# error, runs out of its CPU time, or whose verifier cannot be built, fails the
# run. The protocol model runs three times, with error answers to reads in
# each: as written, with the ordered requests but only MSHR entries for
# misses, as protocol-misses, with every miss outcome and no ordered requests,
# and as protocol-edges, where the ordered requests meet untracked reads,
# READ_L2 and the retry queue, with the rarer forms that the model's constants
# list.

MODEL_BUILD ?= ../../build/model
RUMUR       ?= rumur
CC          ?= cc
MODEL_CFLAGS := -O2 -mcx16
RUMUR_FLAGS  := --threads 1 --pack-state off
# CPU seconds per model, twice the five minutes that a model is kept within
MODEL_CPU   ?= 600

MODELS := protocol protocol-misses protocol-edges pipeline

.PHONY: all clean $(MODELS)

all: $(MODELS)

# The second scope of the protocol model. Both lines must be found.
$(MODEL_BUILD)/protocol-misses.m: protocol.m
	@mkdir -p $(MODEL_BUILD)
	@sed -e 's/^  ORDERED_OPS: true;$$/  ORDERED_OPS: false;/' \
	  -e 's/^  MISS_OUTCOMES: false;$$/  MISS_OUTCOMES: true;/' $< > $@
	@test "$$(diff $< $@ | grep -c '^>')" -eq 2 || \
	  { echo "FAILED   protocol-misses, scope constants not found in $<"; rm -f $@; exit 1; }

# The third scope of the protocol model. Both lines must be found.
$(MODEL_BUILD)/protocol-edges.m: protocol.m
	@mkdir -p $(MODEL_BUILD)
	@sed -e 's/^  MISS_OUTCOMES: false;$$/  MISS_OUTCOMES: true;/' \
	  -e 's/^  EDGES: false;$$/  EDGES: true;/' $< > $@
	@test "$$(diff $< $@ | grep -c '^>')" -eq 2 || \
	  { echo "FAILED   protocol-edges, scope constants not found in $<"; rm -f $@; exit 1; }

$(MODEL_BUILD)/%.m: %.m
	@mkdir -p $(MODEL_BUILD)
	@cp $< $@

define model_rule
$(1): $(MODEL_BUILD)/$(1).m
	@cd $(MODEL_BUILD) && \
	if ! $(RUMUR) $(RUMUR_FLAGS) --output $(1).c $(1).m > $(1).log 2>&1 || \
	  ! $(CC) $(MODEL_CFLAGS) -o $(1) $(1).c -lpthread >> $(1).log 2>&1; then \
	  echo "FAILED   $(1), verifier not built, see $(MODEL_BUILD)/$(1).log"; \
	  tail -n 5 $(1).log; \
	  exit 1; \
	fi; \
	start=$$$$(date +%s); \
	sh -c '( ulimit -t $(MODEL_CPU); ./$(1) ) > $(1).log 2>&1; status=$$$$?; times > $(1).cpu; exit $$$$status'; \
	status=$$$$?; \
	wall=$$$$(( $$$$(date +%s) - start )); \
	cpu=$$$$(awk 'NR == 2 { split($$$$1, t, "m"); printf "%d", t[1] * 60 + t[2] }' $(1).cpu); \
	if [ $$$$status -eq 0 ] && grep -q "No error found" $(1).log; then \
	  echo "passed   $(1) ($$$$wall s, $$$$cpu s CPU)"; \
	  grep -E "states, .* rules fired" $(1).log; \
	else \
	  echo "FAILED   $(1), see $(MODEL_BUILD)/$(1).log"; \
	  grep -A 2 "error trace for" $(1).log; \
	  tail -n 3 $(1).log; \
	  exit 1; \
	fi
endef

$(foreach model,$(MODELS),$(eval $(call model_rule,$(model))))

clean:
	rm -rf $(MODEL_BUILD)
