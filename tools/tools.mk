# TOOL COMMANDS
# The Makefile speaks of the simulator, synthesis and the elaboration check
# alone. Their commands live here, so a change of tool stays in this folder.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

TOOL_PROGRAMS := poppy gatesyn laypnr eqcheck
CI_TOOL_PROGRAMS := poppy gatesyn

# SIMULATOR
# Templates for the test runner. Fields in braces are filled per image or per
# test: filelist, top, image (the image folder), seed and plusargs. The build
# step checks the sources; every run reuses the compiled image in the cache.
SIM_DEFAULT := poppy
TEST_BUILD_poppy = poppy elab --timescale 1ns/1ps -f {filelist} --top {top}
TEST_RUN_poppy = poppy sim --timescale 1ns/1ps -f {filelist} --top {top} --cache {image}/cache --seed {seed} {plusargs}

# ELABORATION CHECK
# Refuses latches, combinational loops and undriven or multiply driven nets.
# The clock gate wrapper holds a latch by design and stays a black box.
# $(call ELAB_CHECK,top,filelist)
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches --blackbox $(CLOCK_GATE_MODULE) -f $(2)

# SYNTHESIS
# The script reads SYNTH_* from the environment and prints the lines that
# the report script reads.
SYNTH_RUN = gatesyn $(TOOLS_DIR)synth.tcl
SYNTH_REPORT = python3 $(TOOLS_DIR)synth_report.py
SYNTH_THREADS ?= $(shell nproc)

# VERSIONS
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version
