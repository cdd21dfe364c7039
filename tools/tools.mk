# Commands of the team's own tools. The Makefile includes this file and
# speaks only of SIM_*, ELAB_* and SYNTH_* from here on.

SIM_CACHE ?= $(BUILD)/sim-cache

# sim_run: file-list arguments, top module, plusargs
SIM_RUN = poppy sim --cache $(SIM_CACHE) --timescale 1ns/1ps

# The option that seeds the simulator's own random generator, followed by the seed
SIM_SEED = --seed

# Synthesis lint of the shipped build: latches, loops, undriven and multiply
# driven nets are refused.
ELAB_RUN = gatesyn lint --rules chip --no-latches

# Synthesis at the slow corner, of the whole top or of the unit named after it.
SYNTH_RUN = bash tools/synth.sh

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Layout by laypnr under the OpenROAD flow scripts, equivalence by eqcheck.
PNR_RUN = bash tools/pnr.sh
EQUIV_RUN = bash tools/equiv.sh

# Netlists run without their cells' timing.
NETLIST_SIM_RUN = $(SIM_RUN) -nospecify
