# Iola-SDM build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

RTL_LIST := rtl/iol.f
BUILD := build

# Linted builds: the shipped default and builds across the tested ranges,
# each with its own top, parameter overrides (NAME=VALUE) and extra files.
# -G cannot set the struct parameter of iol_top, so the other builds go
# through the testbench wrapper.
BUILDS := default l1-q6-t16-w4 l3-q10-t64-w5 l2-q8-t128-w6 l4-q6-t32-w7 l1-q12-t256-w8
default.top := iol_top
default.params :=
l1-q6-t16-w4.top := iol_top_build
l1-q6-t16-w4.params := Lanes=1 MaxQamLog2=6 TableDepth=16 LlrWidth=4
l1-q6-t16-w4.files := dv/tb/iol_top_build.sv
l3-q10-t64-w5.top := iol_top_build
l3-q10-t64-w5.params := Lanes=3 MaxQamLog2=10 TableDepth=64 LlrWidth=5
l3-q10-t64-w5.files := dv/tb/iol_top_build.sv
l2-q8-t128-w6.top := iol_top_build
l2-q8-t128-w6.params := Lanes=2 MaxQamLog2=8 TableDepth=128 LlrWidth=6
l2-q8-t128-w6.files := dv/tb/iol_top_build.sv
l4-q6-t32-w7.top := iol_top_build
l4-q6-t32-w7.params := Lanes=4 MaxQamLog2=6 TableDepth=32 LlrWidth=7
l4-q6-t32-w7.files := dv/tb/iol_top_build.sv
l1-q12-t256-w8.top := iol_top_build
l1-q12-t256-w8.params := Lanes=1 MaxQamLog2=12 TableDepth=256 LlrWidth=8
l1-q12-t256-w8.files := dv/tb/iol_top_build.sv

# Units whose mutant rows run in CI
CI_MUTANT_UNITS := ingress sched axis point fold post regs

# Parallel work follows the machine. A simulation worker needs well under
# 1 GB and a mutant row about 1 GB while it compiles, so 2 GB per worker and
# 4 GB per row leave room for the builds that run beside them. Verilator
# splits its C++ into as many files as it has build jobs, so the default
# build compiles no faster than its largest file unless the jobs grow with
# the cores.
CORES := $(shell nproc)
MEMORY_GB := $(shell awk '/^MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo)
TEST_JOBS ?= $(shell echo $$(( $(CORES) < $(MEMORY_GB) / 2 ? $(CORES) : $(MEMORY_GB) / 2 )))
MUTANT_JOBS ?= $(shell echo $$(( $(CORES) < $(MEMORY_GB) / 4 ? $(CORES) : $(MEMORY_GB) / 4 )))
BUILD_JOBS ?= $(shell echo $$(( $(CORES) / 2 > 2 ? $(CORES) / 2 : 2 )))

PYTHON := python3
PY_PACKAGES := cocotb==2.1.0 cocotbext-axi==0.1.28 cocotbext-apb==1.1.0 pytest==9.2.0 pytest-xdist==3.8.0 \
  numpy==2.4.6

# Slang adds its extra and conversion warnings to the defaults. Its other
# pedantic groups (mixed-width arithmetic, useless casts) are left out because
# Verilator's WIDTH check already governs widths and casts.
SLANG_WARNINGS := -Wextra -Wconversion

# Extra flags for local runs only
LINT_EXTRA ?=
SLANG_EXTRA ?=

# Synthesis with the OpenROAD flow scripts
FLOW_HOME ?=
# SYN_TOP names a unit to synthesize alone with its default configuration.
SYN_TOP ?= iol_top
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_WORK := $(CURDIR)/$(BUILD)/syn/$(SYN_TOP)
SYN_RESULTS := $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_LOGS := $(SYN_WORK)/logs/asap7/$(SYN_TOP)/base
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) \
  DESIGN_NAME=$(SYN_TOP) DESIGN_NICKNAME=$(SYN_TOP)

# Keep every module above about 10,000 gate equivalents (the units) as a
# module of its own, so that ABC maps one unit at a time. Flat area mapping
# of the default build grew ABC to 13.9 GB beside the 9 GB that Yosys holds.
SYN_HIERARCHY := SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=10000

# Mutants of the given units, or of every unit in the table
UNITS ?=

# Channels of the error study (awgn, fading), all of them if empty
STUDY_CHANNELS ?=

# pytest -k expression that picks a subset of the targets, such as fading
TARGETS_FILTER ?=

