# Commands of the simulator (poppy), synthesis (gatesyn), the router (laypnr)
# and the equivalence checker (eqcheck)

JOBS         ?= $(shell nproc)
FLOW_HOME    ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR      := $(PLATFORM_DIR)/lib/NLDM

# Simulator
#
# The test runner hands each test over as one line of words and reads back a
# verdict a line. A batch compiles once for all rows that share their compile
# words, so the whole list costs one build per configuration.
SIM_TIMEOUT         ?= 1200
SIM_COMPILE_TIMEOUT ?= 600

# Words for random_start=N[:MODULE] in the test list: a random initial state of
# MODULE, the design's top by default
export SIM_RANDOM_START_WORDS = --two-state=random:{seed} --two-state-module {module}

# $ROWS holds the rows, $OUT gets rows/N for each and results.txt with
# "N pass|fail|timeout"; $SIM_JOBS rows run at once
export SIM_BATCH = rm -rf "$$OUT" && mkdir -p "$$OUT" && \
  { poppy batch --plain --lanes "$$ROWS" --out "$$OUT" -j "$$SIM_JOBS" \
      --timeout $(SIM_TIMEOUT) --compile-timeout $(SIM_COMPILE_TIMEOUT) \
      > "$$OUT/batch.log" 2>&1 || true; } && \
  awk '{ print $$1, ($$3 == "EXIT" && $$4 == "status=0") ? "pass" : \
                   ($$3 == "NONE" && $$4 == "timeout") ? "timeout" : "fail" }' \
    "$$OUT/records.txt" > "$$OUT/results.txt"

# Compiles the words in $WORDS and runs nothing
export SIM_CHECK = poppy sim --lint-only $$WORDS

# Gate-level simulation: the netlist with the kit's RVT cell models, untimed,
# so that every register without a reset starts unknown. $(1) holds the
# netlist and the bench's words. A run past GATE_TIMEOUT seconds fails.
CELL_MODEL_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS     = $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) $(CELL_MODEL_DIR)/empty.v
GATE_TIMEOUT   ?= 1800
GATE_SIM        = timeout $(GATE_TIMEOUT) poppy sim -nospecify $(CELL_MODELS) $(1)

# Synthesis
SYNTH_CORNER_LIBS := \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACRO_LIBS := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches

SYNTH = SYNTH_TOP=$(TOP) \
  SYNTH_OUT=$(SYNTH_DIR) \
  SYNTH_FILELIST=$(RTL_LIST) \
  SYNTH_SDC=$(SDC) \
  SYNTH_LIBS="$(SYNTH_CORNER_LIBS) $(SYNTH_MACRO_LIBS)" \
  SYNTH_LEFS="$(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef" \
  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
  SYNTH_BLACKBOXES="$(MACROS)" \
  SYNTH_RESET=rst_ni \
  SYNTH_UNTIMED_INPUTS=rst_ni \
  SYNTH_THREADS=$(JOBS) \
  SYNTH_STAGE_GROUPS="$(SYNTH_STAGES)" \
  SYNTH_PARAMS="$(SYNTH_PARAMS)" \
  SYNTH_HINTS=$(SYNTH_HINTS) \
  SYNTH_KEEP_MODULES="$(SYNTH_KEEP_MODULES)" \
  gatesyn tools/synth.tcl

# Router and equivalence checker
#
# Layout runs the gate-level checks on the synthesized netlist, then the stock
# flow on the router from that netlist, checks wiring, routing violations and
# both corners' slack, and proves each unit of the routed netlist equal to its
# RTL with the stages of synthesis as hints. The units are kept as modules in
# synthesis (SYNTH_KEEP_MODULES) and in layout (hooks/keep_modules.tcl), a hook
# because the router did not take PNR_KEEP_MODULES from the environment under
# the stock scripts (units with new ports).
ROUTER    := $(shell command -v laypnr)
PNR_FLOW  = $(PNR_DIR)/flow
PNR_FINAL = $(PNR_FLOW)/results/asap7/$(TOP)/base
PNR_LOGS  = $(PNR_FLOW)/logs/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(TOP)/base
EQ_LIBS   = $(SYNTH_CORNER_LIBS) $(SYNTH_MACRO_LIBS)

