# TOOL COMMANDS
# The Makefile speaks of the simulator, synthesis and the elaboration check
# alone. Their commands live here, so a change of tool stays in this folder.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

TOOL_PROGRAMS := poppy gatesyn laypnr eqcheck
CI_TOOL_PROGRAMS := poppy gatesyn

# SIMULATOR
# Templates for the test runner. Fields in braces are filled per image or per
# test: filelist, top, image (the image folder), name and plusargs. The build
# compiles the image into the cache and stops at time 0, which exits 1, so an
# image in the cache tells that the sources compiled. The cache keys an image
# by the options and their order, so every run repeats them exactly and only
# the value of -timeout and the plusargs differ. The time limit is in ticks
# of 1 ps and lies far beyond any test, whose own watchdog counts cycles.
# One simulating thread and one build thread: with the default threading a
# whole-fabric run grows to 6.7 GB, with one thread it stays near 2 GB.
SIM_DEFAULT := poppy
SIM_OPTIONS = --timescale 1ns/1ps -f {filelist} --top {top} --cache {image}/cache \
  --threads 1 --build-threads 1
SIM_TIME_LIMIT = 1000000000000000
TEST_BUILD_poppy = rm -rf {image}/cache; poppy sim $(SIM_OPTIONS) -timeout 0; \
  ls {image}/cache/*.image > /dev/null
TEST_RUN_poppy = poppy sim $(SIM_OPTIONS) -timeout $(SIM_TIME_LIMIT) {plusargs}

# GATE-LEVEL SIMULATION
# The same templates for a synthesized netlist. GATE_LIBRARY lists the
# netlists and the cell models, whose modules are never tops. The netlist has
# no delays, so specify blocks and timing checks are off, and every register
# of the cell models starts unknown.
GATE_SIM_OPTIONS = $(SIM_OPTIONS) -nospecify $(addprefix -v ,$(GATE_LIBRARY))
GATE_BUILD = rm -rf {image}/cache; poppy sim $(GATE_SIM_OPTIONS) -timeout 0; \
  ls {image}/cache/*.image > /dev/null
GATE_RUN = poppy sim $(GATE_SIM_OPTIONS) -timeout $(SIM_TIME_LIMIT) {plusargs}

# ELABORATION CHECK
# Refuses latches, combinational loops and undriven or multiply driven nets.
# Without --portable the check covers only logic that reaches an output, so
# a loop in logic that nothing reads would pass. The clock gate wrapper holds
# a latch by design and stays a black box.
# $(call ELAB_CHECK,top,filelist)
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches --portable --blackbox $(CLOCK_GATE_MODULE) -f $(2)

# SYNTHESIS
# The script reads SYNTH_* from the environment and prints the lines that
# the report script reads.
SYNTH_RUN = gatesyn $(TOOLS_DIR)synth.tcl
SYNTH_REPORT = python3 $(TOOLS_DIR)synth_report.py
SYNTH_THREADS ?= $(shell nproc)

# VERSIONS
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# LAYOUT
# Place and route runs the stock OpenROAD-flow-scripts with this program in
# place of openroad.
PNR_EXE := $(shell command -v laypnr)

# EQUIVALENCE
# $(EQUIV_RUN) TOP FILELIST NETLIST STAGES_DIR WORK_DIR "CLOCKS" "LIBS" BUDGET_S
EQUIV_RUN = bash $(TOOLS_DIR)equiv.sh