.PHONY: help setup ci lint elab test coverage test-coverage synth pnr mutants mutants-ci format-check clean targets \
  builds error-study

help:
	@echo "Targets:"
	@echo "  setup         install the pinned Python packages"
	@echo "  ci            lint, elab, test with coverage, formal and the enabled mutant shares"
	@echo "  lint          Verilator -Wall and slang on every build in the list ($(BUILDS))"
	@echo "  elab          Yosys elaboration checks of iol_top"
	@echo "  test          cocotb tests under dv/"
	@echo "  coverage      line, branch and cover-point coverage of the RTL"
	@echo "  test-coverage test and coverage from one run on coverage builds"
	@echo "  targets       accuracy and GMI targets on the RTL, full set (TARGETS_FILTER picks cases)"
	@echo "  builds        top-level regression on every build of the range set"
	@echo "  error-study   accuracy and GMI study on the bit-exact model (STUDY_CHANNELS=awgn fading)"
	@echo "  synth         ASAP7 synthesis and slow-corner timing at 533 MHz"
	@echo "                SYN_TOP=<module> synthesizes one unit alone"
	@echo "  pnr           OpenROAD layout of the blocks in PNR_BLOCKS at both corners"
	@echo "  gates         synthesis of build $(GATES_BUILD) and its gate-level tests in Icarus"
	@echo "  gates-rtl     the gate-level tests on the elaborated RTL"
	@echo "  formal        SymbiYosys proofs"
	@echo "  mutants       mutant rows of UNITS (all units if empty)"
	@echo "  format-check  verible-verilog-format --verify on rtl/"
	@echo "  clean         remove $(BUILD)/"

setup:
	$(PYTHON) -m pip install --disable-pip-version-check $(PY_PACKAGES)

# Run every check and report each one with its time. The builds of the lint
# list run side by side. The proofs run alone because each task has a
# wall-clock limit that a busy machine can exceed.
CI_STAGES := lint elab formal test-coverage mutants-ci

ci:
	@start=$$SECONDS; status=0; summary=""; \
	echo "ci: $(CORES) cores, $(MEMORY_GB) GB, $(TEST_JOBS) simulation workers, $(MUTANT_JOBS) mutant rows at once"; \
	for stage in $(CI_STAGES); do \
	  echo "ci: [$$((SECONDS - start)) s] $$stage"; \
	  stage_start=$$SECONDS; result=PASS; \
	  jobs=""; [ $$stage != lint ] || jobs="-j $(CORES) --output-sync=target"; \
	  $(MAKE) --no-print-directory $$jobs $$stage || { result=FAIL; status=1; }; \
	  summary="$$summary$$stage $$result $$((SECONDS - stage_start)) s\n"; \
	  echo "ci: [$$((SECONDS - start)) s] $$stage $$result"; \
	done; \
	echo "ci: summary"; printf "$$summary" | sed 's/^/ci:   /'; \
	echo "ci: took $$((SECONDS - start)) s"; \
	exit $$status

# Lint every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator -Wall, build $*, top $($*.top)"
	verilator --lint-only -Wall --top-module $($*.top) \
	  $(addprefix -G,$($*.params)) rtl/lint.vlt -f $(RTL_LIST) $($*.files) $(LINT_EXTRA) \
	  2>&1 | tee $(BUILD)/lint/$*.verilator.log
	@echo "lint: slang, build $*, top $($*.top)"
	slang --top $($*.top) --error-limit=0 $(SLANG_WARNINGS) -Werror \
	  $(addprefix -G,$($*.params)) -f $(RTL_LIST) $($*.files) $(SLANG_EXTRA) \
	  2>&1 | tee $(BUILD)/lint/$*.slang.log
	@echo "lint: build $* clean"

# Elaborate the synthesis view and check its structure
elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/summary.txt
	@echo "elab: yosys on $(default.top)"
	@status=0; IOL_TOP=$(default.top) yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl || status=$$?; \
	cat $(BUILD)/elab/summary.txt 2>/dev/null || echo "elab: FAIL, no summary, see $(BUILD)/elab/yosys.log" >&2; \
	exit $$status

