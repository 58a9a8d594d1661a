# SIMULATOR
# One call compiles and runs. Exit status 1 on $error, $fatal or a failed assertion.
# A run ends at its SIM_ERROR_LIMIT-th error, because a design that fails an
# assertion in every cycle would otherwise spend its time printing and end at
# the wall-clock limit rather than as a failure. Each run simulates and builds
# on one thread, because make runs one simulation per core and extra threads
# only cost processor time (about a third more on a top-level test).
SIM_ERROR_LIMIT ?= 200
SIM_RUN = poppy sim --threads 1 --build-threads 1 --stop-after-errors $(SIM_ERROR_LIMIT)
SIM_TOP := --top
SIM_SEED := --seed
SIM_DEFINE := -D
SIM_FILELIST := -f
SIM_TIMESCALE := --timescale 1ns/1ps

# Random start state of every flop and memory in the instances of module $(2), seed $(1)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# File $(1) receives the run's status. Its first word is one of SIM_STATUS_RAN
# once the design was built and started (stopped: ended at the error limit), so
# a refused compile is told from a failed test.
SIM_STATUS = --status $(1) --status-ended
SIM_STATUS_RAN := ran stopped

# SYNTHESIS LINT
# Chip rules refuse latches, combinational loops, and undriven or multiply driven nets.
ELAB_LINT := gatesyn lint --rules chip --no-latches --portable
ELAB_TOP := --top
ELAB_DEFINE := -D
ELAB_FILELIST := -f

# Models of the PDK macros are read as trusted sources
ELAB_MACRO_MODEL := --ours

# SYNTHESIS, PLACE AND ROUTE, EQUIVALENCE
SYNTH := gatesyn
PNR_EXE := laypnr
EQCHECK := eqcheck

# MANY RUNS OF ONE COMPILE
# The simulator's batch mode compiles once and runs one row of plusargs per
# run, in a folder of its own, at most SIM_BATCH_JOBS at once. Seed, defines
# and the random start state are those of the whole batch. tools/sim_batch_row
# reads a row's outcome from the batch's output folder.
SIM_BATCH = poppy batch --plain --threads 1 --build-threads 1 --stop-after-errors $(SIM_ERROR_LIMIT)
SIM_BATCH_ROWS := --lanes
SIM_BATCH_OUT := --out
SIM_BATCH_JOBS := -j
SIM_BATCH_TIMEOUT := --timeout
SIM_BATCH_ROW := tools/sim_batch_row