comma := ,
empty :=
space := $(empty) $(empty)

# The netlist and SDC are put in place as the flow's own synthesis results, and
# make is told (-o) to take them as they are, so no stage of the flow is redone
# from the RTL. A failed flow step still lets the checks and the proof report
# on what it left, and fails the target at the end.
define PNR_RECIPE
rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/eq/in $(PNR_FINAL)
$(SYNTH) > $(PNR_DIR)/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth.log; exit 1; }
head -n 4 $(SYNTH_DIR)/results.txt | tail -n 3
$(MAKE) --no-print-directory gate GATE_NETLIST=$(abspath $(SYNTH_DIR)/$(TOP).v) \
  GATE_DIR=$(PNR_DIR)/gate || touch $(PNR_DIR)/failed
cp $(SYNTH_DIR)/$(TOP).v $(PNR_FINAL)/1_2_yosys.v
cp $(SDC) $(PNR_FINAL)/1_2_yosys.sdc
start=$$(date +%s); $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  $(if $(SYNTH_KEEP_MODULES),PRE_FLOORPLAN_TCL=$(abspath tools/hooks/keep_modules.tcl)) \
  WORK_HOME=$(abspath $(PNR_FLOW)) OPENROAD_EXE=$(ROUTER) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(TOP).v) \
  -o $(abspath $(PNR_FINAL))/1_2_yosys.v -o $(abspath $(PNR_FINAL))/1_2_yosys.sdc \
  > $(PNR_DIR)/flow.log 2>&1 || { tail -n 20 $(PNR_DIR)/flow.log; echo "FAILED   layout flow"; \
  touch $(PNR_DIR)/failed; }; echo "layout took $$(( $$(date +%s) - start )) s on $(JOBS) threads"
$(PYTHON) tools/pnr_check.py $(PNR_LOGS) $(PNR_FINAL) $(PNR_REPORTS) || touch $(PNR_DIR)/failed
$(MAKE) --no-print-directory pnr-proofs PNR_DIR=$(PNR_DIR) SYNTH_PARAMS="$(SYNTH_PARAMS)" || touch $(PNR_DIR)/failed
test ! -e $(PNR_DIR)/failed
endef

# Proofs of the routed netlist, one a unit (PNR_UNITS), each against a
# reference of the unit alone at its share of SYNTH_PARAMS, PNR_PROOF_JOBS at
# a time. The job names the clock and the reset. Each proof has
# PNR_PROOF_BUDGET seconds, and only a proved equivalence passes.
# PNR_NETLIST names another netlist of the flow, for a run that stopped
# before the routed one was written. PNR_PROOF_THREADS, if set, caps the
# threads of each proof on a shared machine.
PNR_PROOF_BUDGET  ?= 1800
PNR_PROOF_JOBS    ?= 2
PNR_PROOF_THREADS ?=
PNR_NETLIST       ?= $(PNR_FINAL)/6_final.v
PNR_EQ = $(abspath $(PNR_DIR)/eq)
unit_params = $(foreach param,$(SYNTH_PARAMS),$(if $(shell grep -lw \
  "parameter.*$(firstword $(subst =, ,$(param)))" rtl/$(1).sv),-G $(param)))

# gatesyn's reference of RTL module $(2) in proof folder $(1), with the words
# $(3) (parameters, more boxes)
PNR_REF = gatesyn ref --top $(2) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(MACROS)) \
  $(3) -o $(PNR_EQ)/$(1)/in/ref.v --findings $(PNR_EQ)/$(1)/ref.findings -F $(RTL_LIST)

# Output bits that nothing in the routed netlist reads lose their drivers in
# layout. open_outputs.py lists them in the proof's left_out.txt, checking
# each at every instance of the module in the netlist, and writes the job's
# designs: when bits are left out, both sides are wrapped in a module without
# them. The results line counts every bit of the left_out lists.
PNR_LEFT_OUT = $$(test -e $(PNR_EQ)/$(1)/left_out.txt && \
  echo ", unread bits left out: $$(cat $(PNR_EQ)/$(1)/left_out*.txt | wc -l)")

