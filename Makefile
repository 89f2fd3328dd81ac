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

PYTHON := python3
PY_PACKAGES := cocotb==2.1.0 cocotbext-axi==0.1.28 cocotbext-apb==1.1.0 pytest==9.2.0 numpy==2.4.6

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

# Mutants of the given units, or of every unit in the table
UNITS ?=

.PHONY: help setup ci lint elab test coverage synth pnr mutants mutants-ci format-check clean targets builds error-study

help:
	@echo "Targets:"
	@echo "  setup         install the pinned Python packages"
	@echo "  ci            lint, elab, test, coverage and the enabled mutant shares"
	@echo "  lint          Verilator -Wall and slang on every build in the list ($(BUILDS))"
	@echo "  elab          Yosys elaboration checks of iol_top"
	@echo "  test          cocotb tests under dv/"
	@echo "  coverage      line, branch and cover-point coverage of the RTL"
	@echo "  targets       accuracy and GMI targets on the RTL, full set"
	@echo "  builds        top-level regression on every build of the range set"
	@echo "  error-study   accuracy and GMI study on the bit-exact model"
	@echo "  synth         ASAP7 synthesis and slow-corner timing at 533 MHz"
	@echo "  pnr           OpenROAD layout of the blocks in PNR_BLOCKS at both corners"
	@echo "  mutants       mutant rows of UNITS (all units if empty)"
	@echo "  format-check  verible-verilog-format --verify on rtl/"
	@echo "  clean         remove $(BUILD)/"

setup:
	$(PYTHON) -m pip install --disable-pip-version-check $(PY_PACKAGES)

ci: lint elab test coverage mutants-ci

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

# Run the cocotb tests, where no test collected is a failure
test:
	@echo "test: pytest on dv/"
	@status=0; IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/pytest_cache dv || status=$$?; \
	if [ $$status -eq 5 ]; then echo "test: FAIL, no tests collected under dv/" >&2; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "test: FAIL, pytest exit code $$status" >&2; fi; \
	exit $$status

# Run the top-level and fold tests on coverage builds, then merge and check
COVERAGE_TESTS := dv/fold dv/tests
COVERAGE_RUNS := $(BUILD)/coverage/top $(BUILD)/coverage/fold $(BUILD)/builds/coverage
COVERAGE_TARGET := 90

coverage:
	@echo "coverage: removing the results of earlier runs"
	@for dir in $(COVERAGE_RUNS); do [ ! -d $$dir ] || find $$dir -name coverage.dat -delete; done
	@echo "coverage: pytest on $(COVERAGE_TESTS) with IOL_COVERAGE=1"
	@start=$$SECONDS; tests=0; \
	IOL_COVERAGE=1 IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/coverage/pytest_cache \
	  $(COVERAGE_TESTS) || tests=$$?; \
	echo "coverage: tests took $$((SECONDS - start)) s"; \
	report=0; $(PYTHON) dv/coverage/report.py --target $(COVERAGE_TARGET) $(COVERAGE_RUNS) || report=$$?; \
	if [ $$tests -ne 0 ]; then echo "coverage: FAIL, pytest exit code $$tests" >&2; exit 1; fi; \
	exit $$report

# Synthesize and time the default build
synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME is not set" >&2; exit 1; fi
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/report.txt
	@echo "synth: OpenROAD flow synthesis of $(SYN_TOP) for asap7"
	TMPDIR=/tmp $(ORFS) synth
	@echo "synth: OpenSTA at the slow corner"
	TMPDIR=/tmp IOL_LIBS="$$($(ORFS) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  IOL_TOP=$(SYN_TOP) IOL_NETLIST=$(SYN_RESULTS)/1_2_yosys.v IOL_SDC=syn/constraint.sdc \
	  IOL_LOGS=$(SYN_LOGS) IOL_REPORT=$(SYN_WORK)/report.txt \
	  sta -no_init -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_WORK)/sta.log
	@for section in "Run time and memory" "Cells and area" "Worst slack" "Endpoints" "Worst paths"; do \
	  grep -q "^== $$section" $(SYN_WORK)/report.txt || { echo "synth: FAIL, report lacks '$$section'" >&2; exit 1; }; \
	done
	@echo "synth: report in $(BUILD)/syn/$(SYN_TOP)/report.txt"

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
	$(PYTHON) scripts/mutants.py run --jobs 3 $(if $(strip $(UNITS)),--units $(UNITS))

mutants-ci:
	@if [ -z "$(strip $(CI_MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit enabled for CI"; \
	else \
	  $(PYTHON) scripts/mutants.py run --jobs 3 --units $(CI_MUTANT_UNITS); \
	fi

# Measure the accuracy and GMI targets on the RTL, full set
targets:
	@echo "targets: accuracy and GMI on the RTL"
	IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/pytest_cache dv/tests/full_targets.py

# Run the top-level regression on every build of the range set
builds:
	@echo "builds: top-level regression across the build range"
	IOL_BUILD_JOBS=2 $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/pytest_cache dv/tests/full_builds.py

# Measure the accuracy and GMI targets on the bit-exact model
error-study:
	$(PYTHON) dv/model/error_study.py

format-check:
	@status=0; for file in $(wildcard rtl/*.sv); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "format: $$file needs formatting"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "format: PASS"; fi; exit $$status

# Formal proofs with SymbiYosys. Each job file names its sources relative to
# dv/formal, so sby runs there. Any task that is not proved fails the target.
# TMPDIR is short because the abc engine can hang under a long one.
FORMAL_JOBS := sched order post ingress
FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; for job in $(FORMAL_JOBS); do \
	  echo "formal: $$job"; \
	  start=$$SECONDS; \
	  (cd dv/formal && TMPDIR=/tmp sby -f -j 2 --prefix $(CURDIR)/$(FORMAL_BUILD)/$$job $$job.sby) \
	    > $(FORMAL_BUILD)/$$job.log 2>&1 || status=1; \
	  grep -h "DONE (" $(FORMAL_BUILD)/$$job.log | sed 's/^SBY .*\/\([^/]*\)\] DONE/formal:   \1/' || true; \
	  echo "formal:   $$job took $$((SECONDS - start)) s"; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAIL, see $(FORMAL_BUILD)/<job>.log" >&2; \
	else echo "formal: PASS"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
