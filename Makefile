# Meadowlands-L1D

TOP       := mdl_l1d
RTL_LIST  := rtl/mdl_l1d.f
TB_LIST   := dv/tb/mdl_tb.f
TB_TOP    := mdl_tb
TESTS     := dv/tests.list
KNOWN     := dv/known_issues.list
MUTANTS   := dv/mutants.tsv
SDC       := syn/constraints.sdc
BUILD     := build
SYNTH_DIR := $(BUILD)/synth
PYTHON    ?= python3
MACROS    := $(basename $(notdir $(wildcard rtl/macros/*.sv)))

export TOP TB_LIST TB_TOP

include tools/flow.mk

# Shipped build configurations and their top parameters
CONFIGS        := default mshr8 mshr24 rq16 sets2 pfd64 pfd256
PARAMS_default :=
PARAMS_mshr8   := MSHR_ENTRIES=8
PARAMS_mshr24  := MSHR_ENTRIES=24
PARAMS_rq16    := RQ_ENTRIES=16
PARAMS_sets2   := NUM_SETS=2
PARAMS_pfd64   := PF_DELTA_ENTRIES=64
PARAMS_pfd256  := PF_DELTA_ENTRIES=256

# A check prints one line with its verdict and, on a failure, its log
check = { $(2) > $(BUILD)/log/$(1).log 2>&1 && echo "passed   $(1)"; } || \
  { echo "FAILED   $(1), see $(BUILD)/log/$(1).log"; tail -n 20 $(BUILD)/log/$(1).log; exit 1; }

.PHONY: all lint test elab coverage formal model synth mutants mutant-proofs equiv pnr pnr-synth \
  pnr-proofs gate clean

all: lint test elab

$(BUILD)/log:
	@mkdir -p $@

# Lint
lint: $(foreach config,$(CONFIGS),lint-verilator-$(config) lint-slang-$(config))

lint-verilator-%: | $(BUILD)/log
	@$(call check,$@,verilator --lint-only -Wall --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) lint/verilator.vlt -F $(RTL_LIST))

lint-slang-%: | $(BUILD)/log
	@$(call check,$@,slang --top $(TOP) -Wextra -Werror \
	  $(addprefix -G ,$(PARAMS_$*)) -f lint/slang.f -F $(RTL_LIST))

# Elaboration by synthesis
elab: $(foreach config,$(CONFIGS),elab-$(config))

elab-%: | $(BUILD)/log
	@$(call check,$@,$(ELAB) $(addprefix -G ,$(PARAMS_$*)) -F $(RTL_LIST))

# Simulation; NAMES picks rows of the test list
NAMES ?=
test:
	@$(PYTHON) scripts/run_tests.py --list $(TESTS) --known $(KNOWN) \
	  --out $(BUILD)/test --jobs $(JOBS) $(NAMES)

# A mutant that hangs past the bench's own watchdog counts as not caught
mutants: SIM_TIMEOUT := 300
mutants:
	@$(PYTHON) scripts/run_mutants.py --table $(MUTANTS) --out $(BUILD)/mutants \
	  --jobs $(JOBS) $(if $(MUTANTS_ALL),--all)

# Equivalence proofs of the rows marked equivalent
mutant-proofs:
	@$(PYTHON) scripts/prove_mutants.py --table $(MUTANTS) --out $(BUILD)/mutant_proofs

# Line, branch and cover-point coverage of the test list in Verilator, summed up
# by lcov (Debian package lcov) with the exclusions of dv/coverage.lcovrc
coverage:
	@$(PYTHON) scripts/run_coverage.py --list $(TESTS) --known $(KNOWN) \
	  --lcovrc dv/coverage.lcovrc --cover-points dv/cover_points.list \
	  --out $(BUILD)/coverage --jobs $(JOBS) $(NAMES)

# Formal proofs of formal/, JOBS at a time, each within its own time bound
formal:
	@$(MAKE) --no-print-directory -C formal -j $(JOBS) FORMAL_BUILD=$(abspath $(BUILD))/formal

# Murphi models, each on one core
model:
	@$(MAKE) --no-print-directory -C dv/model

# Full-size synthesis at the slow corner, with the worst paths into each unit
# and into each stage of the pipeline lanes
SYNTH_STAGES := stage1 u_pipe.*s1_q* stage2 u_pipe.*s2_q* stage3 u_pipe.*s3_q* \
  stage4 u_pipe.*s4_q* response u_pipe.*resp_q*
synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@$(SYNTH) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	@cat $(SYNTH_DIR)/results.txt $(SYNTH_DIR)/stages.txt

# Equivalence of one module against the same module at revision EQ_REV, outside CI,
# for a change that must not alter behaviour
EQ_MODULE ?= mdl_amo
EQ_REV    ?= main

equiv:
	@$(EQUIV_RECIPE)

# Layout and equivalence, outside CI. The full design is far too large for the
# flow, so it is laid out at the smallest legal queues and MSHR file and at 8
# sets, the fewest that keep the data banks on SRAM macros.
PNR_DIR    := $(BUILD)/pnr
PNR_PARAMS := NUM_SETS=8 MSHR_ENTRIES=8 RQ_ENTRIES=16 PFQ_ENTRIES=8

# The units stay modules through synthesis and layout, and the routed netlist
# is proved equal to the RTL one unit at a time (pnr-proofs, which also runs
# alone on a finished layout).
PNR_UNITS := mdl_pipe mdl_arr mdl_mshr mdl_rq mdl_link mdl_ufill mdl_wb mdl_snp \
  mdl_amo mdl_pf mdl_ras mdl_csr

# The parts of the units of PNR_PARTED_UNITS stay modules as well, so that
# such a unit can be proved in parts: each part against its own RTL, and the
# unit's top level with the parts as black boxes. The units of PNR_SPLIT_UNITS
# are always proved that way, because their whole proofs gave no answer in good
# time. The others are proved whole, and in parts only if that fails.
PNR_PARTED_UNITS   := mdl_mshr mdl_pipe mdl_ras
PNR_SPLIT_UNITS    := mdl_mshr
PNR_PARTS_mdl_mshr := mdl_mshr_issue mdl_mshr_search mdl_mshr_count mdl_mshr_class \
  mdl_mshr_victim mdl_mshr_decide mdl_mshr_write mdl_mshr_reserve
PNR_PARTS_mdl_pipe := mdl_pipe_load_lane mdl_pipe_store_lane mdl_pipe_mlane mdl_line_mover \
  mdl_bank_arb
PNR_PARTS_mdl_ras  := mdl_ras_scrub mdl_ras_repair mdl_ras_watchdog mdl_ras_records
PNR_PARTS := $(foreach unit,$(PNR_PARTED_UNITS),$(PNR_PARTS_$(unit)))

pnr pnr-synth: SYNTH_DIR := $(PNR_DIR)/synth
pnr pnr-synth: SYNTH_PARAMS := $(PNR_PARAMS)
pnr pnr-synth: SYNTH_HINTS := $(PNR_DIR)/eq/stages
pnr pnr-synth: SYNTH_KEEP_MODULES := $(PNR_UNITS) $(PNR_PARTS)
pnr:
	$(PNR_RECIPE)

# Synthesis of the layout's netlist alone, for proofs without a layout
# (make pnr-proofs PNR_NETLIST=build/pnr/synth/mdl_l1d.v)
pnr-synth:
	@rm -rf $(SYNTH_DIR) $(SYNTH_HINTS) && mkdir -p $(SYNTH_DIR) $(PNR_DIR)/eq
	@$(SYNTH) > $(PNR_DIR)/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth.log; exit 1; }
	@head -n 4 $(SYNTH_DIR)/results.txt | tail -n 3

pnr-proofs: SYNTH_PARAMS ?= $(PNR_PARAMS)
pnr-proofs:
	@$(PNR_PROOFS_RECIPE)

pnr-proof-%:
	@$(call PNR_PROOF,$*)

# Gate-level runs at the layout's parameters, outside CI: four top-level tests
# on the synthesized netlist, one of them with resets under traffic, one with
# two caches running atomics, snoops and both prefetch engines, and one with
# the same traffic under error responses, flips, poison and resets, and a
# reset from unknown state. Without GATE_NETLIST the netlist is synthesized first.
# The bench lists of dv/gate leave out the RTL and the property and cover-point
# binds, which name RTL internals.
GATE_DIR     := $(BUILD)/gate
GATE_PARAMS  := $(PNR_PARAMS)
GATE_NETLIST ?=
GATE_SEED    := 32
GATE_OPS     := 300

# A gate-level check passes on a clean exit and its bench's own pass line
gate_check = { $(2) > $(GATE_DIR)/$(1).log 2>&1 && grep -q "$(3)" $(GATE_DIR)/$(1).log && \
  echo "passed   $(1)"; } || { echo "FAILED   $(1), see $(GATE_DIR)/$(1).log"; \
  tail -n 20 $(GATE_DIR)/$(1).log; touch $(GATE_DIR)/failed; }

gate: SYNTH_DIR := $(GATE_DIR)/synth
gate: SYNTH_PARAMS := $(GATE_PARAMS)
gate: NETLIST = $(or $(GATE_NETLIST),$(SYNTH_DIR)/$(TOP).v)
gate:
	@rm -f $(GATE_DIR)/failed && mkdir -p $(GATE_DIR)
	@$(if $(GATE_NETLIST),,rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR) && \
	  $(call gate_check,synthesis,$(SYNTH),.))
	@$(call gate_check,gate-random_llc,$(call GATE_SIM,$(NETLIST) -F dv/gate/mdl_gate_tb.f \
	  --top $(TB_TOP) $(addprefix -G,$(GATE_PARAMS)) +TEST=random_llc +SEED=$(GATE_SEED) \
	  +OPS=$(GATE_OPS)),^TEST random_llc SEED $(GATE_SEED): PASS)
	@$(call gate_check,gate-reset_mid_traffic,$(call GATE_SIM,$(NETLIST) -F dv/gate/mdl_gate_tb.f \
	  --top $(TB_TOP) $(addprefix -G,$(GATE_PARAMS)) +TEST=reset_mid_traffic \
	  +SEED=38),^TEST reset_mid_traffic SEED 38: PASS)
	@$(call gate_check,gate-random_atomics,$(call GATE_SIM,$(NETLIST) -F dv/gate/mdl_gate_tb.f \
	  --top $(TB_TOP) $(addprefix -G,$(GATE_PARAMS)) -GNUM_CACHES=2 +TEST=random_atomics \
	  +SEED=900 +MODE=3 +PF_ENGINE=2 +PF_STREAMS=20),^TEST random_atomics SEED 900: PASS)
	@$(call gate_check,gate-random_atomics_injection,$(call GATE_SIM,$(NETLIST) \
	  -F dv/gate/mdl_gate_tb.f --top $(TB_TOP) $(addprefix -G,$(GATE_PARAMS)) -GNUM_CACHES=2 \
	  +TEST=random_atomics +SEED=803 +ERROR_PERIOD=400 +FLIP_PERIOD=300 +POISON_PERIOD=700 \
	  +RESETS=2 +CMO_ERROR_PERIOD=500),^TEST random_atomics SEED 803: PASS)
	@$(call gate_check,gate-reset-unknown,$(call GATE_SIM,$(NETLIST) -F dv/gate/tb_gate_reset.f \
	  --top tb_gate_reset),^GATE RESET PASS)
	@test ! -e $(GATE_DIR)/failed

clean:
	rm -rf $(BUILD) obj_dir