# Run pytest in parallel on $(1) with the environment $(2) and write a JUnit
# report to $(3). The top-level builds start at once in the background, and a
# worker that needs one waits on its lock. No test collected is a failure.
define run_pytest
	@mkdir -p $(dir $(3))
	@start=$$SECONDS; \
	$(2) IOL_BUILD_JOBS=$(BUILD_JOBS) $(PYTHON) dv/tb/sim.py > $(basename $(3))-builds.log 2>&1 & builds=$$!; \
	status=0; $(2) IOL_BUILD_JOBS=$(BUILD_JOBS) $(PYTHON) -m pytest -v -n $(TEST_JOBS) --dist load \
	  -o cache_dir=$(BUILD)/pytest_cache --junitxml=$(3) $(1) || status=$$?; \
	wait $$builds || { cat $(basename $(3))-builds.log; echo "pytest: FAIL, a top-level build failed" >&2; status=1; }; \
	echo "pytest: $(TEST_JOBS) workers took $$((SECONDS - start)) s"; \
	if [ $$status -eq 5 ]; then echo "pytest: FAIL, no tests collected under $(1)" >&2; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "pytest: FAIL, exit code $$status" >&2; fi; \
	exit $$status
endef

# Run the cocotb tests
test:
	@echo "test: pytest on dv/"
	$(call run_pytest,dv,,$(BUILD)/tests/junit.xml)

# Run the top-level and fold tests on coverage builds, then merge and check
COVERAGE_TESTS := dv/fold dv/tests
COVERAGE_RUNS := $(BUILD)/coverage/top $(BUILD)/coverage/fold $(BUILD)/builds/coverage
COVERAGE_TARGET := 90
COVERAGE_REPORT = $(PYTHON) dv/coverage/report.py --target $(COVERAGE_TARGET) $(COVERAGE_RUNS)

coverage-clean:
	@echo "coverage: removing the results of earlier runs"
	@for dir in $(COVERAGE_RUNS); do [ ! -d $$dir ] || find $$dir -name coverage.dat -delete; done

coverage: coverage-clean
	@echo "coverage: pytest on $(COVERAGE_TESTS) with IOL_COVERAGE=1"
	@tests=0; $(MAKE) --no-print-directory coverage-tests || tests=$$?; \
	report=0; $(COVERAGE_REPORT) || report=$$?; \
	if [ $$tests -ne 0 ]; then echo "coverage: FAIL, the tests failed" >&2; exit 1; fi; \
	exit $$report

coverage-tests:
	$(call run_pytest,$(COVERAGE_TESTS),IOL_COVERAGE=1,$(BUILD)/coverage/junit.xml)

# Run the whole suite once on coverage builds, which carry the same assertions,
# so that the test verdict and the coverage report come from one run
test-coverage: coverage-clean
	@echo "test-coverage: pytest on dv/ with IOL_COVERAGE=1"
	@tests=0; $(MAKE) --no-print-directory test-coverage-tests || tests=$$?; \
	report=0; $(COVERAGE_REPORT) || report=$$?; \
	if [ $$tests -ne 0 ]; then echo "test-coverage: FAIL, the tests failed" >&2; exit 1; fi; \
	exit $$report

test-coverage-tests:
	$(call run_pytest,dv,IOL_COVERAGE=1,$(BUILD)/coverage/junit.xml)

# Synthesize and time the default build
synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME is not set" >&2; exit 1; fi
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/report.txt
	@echo "synth: OpenROAD flow synthesis of $(SYN_TOP) for asap7"
	TMPDIR=/tmp $(ORFS) $(SYN_HIERARCHY) synth
	@echo "synth: OpenSTA at the slow corner"
	TMPDIR=/tmp IOL_LIBS="$$($(ORFS) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  IOL_TOP=$(SYN_TOP) IOL_NETLIST=$(SYN_RESULTS)/1_2_yosys.v IOL_SDC=syn/constraint.sdc \
	  IOL_LOGS=$(SYN_LOGS) IOL_REPORT=$(SYN_WORK)/report.txt \
	  sta -no_init -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_WORK)/sta.log
	@for section in "Run time and memory" "Cells and area" "Worst slack" "Endpoints" "Worst paths" \
	  "Worst path per unit" "Path details"; do \
	  grep -q "^== $$section" $(SYN_WORK)/report.txt || { echo "synth: FAIL, report lacks '$$section'" >&2; exit 1; }; \
	done
	@echo "synth: report in $(BUILD)/syn/$(SYN_TOP)/report.txt"

