SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules --output-sync=target

include tools/tools.mk
-include model/model.mk

BUILD := build
JOBS ?= $(shell nproc)
TESTS ?=
TEST_TIMEOUT ?= 900

DESIGN_LIST := rtl/pcs_mbist.f
CHECKER_LIST := rtl/sva.f
MACRO_LIST := syn/macros.f
CELL_LIST := syn/cells.f

# lint and elaboration tops; set LINT_TOPS = pcs_mbist once the top elaborates
UNIT_TOPS := pcs_regs pcs_accum pcs_bank_map pcs_bank_router pcs_readout pcs_march pcs_ref_store pcs_err_log pcs_mem_wrapper pcs_wrap_test
LINT_TOPS ?= pcs_mbist pcs_mem_wrapper

# tops with a channel count are checked at the full size and at the layout size
SIZES := 16 4
SIZED_TOPS := pcs_mbist pcs_regs pcs_bank_map pcs_bank_router pcs_ref_store
BUILDS := $(foreach top,$(LINT_TOPS),$(if $(filter $(top),$(SIZED_TOPS)),$(addprefix $(top).,$(SIZES)),$(top)))

build_top = $(word 1,$(subst ., ,$(1)))
build_size = $(word 2,$(subst ., ,$(1)))
unit_build = $(filter-out pcs_mbist,$(call build_top,$(1)))

VERILATOR_LINT := verilator --lint-only -Wall
SLANG_LINT := slang --error-limit 0

.PHONY: help lint elab test test-verilator boot-time model model-check mutants ci tools-check versions clean

help:
	@echo "targets:"
	@echo "  lint            Verilator -Wall and slang on every build in LINT_TOPS, with the checkers, and the RTL's format"
	@echo "  elab            synthesis read of every build: no latch, loop, undriven or multiply driven net"
	@echo "  test            every test of dv/tests.list under the simulator (TESTS=a,b for a subset)"
	@echo "  test-verilator  the same tests under Verilator"
	@echo "  model           the Murphi models of model/"
	@echo "  boot-time       the full-size boot with the boot test, and its time"
	@echo "  mutants         every row of dv/mutants/table.tsv against its test or equivalence proof"
	@echo "  formal          the SymbiYosys proofs of formal/"
	@echo "  coverage        line and branch coverage of the RTL under Verilator over every test"
	@echo "  campaign-march  the 2,000-fault campaign of the default march program (campaign-march-ci: 40 faults)"
	@echo "  campaign-tte    the 2,000-fault campaign of the transparent test (campaign-tte-ci: a fixed subset)"
	@echo "  campaign-march-wrap, campaign-tte-wrap  both campaigns on a 1,024 x 64 wrapper (-ci: fixed subsets)"
	@echo "  campaign-tte-wrap-nopause  the transparent wrapper campaign with the pause elements skipped"
	@echo "  campaign-march-wrap-stages, campaign-tte-wrap-stages  both wrapper campaigns with no bus stages and with four on every group"
	@echo "  rotation-period the rotation period on the real engines at two slot lengths, two spares and one, and with gated spares"
	@echo "  rotation-period-wrap  the same at the top level with traffic and the four wrappers under test (-control: wrappers off)"
	@echo "  synth           synthesis and timing of the full size at 425 MHz"
	@echo "  pnr             synthesis, place and route, equivalence and report at four channels"
	@echo "  gate-smoke      the smoke test on the synthesized netlist (gate-reset: reset from X)"
	@echo "  ci              lint, test, elab, coverage, mutants, formal and the campaign subsets"
	@echo "  versions        versions of the tools"
	@echo "  clean           remove what these targets built"
	@echo "builds: $(BUILDS)"

# lint

lint: $(addprefix lint-,$(BUILDS)) lint-format
	@echo "lint: $(words $(BUILDS)) builds clean, RTL formatted"

# every SystemVerilog file under rtl/, checkers included, must equal the formatter's output with
# the options of lint/verible_format.flags; the file list is read when the check runs, and a
# formatter that gives up on a file fails it rather than passing it unchanged
FORMAT_FLAGS := lint/verible_format.flags
FORMAT_CMD := verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false

.PHONY: lint-format

lint-format:
	@mkdir -p $(BUILD)/lint/format
	@command -v verible-verilog-format >/dev/null || { echo "lint format: verible-verilog-format is not on PATH"; exit 1; }
	@test -f $(FORMAT_FLAGS) || { echo "lint format: $(FORMAT_FLAGS) is missing"; exit 1; }
	@status=0; count=0; \
	files=$$(find rtl -type f \( -name '*.sv' -o -name '*.svh' \) | LC_ALL=C sort); \
	for file in $$files; do \
	  count=$$((count + 1)); \
	  output=$(BUILD)/lint/format/$$(echo $$file | tr / _); \
	  if ! $(FORMAT_CMD) $$file >$$output 2>$$output.log; then \
	    echo "lint format: the formatter failed on $$file"; cat $$output.log; status=1; \
	  elif ! cmp -s $$file $$output; then \
	    echo "lint format: $$file differs from the formatter's output"; \
	    diff -u $$file $$output | head -20 || true; status=1; \
	  fi; \
	done; \
	if [ $$count -eq 0 ]; then echo "lint format: no files found under rtl/"; status=1; fi; \
	if [ $$status -ne 0 ]; then echo "lint format: FAILED"; exit 1; fi; \
	echo "lint format: $$count files formatted"