# One proof in folder $(1), whose in/routed.v holds the candidate: $(2) writes
# the reference, $(3) is its top and $(4) the candidate's
define PNR_EQ_RUN
start=$$(date +%s); { $(2) > $(PNR_EQ)/$(1)/ref.log 2>&1 && \
$(PYTHON) tools/open_outputs.py $(PNR_EQ)/$(1) --netlist $(PNR_NETLIST) --top $(TOP) \
  --golden $(3) --candidate $(4) > $(PNR_EQ)/$(1)/job.yaml 2> $(PNR_EQ)/$(1)/open_outputs.log && \
printf '%s\n' \
  "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]" \
  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" \
  "reset: {rst_ni: 0}" "reset_cycles: 2" "hints: ['in/stages']" \
  "budget_wall_s: $(PNR_PROOF_BUDGET)" $(if $(PNR_PROOF_THREADS),"threads: $(PNR_PROOF_THREADS)") \
  "report_json: report.json" "log_file: eqcheck.log" >> $(PNR_EQ)/$(1)/job.yaml && \
  cd $(PNR_EQ)/$(1) && eqcheck --config job.yaml > run.log 2>&1; } && \
  echo "passed   routed $(1) equal to its RTL in $$(( $$(date +%s) - start )) s$(PNR_LEFT_OUT)" | \
    tee -a $(PNR_EQ)/results.txt || \
  { echo "FAILED   routed $(1) equal to its RTL (exit $$?) after $$(( $$(date +%s) - start )) s$(PNR_LEFT_OUT)" | \
    tee -a $(PNR_EQ)/results.txt; tail -n 3 $(PNR_EQ)/$(1)/run.log 2>/dev/null || \
    cat $(PNR_EQ)/$(1)/open_outputs.log 2>/dev/null || tail -n 3 $(PNR_EQ)/$(1)/ref.log; }
endef

define PNR_UNIT_PROOF
rm -rf $(PNR_EQ)/$(1) && mkdir -p $(PNR_EQ)/$(1)/in
cp $(PNR_NETLIST) $(PNR_EQ)/$(1)/in/routed.v
cp -r $(PNR_EQ)/stages $(PNR_EQ)/$(1)/in/stages
$(call PNR_EQ_RUN,$(1),$(call PNR_REF,$(1),$(1),$(call unit_params,$(1))),$(1),$(1))
endef

# A unit of PNR_PARTED_UNITS can be proved in parts (PNR_PARTS_unit), which
# stay modules in synthesis and layout. Its reference is written with the
# parts as boxes, one box for each set of parameters (--boxes-by-parameters),
# whose values the .boxes file gives. unit_parts.py pairs these boxes with the
# parts of the netlist by instance name, since synthesis names the variants of
# a module by a hash of its own, and writes parts/NAME with the netlist
# module, its RTL module and its parameters for each part. It also writes the
# candidate of the unit's top level (folder UNIT.top): the netlist with the
# part instances renamed to their boxes and the parts' modules left out.
#
# The router can move logic across a part's ports and give the part ports of
# its own (LPN-0191), and such a part no longer matches its RTL alone. Its
# RTL module is then listed in UNIT.top/merged.txt, the reference is written
# again without that box, and the part is proved inside the top level. $(2)
# holds more --merge words for unit_parts.py, one for each part to merge so.
PNR_PARTS_ARGS = --reference $(PNR_EQ)/$(1).top/in/ref.v --netlist $(PNR_NETLIST) --unit $(1) $(PNR_PARTS_$(1))
PNR_SPLIT_REF = $(call PNR_REF,$(1).top,$(1),--boxes-by-parameters $(2) $(call unit_params,$(1))) \
  >> $(PNR_EQ)/$(1).top/parts_ref.log 2>&1

define PNR_SPLIT
rm -rf $(PNR_EQ)/$(1).top && mkdir -p $(PNR_EQ)/$(1).top/in && \
  cp -r $(PNR_EQ)/stages $(PNR_EQ)/$(1).top/in/stages && \
  $(call PNR_SPLIT_REF,$(1),$(addprefix --blackbox ,$(PNR_PARTS_$(1)))) && \
  $(PYTHON) tools/unit_parts.py list $(PNR_PARTS_ARGS) $(2) \
    --merged $(PNR_EQ)/$(1).top/merged.txt \
    > $(PNR_EQ)/$(1).top/parts.txt 2> $(PNR_EQ)/$(1).top/parts.log && \
  { test ! -s $(PNR_EQ)/$(1).top/merged.txt || { \
    boxes=$$(for part in $(PNR_PARTS_$(1)); do \
      grep -qx "$$part" $(PNR_EQ)/$(1).top/merged.txt || echo "--blackbox $$part"; done) && \
    $(call PNR_SPLIT_REF,$(1),$$boxes) && \
    echo "merged   $$(paste -sd " " $(PNR_EQ)/$(1).top/merged.txt) into $(1).top" | \
      tee -a $(PNR_EQ)/results.txt; }; } && \
  $(PYTHON) tools/unit_parts.py top $(PNR_PARTS_ARGS) --output $(PNR_EQ)/$(1).top/in/routed.v \
    --left-out $(PNR_EQ)/$(1).top/left_out_boxes.txt 2>> $(PNR_EQ)/$(1).top/parts.log && \
  while read -r name part; do echo "$$part" > $(PNR_EQ)/parts/$$name; done < $(PNR_EQ)/$(1).top/parts.txt || \
  { echo "FAILED   parts of $(1) not found in $(PNR_NETLIST)" | tee -a $(PNR_EQ)/results.txt; \
    cat $(PNR_EQ)/$(1).top/parts.log $(PNR_EQ)/$(1).top/parts_ref.log 2>/dev/null | tail -n 3; }
endef

# The unit's top level, its reference and candidate written by PNR_SPLIT
PNR_TOP_PROOF = $(call PNR_EQ_RUN,$(1).top,test -s $(PNR_EQ)/$(1).top/in/routed.v,$(1),$(1))

define PNR_PART_PROOF
rm -rf $(PNR_EQ)/$(1) && mkdir -p $(PNR_EQ)/$(1)/in
cp $(PNR_NETLIST) $(PNR_EQ)/$(1)/in/routed.v
cp -r $(PNR_EQ)/stages $(PNR_EQ)/$(1)/in/stages
set -- $$(cat $(PNR_EQ)/parts/$(1)) && module=$$1 && rtl=$$2 && shift $$(( $$# < 2 ? $$# : 2 )); \
  $(call PNR_EQ_RUN,$(1),test -n "$$rtl" && $(call PNR_REF,$(1),$$rtl,$$*),$$rtl,$$module)
endef

PNR_PROOF = $(if $(filter $(addsuffix .top,$(PNR_PARTED_UNITS)),$(1)),$(call PNR_TOP_PROOF,$(basename $(1))),$(if \
  $(filter $(PNR_UNITS),$(1)),$(call PNR_UNIT_PROOF,$(1)),$(call PNR_PART_PROOF,$(1))))

PNR_SUBMAKE = $(MAKE) --no-print-directory -k -j $(PNR_PROOF_JOBS) PNR_DIR=$(PNR_DIR) SYNTH_PARAMS="$(SYNTH_PARAMS)"

# A parted unit whose whole proof failed is proved in parts in its place
define PNR_FALLBACK
grep -q '^passed   routed $(1) ' $(PNR_EQ)/results.txt || { echo "proving $(1) in parts"; \
  $(call PNR_SPLIT,$(1)); parts=$$(cut -d ' ' -f 1 $(PNR_EQ)/$(1).top/parts.txt 2>/dev/null); \
  sed -i '/^$(1)$$/d' $(PNR_EQ)/proofs.txt && printf '%s\n' $(1).top $$parts >> $(PNR_EQ)/proofs.txt && \
  $(PNR_SUBMAKE) pnr-proof-$(1).top $$(for part in $$parts; do echo pnr-proof-$$part; done); }
endef

# The router can also move logic across a part's ports without new ports, by
# inverting a signal on both sides. A unit proved in parts whose part proofs
# failed is proved once more with those parts inside its top level, and the
# failed part proofs leave proofs.txt, since the new top-level proof covers them.
define PNR_MERGE_FALLBACK
test ! -s $(PNR_EQ)/$(1).top/parts.txt || { failed=$$(for name in $$(cut -d ' ' -f 1 $(PNR_EQ)/$(1).top/parts.txt); do \
  grep -q "^FAILED   routed $$name " $(PNR_EQ)/results.txt && { sed -i "/^$$name$$/d" $(PNR_EQ)/proofs.txt; \
  cut -d ' ' -f 2 $(PNR_EQ)/parts/$$name; }; done | sort -u); test -z "$$failed" || { \
  echo "proving $(1).top again with $$(echo $$failed) inside"; \
  merges=$$(for part in $$failed; do printf -- '--merge %s ' $$part; done); \
  $(call PNR_SPLIT,$(1),$$merges); \
  $(PNR_SUBMAKE) pnr-proof-$(1).top; }; }
endef

# Every unit whole, but those of PNR_SPLIT_UNITS, whose top level and parts are
# proved instead. proofs.txt lists the proofs, and each must pass.
define PNR_PROOFS_RECIPE
rm -rf $(PNR_EQ)/results.txt $(PNR_EQ)/parts
test -e $(PNR_NETLIST) || { echo "FAILED   no netlist $(PNR_NETLIST)"; exit 1; }
mkdir -p $(PNR_EQ)/parts && echo "proving the units of $(PNR_NETLIST)" | tee $(PNR_EQ)/netlist.txt
$(foreach unit,$(PNR_SPLIT_UNITS),$(call PNR_SPLIT,$(unit))
)
printf '%s\n' $(filter-out $(PNR_SPLIT_UNITS),$(PNR_UNITS)) $(addsuffix .top,$(PNR_SPLIT_UNITS)) \
  $$(ls $(PNR_EQ)/parts) > $(PNR_EQ)/proofs.txt
$(PNR_SUBMAKE) $$(sed 's/^/pnr-proof-/' $(PNR_EQ)/proofs.txt)
$(foreach unit,$(filter $(PNR_UNITS),$(filter-out $(PNR_SPLIT_UNITS),$(PNR_PARTED_UNITS))),$(call \
  PNR_FALLBACK,$(unit))
)
$(foreach unit,$(PNR_PARTED_UNITS),$(call PNR_MERGE_FALLBACK,$(unit))
)
test "$$(grep -c '^passed' $(PNR_EQ)/results.txt)" -eq "$$(wc -l < $(PNR_EQ)/proofs.txt)"
endef

# Equivalence of one module against the same module at another revision. The
# module is synthesized alone, with its stages kept as hints, and its netlist is
# proved against a reference that gatesyn writes from the other revision's RTL.
EQ_DIR = $(BUILD)/equiv/$(EQ_MODULE)

define EQUIV_RECIPE
rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/golden $(EQ_DIR)/in
git archive $(EQ_REV) rtl | tar -x -C $(EQ_DIR)/golden
$(MAKE) --no-print-directory synth TOP=$(EQ_MODULE) SYNTH_DIR=$(EQ_DIR)/synth \
  SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_HINTS=$(EQ_DIR)/stages > $(EQ_DIR)/synth.log 2>&1 || { tail -n 20 $(EQ_DIR)/synth.log; exit 1; }
cp $(EQ_DIR)/synth/$(EQ_MODULE).v $(EQ_DIR)/in/net.v
gatesyn ref --top $(EQ_MODULE) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(MACROS)) \
  $(addprefix -G ,$(SYNTH_PARAMS)) -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/ref.findings -F $(EQ_DIR)/golden/$(RTL_LIST) \
  > $(EQ_DIR)/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }
printf '%s\n' "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(EQ_MODULE)'" \
  "verilog_design2_top: '$(EQ_MODULE)'" \
  "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]" \
  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" "hints: ['stages']" \
  "budget_wall_s: 1800" "report_json: report.json" "log_file: eqcheck.log" > $(EQ_DIR)/job.yaml
cd $(EQ_DIR) && { eqcheck --config job.yaml > run.log 2>&1 && \
  echo "passed   $(EQ_MODULE) equal to $(EQ_MODULE) of $(EQ_REV)"; } || \
  { tail -n 5 run.log; echo "FAILED   $(EQ_MODULE) equal to $(EQ_MODULE) of $(EQ_REV)"; exit 1; }
endef