# Gate-level checks on the smallest tested build. The wrapper carries the
# build's parameters into the flow, and the netlist is simulated in Icarus
# against the platform's cell models.
GATES_BUILD := l1-q6-t16-w4
GATES_TOP := $($(GATES_BUILD).top)
GATES_WORK := $(CURDIR)/$(BUILD)/gates
GATES_SYN := $(GATES_WORK)/syn
GATES_NETLIST := $(GATES_SYN)/results/asap7/$(GATES_TOP)/base/1_2_yosys.v
GATES_FILES := $(addprefix $(CURDIR)/,$(shell grep -v '^\s*\(#\|//\|$$\)' $(RTL_LIST)) $($(GATES_BUILD).files))
GATES_PARAMS := $(subst =, ,$($(GATES_BUILD).params))
GATES_ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(GATES_SYN) \
  DESIGN_NAME=$(GATES_TOP) DESIGN_NICKNAME=$(GATES_TOP) VERILOG_FILES="$(GATES_FILES)" \
  VERILOG_TOP_PARAMS="$(GATES_PARAMS)"

.PHONY: gates gates-synth gates-sim gates-rtl

gates: gates-synth
	@$(MAKE) --no-print-directory gates-sim

gates-synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "gates: FLOW_HOME is not set" >&2; exit 1; fi
	@mkdir -p $(GATES_SYN)
	@echo "gates: OpenROAD flow synthesis of $(GATES_TOP), build $(GATES_BUILD)"
	@start=$$SECONDS; TMPDIR=/tmp $(GATES_ORFS) $(GATES_NETLIST); \
	echo "gates: synthesis took $$((SECONDS - start)) s"
	@test -s $(GATES_NETLIST) || { echo "gates: FAIL, no netlist at $(GATES_NETLIST)" >&2; exit 1; }
	@echo "gates: $$(grep -c '_ASAP7_75t_R ' $(GATES_NETLIST)) cells in $(GATES_NETLIST)"
	@grep -h "Chip area for module" $(GATES_SYN)/reports/asap7/$(GATES_TOP)/base/synth_stat.txt | sed 's/^ */gates: /'
	@grep -h "Peak memory" $(GATES_SYN)/logs/asap7/$(GATES_TOP)/base/1_2_yosys.log | sed 's/^/gates: yosys /'

# Run the gate-level tests on the netlist
gates-sim:
	@if [ -z "$(FLOW_HOME)" ]; then echo "gates: FLOW_HOME is not set" >&2; exit 1; fi
	@echo "gates: cocotb on the netlist in Icarus"
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) -m pytest -v -s -o cache_dir=$(BUILD)/pytest_cache dv/gates/gates.py::test_netlist

# Run the same tests on the elaborated RTL
gates-rtl:
	@mkdir -p $(GATES_WORK)/rtl
	@echo "gates: yosys elaboration of $(GATES_TOP), build $(GATES_BUILD)"
	IOL_TOP=$(GATES_TOP) IOL_FILES="$(GATES_FILES)" IOL_PARAMS="$(GATES_PARAMS)" \
	  IOL_OUT=$(GATES_WORK)/rtl/$(GATES_TOP).v yosys -q -l $(GATES_WORK)/rtl/yosys.log -c syn/gates_rtl.tcl
	@echo "gates: cocotb on the elaborated RTL in Icarus"
	$(PYTHON) -m pytest -v -s -o cache_dir=$(BUILD)/pytest_cache dv/gates/gates.py::test_rtl

# Layout blocks, each a unit at its default configuration unless it names
# its own top, parameters and extra files. iol_regs is laid out with
# 16-entry banks, because the two 256-entry banks of the default are
# flip-flop arrays. iol_post is left out, because its default build
# synthesizes to about 105,000 cells and a layout of 60,000 cells on ASAP7
# already needs about 18 GB.
PNR_BLOCKS ?= iol_sched iol_maxstar iol_ingress iol_regs-t16
iol_regs-t16.top := iol_regs_build
iol_regs-t16.params := TableDepth 16
iol_regs-t16.files := syn/iol_regs_build.sv
PNR_CORES ?= 4
PNR_RTL := $(addprefix $(CURDIR)/,$(shell grep -v '^\s*\(\#\|//\|$$\)' $(RTL_LIST)))

# Lay out every block in turn and report each one
pnr:
	@status=0; for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || { status=1; echo "pnr: FAIL, $$block" >&2; }; \
	done; \
	$(PYTHON) syn/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_BLOCKS)) | tee $(BUILD)/pnr/report.txt || status=1; \
	exit $$status