lint-%:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	$(VERILATOR_LINT) lint/verilator.vlt $(if $(call unit_build,$*),lint/verilator_units.vlt) \
	  --top-module $(call build_top,$*) $(if $(call build_size,$*),-GNumChannels=$(call build_size,$*)) \
	  -f $(DESIGN_LIST) -f $(MACRO_LIST) -f $(CELL_LIST) -f $(CHECKER_LIST) \
	  >$(BUILD)/lint/$*.verilator.log 2>&1 || { cat $(BUILD)/lint/$*.verilator.log; status=1; }; \
	$(SLANG_LINT) --top $(call build_top,$*) $(if $(call build_size,$*),-GNumChannels=$(call build_size,$*)) \
	  $(if $(call unit_build,$*),--allow-toplevel-iface-ports) \
	  -f $(DESIGN_LIST) -f $(MACRO_LIST) -f $(CELL_LIST) -f $(CHECKER_LIST) \
	  >$(BUILD)/lint/$*.slang.log 2>&1 || status=1; \
	grep -q '0 errors, 0 warnings' $(BUILD)/lint/$*.slang.log || { cat $(BUILD)/lint/$*.slang.log; status=1; }; \
	if [ $$status -ne 0 ]; then echo "lint $*: FAILED"; exit 1; fi; \
	echo "lint $*: clean"

# synthesis read

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) $(BUILD)/elab/$*.log $(call build_top,$*) \
	  $(if $(call build_size,$*),NumChannels=$(call build_size,$*)) \
	  -- $(DESIGN_LIST) $(MACRO_LIST) $(CELL_LIST)

# tests

# RUN_OPTIONS and MUTANT_OPTIONS pass more options to the runners, such as --more-jobs
RUN_OPTIONS ?=
RUN_TESTS = python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.list \
  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(TESTS),--tests $(TESTS)) $(RUN_OPTIONS)

test:
	$(RUN_TESTS) --one-cpu --sim "$(SIM_CMD)" --build $(BUILD)/test

test-verilator:
	$(RUN_TESTS) --sim dv/verilator_run.sh --build $(BUILD)/test-verilator

# full-size boot with the boot test, also a test of the list
boot-time:
	python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.list --jobs 1 --one-cpu \
	  --timeout $(TEST_TIMEOUT) --tests boot_time --sim "$(SIM_CMD)" --build $(BUILD)/test
	@grep -h '^boot_time:' $(BUILD)/test/boot_time/sim.log

# models, with their runs added as prerequisites of model by model/model.mk

model: model-check

model-check:
	@test -f model/model.mk || { echo "model/model.mk is missing"; exit 1; }

# mutants

# MUTANT_BASELINE names the results of a test run of the same tree, whose passing tests need no
# baseline run of their own; IDS runs only the named rows, comma-separated
MUTANT_BASELINE ?=
IDS ?=
MUTANT_OPTIONS ?=
MUTANTS = python3 dv/mutants/run.py --table dv/mutants/table.tsv --tests dv/tests.list \
  --sim "$(SIM_CMD)" --check "$(SIM_CHECK_CMD)" --build $(BUILD)/mutants --jobs $(JOBS) \
  --proofs dv/mutants/proofs.list --checker equiv="$(EQUIV_CMD)" --checker eqy=formal/mutants/equiv.sh \
  --timeout $(TEST_TIMEOUT) --known dv/known_issues.list $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) \
  $(if $(IDS),--ids $(IDS)) $(MUTANT_OPTIONS)

mutants:
	$(MUTANTS)

# continuous integration

# coverage, whose top-level builds and runs are the longest path, runs beside the other steps,
# which take half the jobs until coverage ends and every job after it; every step runs, and the
# target fails if any of them failed
# the coverage log is printed once it ends, and the test and coverage summaries come last,
# because they are the lines that report the run
CHECK_JOBS = $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
CI_COVERAGE_DONE = $(BUILD)/ci-coverage.status
CI_MORE_JOBS = --more-jobs $(JOBS) --after $(CI_COVERAGE_DONE)
# the jobs of a step that takes its count at its start
ci_jobs = $$([ -f $(CI_COVERAGE_DONE) ] && echo $(JOBS) || echo $(CHECK_JOBS))

