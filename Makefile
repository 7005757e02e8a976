include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD := build
TEST_LIST ?= dv/tests.txt
TESTS ?=
SIM ?= $(SIM_DEFAULT)
TOP ?= tmw_noc

CLOCK_GATE_MODULE := tmw_clk_gate
VLT_WAIVERS ?= $(wildcard rtl/lint_waivers.vlt)
SLANG_WAIVERS ?= $(wildcard rtl/lint_waivers.slang)

# SHIPPED BUILDS
# An rtl/*.f file whose first line is "// top: <module>" is a shipped build.
# Other lists are parts that shipped builds include.
RTL_LISTS ?= $(wildcard rtl/*.f)
SHIPPED := $(shell for list in $(RTL_LISTS); do \
  top=$$(sed -n '1s|^//[[:space:]]*top:[[:space:]]*\([A-Za-z_][A-Za-z0-9_]*\)[[:space:]]*$$|\1|p' $$list); \
  [ -n "$$top" ] && echo "$$list:$$top"; done)

# VERILATOR TEMPLATES
# Fields in braces are filled by the test runner.
VLT_BUILD = verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -j $(JOBS) \
  -f {filelist} --top-module {top} -Mdir {image}/obj -o sim
VLT_RUN = {image}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}
TEST_BUILD_verilator = $(VLT_BUILD)
TEST_RUN_verilator = $(VLT_RUN)

RUN_TESTS = $(PYTHON) dv/run_tests.py --list $(TEST_LIST) --jobs $(JOBS) \
  $(if $(TESTS),--only "$(TESTS)")

# SYNTHESIS
# ASAP7 RVT cells at the slow corner, then the register-file macros. The
# sequential library comes first because the first library sets the units.
include syn/macros.mk
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(addsuffix .lib,$(RAM_MACROS)))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC = syn/tmw_noc.sdc
SYNTH_FILELIST ?= rtl/$(TOP).f
SYNTH_DIR = $(BUILD)/synth/$(TOP)
SYNTH_PARAMS ?=

.PHONY: ci ci-test ci-mutants check-tools lint elab test sweep coverage synth model mutants formal formal-long tool-versions clean
.PHONY: pnr pnr-block gate gate-netlists gate-run

# CONTINUOUS INTEGRATION
# Lint and the elaboration check run first. Then the tests and the mutants on
# the simulator, the coverage run without the whole fabric (coverage-ci) and
# the proofs run side by side, each stage into its own log and exit status
# file under build/ci. A stage that fails or leaves no status fails the run.
# A whole-fabric simulation stays near 2 GB, so five tests run at once beside
# three proofs and three coverage jobs. The whole-fabric coverage run (make
# coverage) is not a CI stage, because its Verilator build alone takes about
# 40 minutes.
CI_DIR = $(BUILD)/ci
CI_STAGES = lint elab test mutants coverage formal
CI_JOBS_UP_TO = $(shell echo $$(( $(JOBS) < $(1) ? $(JOBS) : $(1) )))
CI_TEST_JOBS ?= $(call CI_JOBS_UP_TO,5)
CI_FORMAL_JOBS ?= $(call CI_JOBS_UP_TO,3)
CI_COVERAGE_JOBS ?= $(call CI_JOBS_UP_TO,3)

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@stage() { name=$$1; shift; begin=$$(date +%s); status=0; \
	  echo "ci $$name: started"; \
	  $(MAKE) --no-print-directory "$$@" > $(CI_DIR)/$$name.log 2>&1 || status=$$?; \
	  echo "$$status $$(( $$(date +%s) - begin ))" > $(CI_DIR)/$$name.rc; \
	  echo "ci $$name: exit $$status after $$(( $$(date +%s) - begin )) s"; }; \
	stage lint lint & stage elab elab & wait; \
	{ stage test ci-test; stage mutants ci-mutants; } & \
	stage coverage coverage-ci COVERAGE_CI_JOBS=$(CI_COVERAGE_JOBS) & \
	stage formal formal FORMAL_JOBS=$(CI_FORMAL_JOBS) & \
	wait
	@failed=0; \
	for name in $(CI_STAGES); do \
	  read status seconds < $(CI_DIR)/$$name.rc 2>/dev/null || { status=none; seconds=?; }; \
	  if [ "$$status" = 0 ]; then echo "ci $$name: PASS ($$seconds s)"; \
	  else echo "ci $$name: FAIL, exit $$status ($$seconds s), log $(CI_DIR)/$$name.log"; \
	    tail -25 $(CI_DIR)/$$name.log 2>/dev/null | sed "s/^/  $$name: /"; failed=1; fi; \
	done; \
	count=$$(grep -h -E '^[0-9]+ passed, [0-9]+ failed$$' $(CI_DIR)/test.log 2>/dev/null | tail -1 || true); \
	if [ -n "$$count" ]; then echo "$$count"; else echo "ci test: no test count in the log"; failed=1; fi; \
	exit $$failed

ci-test:
	@$(MAKE) --no-print-directory test JOBS=$(CI_TEST_JOBS)

# MUTANTS IN CI
# Rows whose catching tests pass and kill them, plus the waived rows. Rows that
# survive their tests are listed in the README's known issues.
CI_MUTANTS ?= m01 m02 m03 m04 m05 m06 m08 m09 m11 m12 m14 m15 m16 m17 m19 \
  m20 m21 m23 m24 m25 m26 m27 m28 m29 m32 m33 m34 m35 m36 m37 m38 m39 m40 \
  m41 m42

ci-mutants:
	@$(MAKE) --no-print-directory mutants MUTANT_IDS="$(CI_MUTANTS)"

# WHOLE-FABRIC TESTBENCH LINT
# slang checks both builds of the whole-fabric testbench, with the time scale
# of the simulator. The forces of the link faults on elements of the mesh's
# link arrays are waived in the testbench, at their lines.
TB_LINT_LISTS ?= dv/top/tb_top.f dv/top/tb_top_cap.f
TB_LINT_TOP = tb_top
TB_SLANG_OPTIONS = --timescale 1ns/1ps

# Every shipped build and testbench list is checked at once, each tool into
# its own log and exit code file. A missing exit code file is a failure.
lint:
	@mkdir -p $(BUILD)/lint
	@if [ -z "$(SHIPPED)" ]; then echo "lint: no shipped build in rtl/*.f"; exit 1; fi
	@rm -f $(BUILD)/lint/*.rc; \
	for build in $(SHIPPED); do \
	  list=$${build%%:*}; top=$${build##*:}; out=$(BUILD)/lint/$$top; \
	  { status=0; verilator --lint-only -Wall --top-module $$top $(VLT_WAIVERS) -f $$list \
	      > $$out.verilator.log 2>&1 || status=$$?; echo $$status > $$out.verilator.rc; } & \
	  { status=0; slang --top $$top -Werror $(if $(SLANG_WAIVERS),-f $(SLANG_WAIVERS)) -f $$list \
	      > $$out.slang.log 2>&1 || status=$$?; echo $$status > $$out.slang.rc; } & \
	done; \
	for list in $(TB_LINT_LISTS); do \
	  out=$(BUILD)/lint/$$(basename $$list .f); \
	  { status=0; slang --top $(TB_LINT_TOP) -Werror $(TB_SLANG_OPTIONS) -f $$list \
	      > $$out.slang.log 2>&1 || status=$$?; echo $$status > $$out.slang.rc; } & \
	done; \
	wait; \
	failed=0; \
	for build in $(SHIPPED); do \
	  top=$${build##*:}; \
	  for tool in verilator slang; do \
	    out=$(BUILD)/lint/$$top.$$tool; \
	    if [ "$$(cat $$out.rc 2>/dev/null)" = 0 ]; then echo "lint $$tool $$top: clean"; \
	    else echo "lint $$tool $$top: FAILED ($$out.log)"; sed -n '1,40p' $$out.log || true; failed=1; fi; \
	  done; \
	done; \
	for list in $(TB_LINT_LISTS); do \
	  out=$(BUILD)/lint/$$(basename $$list .f).slang; \
	  if [ "$$(cat $$out.rc 2>/dev/null)" = 0 ]; then echo "lint slang $$list: clean"; \
	  else echo "lint slang $$list: FAILED ($$out.log)"; sed -n '1,40p' $$out.log || true; failed=1; fi; \
	done; \
	exit $$failed

elab:
	@mkdir -p $(BUILD)/elab
	@if [ -z "$(SHIPPED)" ]; then echo "elab: no shipped build in rtl/*.f"; exit 1; fi
	@rm -f $(BUILD)/elab/*.rc; \
	for build in $(SHIPPED); do \
	  list=$${build%%:*}; top=$${build##*:}; out=$(BUILD)/elab/$$top; \
	  { status=0; $(call ELAB_CHECK,$$top,$$list) > $$out.log 2>&1 || status=$$?; \
	    echo $$status > $$out.rc; } & \
	done; \
	wait; \
	failed=0; \
	for build in $(SHIPPED); do \
	  top=$${build##*:}; out=$(BUILD)/elab/$$top; \
	  if [ "$$(cat $$out.rc 2>/dev/null)" = 0 ]; then echo "elab $$top: clean"; \
	  else echo "elab $$top: FAILED ($$out.log)"; grep -E '^(ERROR|Warning)' $$out.log | head -40 || true; failed=1; fi; \
	done; \
	exit $$failed

test:
	@$(RUN_TESTS) --out $(BUILD)/test/$(SIM) --results $(BUILD)/test/$(SIM)/results.json \
	  --build '$(TEST_BUILD_$(SIM))' --run '$(TEST_RUN_$(SIM))'

# FAULT SWEEP
# The lines of dv/tests_sweep.txt, outside CI: the fault sweep under traffic and the long random
# seeds. Two lines run at once unless JOBS is given, because every line is a simulation of the
# whole fabric. The summary reads the logs of the lines selected, adds up their map lines, split
# into single maps (entries below 40) and two-fault maps, and gives the wall time. A map that a
# selected line should have run but that has no report line, or a report line that does not
# parse, fails the target.
SWEEP_LIST ?= dv/tests_sweep.txt
SWEEP_JOBS = $(if $(filter command line,$(origin JOBS)),$(JOBS),2)
SWEEP_OUT = $(BUILD)/sweep/$(SIM)
SWEEP_ENTRIES = 240
SWEEP_SINGLES = 40
SWEEP_NAMES = $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(SWEEP_LIST))
SWEEP_SELECTED = $(if $(TESTS),$(filter $(subst $(comma), ,$(TESTS)),$(SWEEP_NAMES)),$(SWEEP_NAMES))
comma := ,

# Entries each selected fault_sweep line must report, from its +first and +maps
SWEEP_WANTED = \
  index(names, " " $$1 " ") && / \+test=fault_sweep( |$$)/ { first = 0; count = $(SWEEP_ENTRIES); \
    for (i = 4; i <= NF; i++) { if ($$i ~ /^\+first=/) first = substr($$i, 8) + 0; \
      if ($$i ~ /^\+maps=/) count = substr($$i, 7) + 0 } \
    for (n = first; n < first + count && n < $(SWEEP_ENTRIES); n++) print n }

SWEEP_KEYS = transactions completed okay exokay slverr decerr corrupted duplicated unmatched extra \
  missing outside_model live delivered model
SWEEP_SUMMARY = \
  BEGIN { keys = split("$(SWEEP_KEYS)", key, " ") } \
  FILENAME == ARGV[1] { if (!($$1 in wanted)) count++; wanted[$$1] = 1; next } \
  /^sweep map [0-9]+ / { \
    if ($$4 != "passed:" && $$4 != "FAILED:" || NF != 4 + 2 * keys) { unparsed++; print "sweep: unparsed: " $$0; next } \
    for (k = 1; k <= keys; k++) if ($$(3 + 2 * k) != key[k] || $$(4 + 2 * k) !~ /^[0-9]+$$/) { \
      unparsed++; print "sweep: unparsed: " $$0; next } \
    n = $$3 + 0; kind = (n < $(SWEEP_SINGLES)) ? "single" : "double"; \
    if (n in reported) { unparsed++; print "sweep: map " n " reported twice"; next } \
    reported[n] = 1; maps[kind]++; \
    if ($$4 == "FAILED:") { failed++; bad = bad " " n } \
    for (k = 1; k <= keys; k++) { sum[key[k]] += $$(4 + 2 * k); part[kind, key[k]] += $$(4 + 2 * k) } } \
  END { for (n = 0; n < $(SWEEP_ENTRIES); n++) if ((n in wanted) && !(n in reported)) { absent++; list = list " " n } \
    printf "sweep: %d maps wanted, %d reported (%d single, %d two-fault), %d failed%s\n", \
      count, maps["single"] + maps["double"], maps["single"], maps["double"], failed, \
      failed ? " (maps" bad ")" : ""; \
    printf "sweep: %d transactions, %d completed (OKAY %d, EXOKAY %d, SLVERR %d, DECERR %d)\n", \
      sum["transactions"], sum["completed"], sum["okay"], sum["exokay"], sum["slverr"], sum["decerr"]; \
    printf "sweep: corrupted %d, duplicated %d, unmatched %d, extra responses %d, missing %d, outside the model %d\n", \
      sum["corrupted"], sum["duplicated"], sum["unmatched"], sum["extra"], sum["missing"], sum["outside_model"]; \
    split("single double", kinds, " "); split("single,two-fault", labels, ","); \
    for (j = 1; j <= 2; j++) { live = part[kinds[j], "live"]; \
      printf "sweep: %s maps: %d live pairs, %d delivered (%.4f), model %d (%.4f)\n", labels[j], live, \
        part[kinds[j], "delivered"], live ? part[kinds[j], "delivered"] / live : 0, \
        part[kinds[j], "model"], live ? part[kinds[j], "model"] / live : 0 } \
    printf "sweep: %d live pairs, %d delivered (%.4f), model %d (%.4f)\n", sum["live"], sum["delivered"], \
      sum["live"] ? sum["delivered"] / sum["live"] : 0, sum["model"], sum["live"] ? sum["model"] / sum["live"] : 0; \
    if (absent) printf "sweep: FAILED, %d maps without a report line:%s\n", absent, list; \
    if (unparsed) printf "sweep: FAILED, %d map lines not parsed\n", unparsed; \
    exit (absent || unparsed) ? 1 : 0 }

# Logs of the selected lines are removed first, so a line that does not run leaves no old log
sweep:
	@start=$$(date +%s); status=0; \
	for name in $(SWEEP_SELECTED); do rm -f $(SWEEP_OUT)/*/$$name.log; done; \
	$(PYTHON) dv/run_tests.py --list $(SWEEP_LIST) --jobs $(SWEEP_JOBS) $(if $(TESTS),--only "$(TESTS)") \
	  --out $(SWEEP_OUT) --results $(SWEEP_OUT)/results.json \
	  --build '$(TEST_BUILD_$(SIM))' --run '$(TEST_RUN_$(SIM))' || status=$$?; \
	mkdir -p $(SWEEP_OUT); \
	awk -v names=" $(SWEEP_SELECTED) " '$(SWEEP_WANTED)' $(SWEEP_LIST) > $(SWEEP_OUT)/wanted.txt; \
	logs=$$(for name in $(SWEEP_SELECTED); do ls $(SWEEP_OUT)/*/$$name.log 2>/dev/null || true; done); \
	awk '$(SWEEP_SUMMARY)' $(SWEEP_OUT)/wanted.txt $$logs || status=1; \
	echo "sweep: $$(( $$(date +%s) - start )) s wall time, $(SWEEP_JOBS) jobs"; \
	exit $$status

# COVERAGE
# Line, branch and cover point coverage on Verilator. Every image is built with
# the exclusions of COVERAGE_EXCLUSIONS ahead of its file list. The limit holds
# for every file of rtl/, with its points merged over all instances and tests.
# The 4x4 mesh of routers (dv/mesh) is left out: its build takes 15 to 27
# minutes, and every router of it also runs in the whole-fabric tests. The
# early flag test of 64 input units (dv/route/tb_route_early) is left out as
# well: it took about an hour to build and run on a loaded machine. The input
# unit is measured through the router and whole-fabric tests.
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_LIMIT ?= 90
COVERAGE_EXCLUSIONS = dv/cover/exclusions.vlt
COVERAGE_PLAN = dv/cover/tb_cover_*.sv
COVERAGE_SOURCES ?= 'rtl/*.sv'
COVERAGE_EXPECTED = dv/cover/expected_misses.txt
COVERAGE_SCOPE = coverage
COVERAGE_SKIP ?= dv/mesh/tb_mesh.f dv/route/tb_route_early.f
COVERAGE_TESTS ?= $(shell awk '!/^[[:space:]]*(\#|$$)/ && !index(" $(COVERAGE_SKIP) ", " " $$2 " ") \
  && ($$2 != "dv/top/tb_top.f" || index(" $(COVERAGE_TOP_TESTS) ", " " $$1 " ")) { print $$1 }' $(TEST_LIST))

# The whole fabric runs at about six fabric cycles per CPU second on Verilator
# with coverage, so only these top-level tests run, one or more for each row of
# the test plan. top_reset_fabric and top_reset_ep_s2 reach the reset points
# of top_reset_first as well, which keeps them in the data when that test
# fails.
COVERAGE_TOP_TESTS ?= top_smoke top_excl top_kill_router top_reset_first top_restore \
  top_fault_link_mid top_lifetime top_crit_corrupt top_fault_double_00 top_fault_single_00 \
  top_resp_skip top_copy_window top_copy_behind top_row_faults top_reset_fabric top_reset_ep_s2

# Verilator builds the whole fabric into about 490 MB of C++, because it
# writes the code of every instance apart. The model is therefore verilated
# apart from the compile, so that the 3.6 GB of the verilator process are
# free while g++ runs, and the C++ goes into COVERAGE_GROUPS units of about
# 15 MB, because one unit per job took g++ past 2 GB. Modules are not inlined, which cut the C++ from 990 MB, and
# every instance keeps its own counters. The model is compiled at -O0, where
# a unit takes a minute or two instead of six to eight at -O1.
COVERAGE_GROUPS ?= 24
COVERAGE_BUILD_LIMIT ?= 3600
COVERAGE_CFLAGS = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_VERILATE = $(subst --binary,--cc --exe --main,$(subst -f {filelist},$(COVERAGE_EXCLUSIONS) \
  -f {filelist},$(subst -j $(JOBS),-j $(1),$(VLT_BUILD)))) --coverage-line --coverage-user \
  --coverage-per-instance -fno-inline --output-groups $(COVERAGE_GROUPS)
COVERAGE_BUILD_WITH = start=$$(date +%s); $(call COVERAGE_VERILATE,$(1)) \
  && echo "coverage build: verilated in $$(( $$(date +%s) - start )) s" \
  && make -C {image}/obj -f V{top}.mk -j $(1) $(COVERAGE_CFLAGS) sim \
  && echo "coverage build: built in $$(( $$(date +%s) - start )) s"
COVERAGE_BUILD = $(call COVERAGE_BUILD_WITH,$(COVERAGE_CC_JOBS))
COVERAGE_HEAVY_BUILD = $(call COVERAGE_BUILD_WITH,$(COVERAGE_HEAVY_CC_JOBS))
COVERAGE_RUN = $(VLT_RUN) +verilator+coverage+file+{image}/{name}.dat

# IMAGES AND JOBS
# The whole-fabric images (COVERAGE_HEAVY) are built COVERAGE_HEAVY_BUILD_JOBS
# at a time with COVERAGE_HEAVY_CC_JOBS compile jobs each. Beside them,
# COVERAGE_BUILD_JOBS other images build with COVERAGE_CC_JOBS jobs each, and
# up to JOBS tests run as soon as their image is ready. Verilating the whole
# fabric takes about 3.6 GB and each of its compile jobs about 1.2 GB, and a
# whole-fabric test about 0.25 GB, so the defaults stay near 10 GB in all. On
# the shared machine at a load of about 20 the verilation alone took 2,713 s,
# so a whole-fabric build may take COVERAGE_HEAVY_BUILD_LIMIT seconds. A
# whole-fabric test runs for many minutes on the coverage model, so the time
# limit of a test is raised to COVERAGE_RUN_LIMIT seconds.
COVERAGE_HEAVY ?= dv/top/tb_top.f dv/top/tb_top_cap.f
COVERAGE_HEAVY_BUILD_JOBS ?= 2
COVERAGE_HEAVY_CC_JOBS ?= 2
COVERAGE_HEAVY_BUILD_LIMIT ?= 7200
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_CC_JOBS ?= 1
COVERAGE_RUN_LIMIT ?= 3600

# MERGE AND CHECK
# The data of every test is merged, and check.py measures each file of rtl/ with
# its points merged over the instances and the tests, beside the figures per
# instance. coverage-check repeats this step on the data of an earlier run.
COVERAGE_CHECK = shopt -s nullglob; data=($(COVERAGE_DIR)/*/*.dat); \
  if [ $${\#data[@]} -eq 0 ]; then echo "coverage: no coverage data written"; exit 1; fi; \
  verilator_coverage --write $(COVERAGE_DIR)/all.dat "$${data[@]}"; \
  grep -aP '^\#|\x01f\x02rtl/' $(COVERAGE_DIR)/all.dat > $(COVERAGE_DIR)/rtl.dat; \
  verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/rtl.dat \
    > $(COVERAGE_DIR)/summary.txt; \
  $(PYTHON) dv/cover/check.py --data $(COVERAGE_DIR)/all.dat --plan $(COVERAGE_PLAN) \
    --limit $(COVERAGE_LIMIT) --expected $(COVERAGE_EXPECTED) --scope $(COVERAGE_SCOPE) \
    --sources $(COVERAGE_SOURCES) --exclusions $(COVERAGE_EXCLUSIONS) --units $(COVERAGE_DIR)/units.txt \
    --uncovered $(COVERAGE_DIR)/uncovered.txt --tests "$${data[@]}" \
    | tee $(COVERAGE_DIR)/check.txt || status=1

coverage:
	@rm -rf $(COVERAGE_DIR)
	@test -n "$(strip $(or $(TESTS),$(COVERAGE_TESTS)))" || { echo "coverage: no test selected"; exit 1; }
	@test -f $(COVERAGE_EXCLUSIONS) || { echo "coverage: $(COVERAGE_EXCLUSIONS) missing"; exit 1; }
	@test -f $(COVERAGE_EXPECTED) || { echo "coverage: $(COVERAGE_EXPECTED) missing"; exit 1; }
	@start=$$(date +%s); status=0; \
	$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --jobs $(JOBS) \
	  --only "$(strip $(or $(TESTS),$(COVERAGE_TESTS)))" \
	  --out $(COVERAGE_DIR) --results $(COVERAGE_DIR)/results.json --build-timeout $(COVERAGE_BUILD_LIMIT) \
	  --build-jobs $(COVERAGE_BUILD_JOBS) --timeout $(COVERAGE_RUN_LIMIT) \
	  --heavy "$(COVERAGE_HEAVY)" --heavy-jobs $(COVERAGE_HEAVY_BUILD_JOBS) \
	  --heavy-build '$(COVERAGE_HEAVY_BUILD)' --heavy-build-timeout $(COVERAGE_HEAVY_BUILD_LIMIT) \
	  --expected $(COVERAGE_EXPECTED) --scope $(COVERAGE_SCOPE) \
	  --build '$(COVERAGE_BUILD)' --run '$(COVERAGE_RUN)' || status=$$?; \
	$(COVERAGE_CHECK); \
	echo "coverage: figures of each file in $(COVERAGE_DIR)/units.txt"; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time"; \
	exit $$status

.PHONY: coverage-check
coverage-check:
	@status=0; $(COVERAGE_CHECK); exit $$status

# CI STAGE
# The unit, router and formal testbenches without the whole fabric, whose
# build alone takes longer than the CI budget. All cover points of the test
# plan sit in the whole fabric, so this run lists them as expected misses.
COVERAGE_CI_TESTS ?= $(shell awk '!/^[[:space:]]*(\#|$$)/ \
  && !index(" $(COVERAGE_SKIP) ", " " $$2 " ") && $$2 !~ /^dv\/top\// { print $$1 }' $(TEST_LIST))
COVERAGE_CI_BUILD_JOBS ?= 3
COVERAGE_CI_JOBS ?= 3

.PHONY: coverage-ci
coverage-ci:
	@$(MAKE) --no-print-directory coverage COVERAGE_DIR=$(BUILD)/coverage-ci COVERAGE_SCOPE=coverage-ci \
	  COVERAGE_TESTS="$(strip $(COVERAGE_CI_TESTS))" COVERAGE_BUILD_JOBS=$(COVERAGE_CI_BUILD_JOBS) \
	  COVERAGE_CC_JOBS=1 JOBS=$(COVERAGE_CI_JOBS)

synth:
	@test -f $(SYNTH_FILELIST) || { echo "synth: $(SYNTH_FILELIST) missing"; exit 1; }
	@test -d $(ASAP7_LIB_DIR) || { echo "synth: ASAP7 libraries not found under FLOW_HOME"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "synth $(TOP): log in $(SYNTH_DIR)/synth.log"
	@SYNTH_TOP=$(TOP) SYNTH_FILELIST=$(SYNTH_FILELIST) SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_OUT=$(SYNTH_DIR) SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_CLOCK_GATE=$(CLOCK_GATE_MODULE) SYNTH_RESETS="rst_ni ep_rst_ni" SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	SYNTH_THREADS=$(SYNTH_THREADS) TMPDIR=/tmp \
	$(SYNTH_RUN) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_REPORT) $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/timing.rpt

# LAYOUT
# Each block of PNR_TOPS is synthesized from rtl/<module>.f with the
# parameters of PNR_PARAMS_<block>, laid out by OpenROAD-flow-scripts from
# syn/config.mk and the one SDC, and its routed netlist is proved equal to the
# RTL, with the register-file macros compared at their pins. A block is its
# own module unless PNR_MODULE_<block> names another. A block passes with
# every net routed, no routing DRC violation, no negative setup or hold slack
# at either corner and a passing equivalence check.
PNR_TOPS ?= tmw_router tmw_mesh_2x2 tmw_tile
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/config.mk
PNR_EQUIV_BUDGET ?= 3600
PNR_MODULE_tmw_mesh_2x2 = tmw_mesh
PNR_PARAMS_tmw_mesh_2x2 = MeshCols=2 MeshRows=2
PNR_CLOCKS_tmw_tile = clk_i ep_clk_i
PNR_MODULE = $(or $(PNR_MODULE_$(PNR_TOP)),$(PNR_TOP))
PNR_BASE = $(PNR_DIR)/$(PNR_TOP)/results/asap7/$(PNR_MODULE)/base

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME not set"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: place and route program not found"; exit 1; }
	@failed=0; \
	for top in $(PNR_TOPS); do \
	  $(MAKE) --no-print-directory pnr-block PNR_TOP=$$top || failed=1; \
	done; \
	exit $$failed

pnr-block:
	@rm -rf $(PNR_DIR)/$(PNR_TOP)
	@mkdir -p $(PNR_DIR)/$(PNR_TOP)
	@start=$$(date +%s); \
	SYNTH_STAGES=$(abspath $(PNR_DIR)/$(PNR_TOP)/synth/stages) \
	  $(MAKE) --no-print-directory synth TOP=$(PNR_MODULE) SYNTH_DIR=$(PNR_DIR)/$(PNR_TOP)/synth \
	  SYNTH_PARAMS="$(PNR_PARAMS_$(PNR_TOP))"; \
	echo "runtime_synthesis_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$(PNR_TOP)/runtime.txt
	@echo "pnr $(PNR_TOP): layout log in $(PNR_DIR)/$(PNR_TOP)/flow.log"
	@start=$$(date +%s); status=0; \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  DESIGN_NAME=$(PNR_MODULE) WORK_HOME=$(abspath $(PNR_DIR)/$(PNR_TOP)) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(PNR_TOP)/synth/$(PNR_MODULE).v) \
	  OPENROAD_EXE=$(PNR_EXE) > $(PNR_DIR)/$(PNR_TOP)/flow.log 2>&1 || status=$$?; \
	echo "runtime_layout_s $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/$(PNR_TOP)/runtime.txt; \
	if [ $$status -ne 0 ]; then tail -30 $(PNR_DIR)/$(PNR_TOP)/flow.log; exit 1; fi
	@start=$$(date +%s); status=0; \
	$(EQUIV_RUN) $(PNR_MODULE) rtl/$(PNR_MODULE).f $(PNR_BASE)/6_final.v \
	  $(PNR_DIR)/$(PNR_TOP)/synth/stages $(PNR_DIR)/$(PNR_TOP)/equiv \
	  "$(or $(PNR_CLOCKS_$(PNR_TOP)),clk_i)" "$(SYNTH_LIBS)" $(PNR_EQUIV_BUDGET) \
	  "$(PNR_PARAMS_$(PNR_TOP))" "$(RAM_MACROS)" \
	  > $(PNR_DIR)/$(PNR_TOP)/equiv.log 2>&1 || status=$$?; \
	echo "runtime_equivalence_s $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/$(PNR_TOP)/runtime.txt; \
	echo "equivalence_exit $$status" >> $(PNR_DIR)/$(PNR_TOP)/runtime.txt
	@report=$(PNR_DIR)/$(PNR_TOP)/reports/asap7/$(PNR_MODULE)/base/6_signoff.rpt; \
	test -f $$report || { echo "pnr $(PNR_TOP): no sign-off report"; exit 1; }; \
	grep '^SIGNOFF ' $$report | cut -d' ' -f2- | cat - $(PNR_DIR)/$(PNR_TOP)/runtime.txt \
	  | tee $(PNR_DIR)/$(PNR_TOP)/summary.txt | sed 's/^/pnr $(PNR_TOP): /'; \
	awk '{ seen[$$1] = 1 } \
	  $$1 ~ /^(unrouted_nets|route_drc_violations|final_drc_violations|equivalence_exit)$$/ \
	    && $$2 != 0 { bad = 1 } \
	  $$1 == "design_is_routed" && $$2 != 1 { bad = 1 } \
	  $$1 ~ /_slack_/ && $$2 < 0 { bad = 1 } \
	  END { \
	    split("unrouted_nets design_is_routed route_drc_violations final_drc_violations " \
	      "setup_slack_WC hold_slack_WC setup_slack_BC hold_slack_BC equivalence_exit", need); \
	    for (i in need) if (!(need[i] in seen)) bad = 1; \
	    exit bad }' $(PNR_DIR)/$(PNR_TOP)/summary.txt \
	  && echo "pnr $(PNR_TOP): PASS" || { echo "pnr $(PNR_TOP): FAIL"; exit 1; }

# GATE-LEVEL SIMULATION
# Each block of GATE_BLOCKS is synthesized as in make synth, with the module
# and parameters given for it, and its netlist module is renamed
# <block>_netlist. The stand-ins in dv/gate put the netlists in place of the
# RTL, and the runs of dv/gate/tests.txt go as in make test, with every
# register starting unknown. The router is built once a tile, for the
# top-level run. The tile is built for tile 0 only, and its stand-in keeps the
# RTL of the other tiles under the name <module>_rtl, a copy that gate-run
# makes of each module of GATE_RTL_COPIES.
GATE_ROUTER_TILES ?= 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
GATE_BLOCKS ?= tmw_mesh tmw_tile_tile0 $(addprefix tmw_router_tile,$(GATE_ROUTER_TILES))
$(foreach tile,$(GATE_ROUTER_TILES),$(eval GATE_MODULE_tmw_router_tile$(tile) := tmw_router))
$(foreach tile,$(GATE_ROUTER_TILES),$(eval GATE_PARAMS_tmw_router_tile$(tile) := Tile=$(tile)))
GATE_MODULE_tmw_tile_tile0 := tmw_tile
GATE_PARAMS_tmw_tile_tile0 := Tile=0
GATE_RTL_COPIES ?= tmw_tile
GATE_DIR = $(BUILD)/gate
GATE_TEST_LIST = dv/gate/tests.txt
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_NETLIST = $(abspath $(GATE_DIR)/$(1)/$(1)_netlist.v)
GATE_RTL_COPY = $(abspath $(GATE_DIR)/rtl/$(1)_rtl.sv)
GATE_LIBRARY = $(foreach block,$(GATE_BLOCKS),$(call GATE_NETLIST,$(block))) \
  $(foreach module,$(GATE_RTL_COPIES),$(call GATE_RTL_COPY,$(module))) $(GATE_CELLS)
GATE_MODULE = $(or $(GATE_MODULE_$(1)),$(1))
GATE_SYNTH = $(MAKE) --no-print-directory synth TOP=$(call GATE_MODULE,$(1)) \
  SYNTH_DIR=$(GATE_DIR)/$(1)/synth SYNTH_PARAMS="$(GATE_PARAMS_$(1))" \
  && sed "s/^module $(call GATE_MODULE,$(1))(/module $(1)_netlist(/" \
    $(GATE_DIR)/$(1)/synth/$(call GATE_MODULE,$(1)).v > $(call GATE_NETLIST,$(1)) \
  && grep -q "^module $(1)_netlist(" $(call GATE_NETLIST,$(1))
GATE_NETLIST_TARGETS = $(addprefix gate-netlist-,$(GATE_BLOCKS))
.PHONY: $(GATE_NETLIST_TARGETS)

# The two halves can run apart, so that only the simulations wait for memory.
# Under make -j N the netlists are built N at a time, each with SYNTH_THREADS
# threads, and the list starts with the mesh and the tile, which take longest.
gate:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory gate-netlists; \
	echo "gate: netlists in $$(( $$(date +%s) - start )) s wall time"
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory gate-run || status=$$?; \
	echo "gate: runs in $$(( $$(date +%s) - start )) s wall time"; \
	exit $$status

gate-netlists: $(GATE_NETLIST_TARGETS)

# The old netlist goes first, so that a failed synthesis leaves none behind.
# The synthesis output of a block goes to its own log, and one line gives
# the worst slack of each clock from its timing report.
$(GATE_NETLIST_TARGETS): gate-netlist-%:
	@rm -f $(call GATE_NETLIST,$*)
	@mkdir -p $(GATE_DIR)/$*
	@start=$$(date +%s); \
	{ $(call GATE_SYNTH,$*); } > $(GATE_DIR)/$*/netlist.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/$*/netlist.log; echo "gate: no netlist of $*"; exit 1; }; \
	slack=$$(awk 'NR > 1 && NF == 0 { exit } NR > 1 { $$1 = $$1; printf "%s%s", sep, $$0; sep = ", " }' \
	  $(GATE_DIR)/$*/synth/timing.rpt); \
	echo "gate $*: netlist in $$(( $$(date +%s) - start )) s, worst slack (ps) $$slack"

