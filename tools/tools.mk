# Commands of the team's tools, included by the top-level Makefile.

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn

# $(call sim_run,SOURCES,TOP,SEED): compile and run in the team simulator
sim_run = $(SIM_BIN) sim $(1) --top $(2) --seed $(3)

# $(call sim_run_rand,SOURCES,TOP,SEED,DUT): the same from a random two-state start in DUT
sim_run_rand = $(SIM_BIN) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4)

# $(call elab_run,FILELIST,TOP): design read with latch, loop and driver checks
elab_run = $(SYN_BIN) lint --top $(2) --rules chip --no-latches -f $(1)
