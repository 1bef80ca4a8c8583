# tool commands for the project's make targets; the rest of the build names
# no tool directly

SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# $(call sim_run,FILELIST,TOP,SEED,EXTRA) runs one test with assertions on
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# $(call sim_run_random,FILELIST,TOP,SEED,MODULE,EXTRA) starts MODULE's state from random values
sim_run_random = $(SIM) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# $(call elab_check,FILELIST,TOP) refuses latches, loops, undriven and multiply driven nets
elab_check = $(SYNTH) lint --top $(2) --rules chip --no-latches -f $(1)