ci: tools-check
	@mkdir -p $(BUILD); rm -f $(BUILD)/ci-coverage.status $(BUILD)/ci-checks.status
	@$(MAKE) --no-print-directory ci-coverage & $(MAKE) --no-print-directory ci-checks; wait
	@status=0; \
	cat $(BUILD)/ci-coverage.log; \
	[ "$$(cat $(BUILD)/ci-coverage.status 2>/dev/null)" = 0 ] || status=1; \
	[ "$$(cat $(BUILD)/ci-checks.status 2>/dev/null)" = 0 ] || status=1; \
	echo "ci: lint, test, elab, coverage, mutants, formal and campaign subsets $$([ $$status -eq 0 ] && echo passed || echo failed)"; \
	grep -E '^line coverage .*, branch coverage' $(BUILD)/ci-coverage.log | tail -1 || status=1; \
	grep -E '^coverage: (PASS|FAIL)' $(BUILD)/ci-coverage.log | tail -1 || status=1; \
	grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/ci-test.log | tail -1 || status=1; \
	exit $$status

.PHONY: ci-coverage ci-checks

ci-coverage:
	@status=0; $(MAKE) --no-print-directory coverage >$(BUILD)/ci-coverage.log 2>&1 || status=1; \
	echo $$status >$(BUILD)/ci-coverage.status

# the mutants take their baseline from the test step of the same run; the formal proofs come
# before the mutants, and the mutants start with their equivalence proofs, so that the long single
# runs are not left to the end, where the other jobs would wait idle
ci-checks:
	@status=0; \
	$(MAKE) -k -j$(ci_jobs) lint || status=1; \
	{ $(MAKE) test JOBS=$(CHECK_JOBS) RUN_OPTIONS="$(CI_MORE_JOBS)" 2>&1 | tee $(BUILD)/ci-test.log; } || status=1; \
	$(MAKE) -k -j$(ci_jobs) elab || status=1; \
	$(MAKE) -k -j$(ci_jobs) formal || status=1; \
	$(MAKE) mutants JOBS=$(CHECK_JOBS) MUTANT_OPTIONS="$(CI_MORE_JOBS)" \
	  MUTANT_BASELINE=$(BUILD)/test/results.tsv || status=1; \
	$(MAKE) campaign-march-ci JOBS=$(ci_jobs) || status=1; \
	$(MAKE) campaign-tte-ci JOBS=$(ci_jobs) || status=1; \
	$(MAKE) campaign-march-wrap-ci JOBS=$(ci_jobs) || status=1; \
	$(MAKE) campaign-tte-wrap-ci JOBS=$(ci_jobs) || status=1; \
	echo $$status >$(BUILD)/ci-checks.status

# everything that CI takes from the machine: the commands that its steps call, Python 3.9 or
# later for the runners, and the flow's files under FLOW_HOME; every missing item is named
# TOOLS_TO_INSTALL leaves out commands that .ci/run installs after this check
CI_TOOLS := make bash gcc g++ perl python3 taskset timeout cmp realpath sed grep \
  verilator verilator_coverage slang sby yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2 eqy verible-verilog-format
TOOLS_TO_INSTALL ?=

tools-check:
	@missing=0; \
	for tool in $(filter-out $(TOOLS_TO_INSTALL),$(CI_TOOLS) $(PRODUCT_TOOLS)); do \
	  command -v $$tool >/dev/null || { echo "missing: $$tool is not on PATH"; missing=$$((missing + 1)); }; \
	done; \
	if command -v python3 >/dev/null && ! python3 -c 'import sys; sys.exit(sys.version_info < (3, 9))'; then \
	  echo "missing: python3 is $$(python3 --version 2>&1), the runners need 3.9 or later"; missing=$$((missing + 1)); \
	fi; \
	if [ -z "$${FLOW_HOME:-}" ]; then \
	  echo "missing: FLOW_HOME is not set, it must name the OpenROAD flow scripts' flow folder"; missing=$$((missing + 1)); \
	else \
	  for file in $(PRODUCT_FLOW_FILES); do \
	    [ -f "$$FLOW_HOME/$$file" ] || { echo "missing: $$file in FLOW_HOME ($$FLOW_HOME)"; missing=$$((missing + 1)); }; \
	  done; \
	fi; \
	[ -n "$(strip $(PRODUCT_FLOW_FILES))" ] || { echo "missing: no list of the flow's files"; missing=$$((missing + 1)); }; \
	if [ $$missing -ne 0 ]; then echo "tools-check: $$missing missing, CI cannot run here"; exit 1; fi; \
	echo "tools-check: every command and file that CI takes from the machine is here (FLOW_HOME $$FLOW_HOME)"

versions:
	@verilator --version; slang --version; echo "verible-verilog-format $$(verible-verilog-format --version | head -2 | tr "\t\n" "  ")"; rumur --version 2>&1 | head -1
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/test-verilator $(BUILD)/cov $(BUILD)/mutants $(BUILD)/campaign $(BUILD)/rotation

include tools/synth.mk
include tools/pnr.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include dv/campaign/march.mk
include dv/unit/rotation/rotation.mk
include dv/campaign/tte.mk
include dv/campaign/wrap.mk
