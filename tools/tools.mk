# Command lines of the team tools, included by the top Makefile

TEAM_TOOLS := poppy gatesyn
SIM ?= poppy

# Simulator
POPPY_CACHE := $(BUILD)/poppy/cache
POPPY_FLAGS := --timescale 1ns/1ps --threads 1 --cache $(POPPY_CACHE)

# The design runs in two states from values drawn from the run's seed.
# This hides X, so suite entries marked x run in four states from X.
poppy_init_random = --two-state=random $(addprefix --two-state-module ,$(DESIGN_MODULES))
poppy_init_x =

# $(call sim_build_poppy,FILES,TOP,DIR): each run compiles for itself
sim_build_poppy = mkdir -p $(POPPY_CACHE)

# $(call sim_run_poppy,FILES,TOP,DIR,SEED,PLUSARGS)
sim_run_poppy = poppy sim $(POPPY_FLAGS) $(poppy_init_$(INIT)) $(1) --top $(2) --seed $(4) $(5)

# Synthesis lint: $(call synth_lint,TOP,FILELIST,LOG)
synth_lint = tools/elab $(1) $(2) $(3) $(SIM_MODELS)

# Synthesis: $(call synth_run,TOP,FILELIST,SDC,DIR), log in DIR/synth.log
synth_run = gatesyn tools/synth.tcl -top $(1) -f $(2) -sdc $(3) -out $(4) -reset rst_ni \
  -threads $(JOBS) $(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)') \
  $(addprefix -lib ,$(SYNTH_LIBS)) 2>&1 | tee $(4)/synth.log
