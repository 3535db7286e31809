# Formal proofs at 2 sets and 4 MSHR entries. Each row is a job name, its .sby file and
# the task in that file. A proof that fails, times out or is left undecided fails the run.

FORMAL_BUILD ?= ../build/formal

PROOFS := mshr:mshr: link_ports:link:ports link_reads:link:reads link_lines:link:lines wb:wb: snp:snp: \
  top_copies:top:copies top_loads:top:loads top_answers:top:answers

proof_job  = $(word 1,$(subst :, ,$(1)))
proof_file = $(word 2,$(subst :, ,$(1)))
proof_task = $(word 3,$(subst :, ,$(1)))

.PHONY: all clean $(foreach proof,$(PROOFS),$(call proof_job,$(proof)))

all: $(foreach proof,$(PROOFS),$(call proof_job,$(proof)))

define proof_rule
$(call proof_job,$(1)):
	@mkdir -p $(FORMAL_BUILD)
	@start=$$$$(date +%s); \
	if sby -f -d $(FORMAL_BUILD)/$(call proof_job,$(1)) $(call proof_file,$(1)).sby $(call proof_task,$(1)) \
	    > $(FORMAL_BUILD)/$(call proof_job,$(1)).log 2>&1; then \
	  echo "passed   $(call proof_job,$(1)) ($$$$(( $$$$(date +%s) - start )) s)"; \
	else \
	  echo "FAILED   $(call proof_job,$(1)), see $(FORMAL_BUILD)/$(call proof_job,$(1)).log"; \
	  grep -E "Assert failed|summary|DONE" $(FORMAL_BUILD)/$(call proof_job,$(1)).log | tail -n 8; \
	  exit 1; \
	fi
endef

$(foreach proof,$(PROOFS),$(eval $(call proof_rule,$(proof))))

clean:
	rm -rf $(FORMAL_BUILD)