# Lay out one block and check its reports
pnr-%:
	@if [ -z "$(FLOW_HOME)" ]; then echo "pnr: FLOW_HOME is not set" >&2; exit 1; fi
	@mkdir -p $(BUILD)/pnr/$*
	@echo "pnr: OpenROAD flow layout of $* (top $(or $($*.top),$*)), log in $(BUILD)/pnr/$*/flow.log"
	@start=$$SECONDS; \
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* DESIGN_NAME=$(or $($*.top),$*) DESIGN_NICKNAME=$* \
	  VERILOG_TOP_PARAMS="$($*.params)" NUM_CORES=$(PNR_CORES) \
	  $(if $($*.files),VERILOG_FILES="$(PNR_RTL) $(addprefix $(CURDIR)/,$($*.files))") finish \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 || { echo "pnr: FAIL, the flow stopped, see $(BUILD)/pnr/$*/flow.log" >&2; exit 1; }; \
	echo "pnr: flow of $* took $$((SECONDS - start)) s"
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr/$* | tee $(BUILD)/pnr/$*/report.txt

# Run mutant rows against their catching tests
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) $(if $(strip $(UNITS)),--units $(UNITS))

mutants-ci:
	@if [ -z "$(strip $(CI_MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit enabled for CI"; \
	else \
	  $(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --units $(CI_MUTANT_UNITS); \
	fi

# Measure the accuracy and GMI targets on the RTL, full set
targets:
	@echo "targets: accuracy and GMI on the RTL"
	IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -s -o cache_dir=$(BUILD)/pytest_cache dv/tests/full_targets.py \
	  $(if $(strip $(TARGETS_FILTER)),-k '$(TARGETS_FILTER)')

# Run the top-level regression on every build of the range set
builds:
	@echo "builds: top-level regression across the build range"
	IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/pytest_cache dv/tests/full_builds.py

# Measure the accuracy and GMI targets on the bit-exact model
error-study:
	$(PYTHON) dv/model/error_study.py $(addprefix --channel ,$(STUDY_CHANNELS))

format-check:
	@status=0; for file in $(wildcard rtl/*.sv); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "format: $$file needs formatting"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "format: PASS"; fi; exit $$status

# Formal proofs with SymbiYosys. Each job file names its sources relative to
# dv/formal, so sby runs there. The jobs run at once, each with FORMAL_TASKS
# tasks in parallel. A job passes only when sby returns 0 and every task in
# its [tasks] list reports PASS, so an undecided, failed, timed-out or crashed
# task fails the target. TMPDIR is short because the abc engine can hang
# under a long one.
FORMAL_JOBS := sched order post flow ingress
FORMAL_TASKS ?= 8
FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal coverage-clean coverage-tests test-coverage-tests

formal:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@start=$$SECONDS; \
	for job in $(FORMAL_JOBS); do \
	  echo "formal: $$job started"; \
	  ( cd dv/formal; \
	    TMPDIR=/tmp sby -f -j $(FORMAL_TASKS) --prefix $(CURDIR)/$(FORMAL_BUILD)/$$job $$job.sby \
	      > $(CURDIR)/$(FORMAL_BUILD)/$$job.log 2>&1; \
	    rc=$$?; \
	    tasks=$$(sed -n '/^\[tasks\]/,/^\[options\]/p' $$job.sby | grep -c '^[a-z]'); \
	    passed=$$(grep -c '\] DONE (PASS' $(CURDIR)/$(FORMAL_BUILD)/$$job.log); \
	    grep -h '\] DONE (' $(CURDIR)/$(FORMAL_BUILD)/$$job.log | sed 's/^SBY .*\/\([^/]*\)\] DONE/formal:   \1/'; \
	    if [ $$rc -eq 0 ] && [ $$passed -eq $$tasks ]; then result=PASS; else result=FAIL; fi; \
	    echo "$$result" > $(CURDIR)/$(FORMAL_BUILD)/$$job.result; \
	    echo "formal: $$job $$result, $$passed of $$tasks tasks proved, $$((SECONDS - start)) s" ) & \
	done; \
	wait; \
	status=0; for job in $(FORMAL_JOBS); do \
	  grep -qx PASS $(FORMAL_BUILD)/$$job.result 2>/dev/null || { echo "formal: $$job failed, see $(FORMAL_BUILD)/$$job.log" >&2; status=1; }; \
	done; \
	echo "formal: took $$((SECONDS - start)) s"; \
	if [ $$status -ne 0 ]; then echo "formal: FAIL" >&2; else echo "formal: PASS"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
