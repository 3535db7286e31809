# Formal proofs at 2 sets and 4 MSHR entries. Each row is a job name, its .sby file and
# the task in that file. A proof that fails, times out or is left undecided fails the run.

FORMAL_BUILD ?= ../build/formal

PROOFS := mshr:mshr: link_ports:link:ports link_reads:link:reads link_lines:link:lines wb:wb: snp:snp: \
  top_copies:top:copies top_answers:top:answers

job  = $(word 1,$(subst :, ,$(1)))
file = $(word 2,$(subst :, ,$(1)))
task = $(word 3,$(subst :, ,$(1)))

.PHONY: all clean $(foreach proof,$(PROOFS),$(call job,$(proof)))

all: $(foreach proof,$(PROOFS),$(call job,$(proof)))

define proof_rule
$(call job,$(1)):
	@mkdir -p $(FORMAL_BUILD)
	@start=$$$$(date +%s); \
	if sby -f -d $(FORMAL_BUILD)/$(call job,$(1)) $(call file,$(1)).sby $(call task,$(1)) \
	    > $(FORMAL_BUILD)/$(call job,$(1)).log 2>&1; then \
	  echo "passed   $(call job,$(1)) ($$$$(( $$$$(date +%s) - start )) s)"; \
	else \
	  echo "FAILED   $(call job,$(1)), see $(FORMAL_BUILD)/$(call job,$(1)).log"; \
	  grep -E "Assert failed|summary|DONE" $(FORMAL_BUILD)/$(call job,$(1)).log | tail -n 8; \
	  exit 1; \
	fi
endef

$(foreach proof,$(PROOFS),$(eval $(call proof_rule,$(proof))))

clean:
	rm -rf $(FORMAL_BUILD)
