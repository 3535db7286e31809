# Formal proofs at 2 sets and 4 MSHR entries, and the miss decision's also at 16 entries.
# Each row is a job name, its wall-clock bound in seconds, its .sby file and the task in that
# file. A proof that fails, passes its bound or is left undecided fails the run, and so does
# one that leaves no verdict. Each bound is at least twice the longest time seen for its proof
# and never under 600 s, so that a slower machine does not time out a short proof.

FORMAL_BUILD ?= ../build/formal

# The longest proofs come first, so that make -j starts them before the short ones.
PROOFS := \
  top_answers:3600:top:answers \
  top_copies:2400:top:copies \
  top_loads:2400:top:loads \
  mshr_ports:900:mshr:ports \
  link_lines:1800:link:lines \
  link_ports:1800:link:ports \
  link_reads:1800:link:reads \
  mshr_lemmas_ids:600:mshr:lemmas_ids \
  mshr_lemmas_entries:600:mshr:lemmas_entries \
  mshr_lemmas_search:600:mshr:lemmas_search \
  mshr_lemmas_lines:600:mshr:lemmas_lines \
  mshr_decide_4:600:decide:entries4 \
  mshr_decide_16:600:decide:entries16 \
  wb:600:wb: \
  snp:600:snp:

proof_job   = $(word 1,$(subst :, ,$(1)))
proof_bound = $(word 2,$(subst :, ,$(1)))
proof_file  = $(word 3,$(subst :, ,$(1)))
proof_task  = $(word 4,$(subst :, ,$(1)))

PROOF_JOBS := $(foreach proof,$(PROOFS),$(call proof_job,$(proof)))

.PHONY: all proofs clean $(PROOF_JOBS)

# Every proof runs, then the verdicts are counted
all:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(addprefix $(FORMAL_BUILD)/,$(addsuffix .verdict,$(PROOF_JOBS)))
	@$(MAKE) --no-print-directory -k proofs 2>&1 | grep --line-buffered -v '^make\[[0-9]*\]: ' || true
	@passed=0; failed=0; \
	for job in $(PROOF_JOBS); do \
	  if [ "$$(cat $(FORMAL_BUILD)/$$job.verdict 2>/dev/null)" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

proofs: $(PROOF_JOBS)

# The bound covers the whole run, reading the design included. On a time-out the run
# is stopped, and the solvers with it.
define proof_rule
$(call proof_job,$(1)):
	@mkdir -p $(FORMAL_BUILD)
	@job=$(call proof_job,$(1)); log=$(FORMAL_BUILD)/$$$$job.log; start=$$$$(date +%s); \
	timeout $(call proof_bound,$(1)) sby -f -d $(FORMAL_BUILD)/$$$$job \
	  $(call proof_file,$(1)).sby $(call proof_task,$(1)) > $$$$log 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$status -eq 0 ] && grep -q "DONE (PASS" $$$$log; then \
	  echo pass > $(FORMAL_BUILD)/$$$$job.verdict; \
	  echo "passed   $$$$job ($$$$seconds s)"; \
	elif [ $$$$status -eq 124 ]; then \
	  echo timeout > $(FORMAL_BUILD)/$$$$job.verdict; \
	  echo "FAILED   $$$$job: timed out after $(call proof_bound,$(1)) s, see $$$$log"; \
	  exit 1; \
	else \
	  echo fail > $(FORMAL_BUILD)/$$$$job.verdict; \
	  echo "FAILED   $$$$job ($$$$seconds s), see $$$$log"; \
	  grep -E "Assert failed|summary|DONE|ERROR" $$$$log | tail -n 8; \
	  exit 1; \
	fi
endef

$(foreach proof,$(PROOFS),$(eval $(call proof_rule,$(proof))))

clean:
	rm -rf $(FORMAL_BUILD)