# Every image holds the whole library, up to 3 GB, and the next run builds
# it again, so only the logs are kept once the tests are done.
gate-run:
	@test -n "$(GATE_CELLS)" || { echo "gate: cell models not found under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)/rtl
	@$(foreach module,$(GATE_RTL_COPIES),sed "s/^module $(module)\b/module $(module)_rtl/" \
	  rtl/$(module).sv > $(call GATE_RTL_COPY,$(module)) \
	  && grep -q "^module $(module)_rtl\b" $(call GATE_RTL_COPY,$(module)) \
	  || { echo "gate: no RTL copy of $(module)"; exit 1; };)
	@for netlist in $(filter-out $(GATE_CELLS),$(GATE_LIBRARY)); do \
	  test -f $$netlist || { echo "gate: $$netlist missing, run make gate-netlists"; exit 1; }; \
	done
	@status=0; \
	$(PYTHON) dv/run_tests.py --list $(GATE_TEST_LIST) --jobs $(JOBS) $(if $(TESTS),--only "$(TESTS)") \
	  --out $(GATE_DIR)/test --results $(GATE_DIR)/test/results.json \
	  --build '$(GATE_BUILD)' --run '$(GATE_RUN)' || status=$$?; \
	find $(GATE_DIR)/test -mindepth 2 -maxdepth 2 ! -name '*.log' -exec rm -rf {} +; \
	exit $$status

model:
	@test -f dv/model/Makefile || { echo "model: dv/model/Makefile missing"; exit 1; }
	$(MAKE) -C dv/model

mutants:
	$(PYTHON) scripts/mutants/run.py --jobs $(JOBS) $(if $(MUTANT_IDS),--ids "$(MUTANT_IDS)") \
	  --sim-build '$(TEST_BUILD_$(SIM))' --sim-run '$(TEST_RUN_$(SIM))'

# FORMAL
# Each dv/formal/<unit>/<proof>.sby is one proof. Up to FORMAL_JOBS run at once
# from the repository root, each into build/formal/<proof>/ with its log
# beside it. A proof passes only when it ends in PASS within FORMAL_TIMEOUT
# seconds. The limit is there to stop a proof that hangs: the asynchronous
# FIFO proofs need about six minutes of CPU time, but took 27 to 30 minutes
# beside the other CI stages on the loaded 8-core machine. A proof whose first line is "# xfail: <tag>" is a known failure: it
# must end in FAIL, and passing or not finishing fails the target. A proof
# whose first line is "# long: <reason>" runs in formal-long only, to keep
# the CI run short.
FORMAL_ALL := $(wildcard dv/formal/*/*.sby)
FORMAL_LONG := $(shell for sby in $(FORMAL_ALL); do \
  head -n 1 $$sby | grep -q '^\# long:' && echo $$sby; done)
FORMAL_PROOFS ?= $(filter-out $(FORMAL_LONG),$(FORMAL_ALL))
FORMAL_TIMEOUT ?= 3600
FORMAL_JOBS ?= 3

formal-long:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(FORMAL_LONG)"

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proof in dv/formal"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@for sby in $(FORMAL_PROOFS); do \
	  name=$$(basename $$sby .sby); \
	  rm -rf $(BUILD)/formal/$$name $(BUILD)/formal/$$name.seconds; \
	  while [ $$(jobs -rp | wc -l) -ge $(FORMAL_JOBS) ]; do wait -n || true; done; \
	  { start=$$(date +%s); \
	    timeout --kill-after=30 $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$$name $$sby \
	      > $(BUILD)/formal/$$name.log 2>&1 || true; \
	    echo $$(( $$(date +%s) - start )) > $(BUILD)/formal/$$name.seconds; } & \
	done; \
	wait
	@failed=0; \
	for sby in $(FORMAL_PROOFS); do \
	  name=$$(basename $$sby .sby); \
	  status=$$(awk '{ print $$1; exit }' $(BUILD)/formal/$$name/status 2>/dev/null || true); \
	  status=$${status:-ERROR}; \
	  time="$$(cat $(BUILD)/formal/$$name.seconds 2>/dev/null || echo ?) s"; \
	  tag=$$(sed -n '1s/^# xfail: *//p' $$sby); \
	  if [ -n "$$tag" ] && [ "$$status" = FAIL ]; then \
	    echo "formal $$name: XFAIL $$tag ($$time)"; \
	  elif [ -n "$$tag" ]; then \
	    echo "formal $$name: $$status, marked xfail $$tag ($$time)"; failed=1; \
	  elif [ "$$status" = PASS ]; then \
	    echo "formal $$name: PASS ($$time)"; \
	  else \
	    echo "formal $$name: $$status ($$time, log in $(BUILD)/formal/$$name.log)"; failed=1; \
	  fi; \
	done; \
	exit $$failed

check-tools:
	@missing=0; \
	for program in $(CI_TOOL_PROGRAMS) verilator verilator_coverage slang; do \
	  command -v $$program > /dev/null || { echo "missing on PATH: $$program"; missing=1; }; \
	done; \
	exit $$missing

tool-versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; verilator_coverage --version

clean:
	rm -rf $(BUILD)
