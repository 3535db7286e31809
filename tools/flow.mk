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

# Words for random_start=N in the test list: a random initial state of the design
export SIM_RANDOM_START_WORDS = --two-state=random:{} --two-state-module $(TOP)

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
  gatesyn tools/synth.tcl
