# Casiquiare-DBA build and test

SHELL := bash
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

include tools/tools.mk
include tools/syn.mk
include formal/formal.mk

PYTHON ?= python3
TOP ?= cq_dba_top
SRC_ROOT ?= $(CURDIR)
RTL_F ?= rtl/cq_dba.f
MACROS_F ?= rtl/macros.f
MACRO_MODULES ?= $(basename $(notdir $(wildcard $(SRC_ROOT)/rtl/macros/*.sv)))
WAIVERS ?= $(CURDIR)/rtl/lint_waivers.vlt
REGISTRY ?= dv/tests/tests.tsv
KNOWN_FAILURES ?= dv/tests/known_failures.txt
MUTANTS_TABLE ?= dv/mutants/mutants.tsv
UNITS_ENABLED ?= dv/mutants/units_enabled.txt
TEST_PYTHONPATH ?= $(CURDIR)/dv/model:$(CURDIR)/dv/env:$(CURDIR)/dv/tests:$(CURDIR)/dv/tests/top
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
T ?=
SIM ?=

# Gate-level runs of the small build's synthesized netlist, with the PDK's cell models
NETLIST ?= $(OUT)/syn/synth/small/cq_dba_top/net.v
NETLIST_REGISTRY ?= dv/netlist/tests.tsv
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
	$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v)
NETLIST_F = $(OUT)/netlist/netlist.f

# Shipped builds
BUILDS := xgs gpon hs small
BUILD_xgs_PARAMS :=
BUILD_gpon_PARAMS := -GVARIANT=1
BUILD_hs_PARAMS := -GVARIANT=2
BUILD_small_PARAMS := -GNUM_PORTS=2 -GTCONTS_PER_PORT=128 -GONUS_PER_PORT=32 -GFORECAST_CHANNELS=8

FILE_LISTS = $(RTL_F) $(MACROS_F)
# Test harnesses, which registry rows compile beside the design and nothing else does
HARNESS_F ?= dv/tests/harness/harness.f
OUT := $(abspath $(BUILD_DIR))
ROW_ENV = SRC_ROOT=$(abspath $(SRC_ROOT)) FILE_LISTS="$(FILE_LISTS) $(HARNESS_F)" \
	PYTHONPATH=$(TEST_PYTHONPATH)$${PYTHONPATH:+:$$PYTHONPATH}
REPORT = $(PYTHON) dv/registry_report.py

# Registry rows of T and of simulator $(1), the longest time limit first
rows_of = $(REPORT) rows --registry $(REGISTRY) --only '$(T)' --simulator '$(1)' --tagged \
	| sort -s -t $$'\t' -k 6,6nr
ROWS = $(call rows_of,$(SIM))

# Run one named check and count it
# $(1): label, $(2): log folder, $(3): command
define check
if ( $(3) ) >$(2)/$(1).log 2>&1; then \
  echo "PASS   $(1)"; passed=$$((passed + 1)); \
else \
  echo "FAIL   $(1) ($(2)/$(1).log)"; sed 's/^/       /' $(2)/$(1).log | tail -n 40; \
  failed=$$((failed + 1)); \
fi;
endef

# One check a line for dv/run_checks.sh, $(1): label, $(2): command
check_line = printf '%s\t%s\n' '$(1)' '$(2)';

COUNT_RESULT = echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: help
help:
	@echo "Targets:"
	@echo "  lint       Verilator -Wall and slang on each build ($(BUILDS))"
	@echo "  test       every test registry row on its simulator; T=name runs one row, SIM=simulator"
	@echo "             or SIM=verilator the rows of one"
	@echo "  model-check  reference model self-tests and the closed-loop settling check"
	@echo "  idle-seeds on-off idle words over seeds 1 to 8 (not in CI); idle-seeds-sdu the same with"
	@echo "             sources of whole SDUs"
	@echo "  elab       synthesis lint with chip rules and no latches on each build"
	@echo "  mutants    mutation runs of the enabled units"
	@echo "  ci         lint, test, coverage, model-check, elab, formal and mutants, with one total"
	@echo "  coverage   the rows marked verilator, with line, branch and user coverage, or their cover"
	@echo "             points alone for a row with COVERAGE=points"
	@echo "  fairness-full  the mixed-tier fairness row at full population (about 25 minutes, not in CI)"
	@echo "  format     Verible formatting of rtl/*.sv in place"
	@echo "  formal     SymbiYosys proofs and their planted-fault runs"
	@echo "  synth      synthesis of BUILD (xgs, gpon, hs, small) or of one unit (TOP=name); synth-units for all"
	@echo "  pnr        layout of the small build, timing at both corners, equivalence of the routed netlist,"
	@echo "             with netlist-test and netlist-reset beside the layout"
	@echo "  netlist-test   the netlist registry rows on the small build's synthesized netlist"
	@echo "  netlist-reset  the same netlist from unknown values through reset, every control output known"
	@echo "  clean      remove $(BUILD_DIR)/"
	@echo "Variables: T=name SIM=$(SIM) JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) REGISTRY=$(REGISTRY) RTL_F=$(RTL_F)"

# Lint every build with both tools, JOBS at a time
.PHONY: lint
lint:
	@{ $(foreach b,$(BUILDS),$(call check_line,$(b).verilator,cd $(SRC_ROOT) && \
	  verilator --lint-only -Wall --top-module $(TOP) $(BUILD_$(b)_PARAMS) $(WAIVERS) $(addprefix -f ,$(FILE_LISTS)))) \
	  $(foreach b,$(BUILDS),$(call check_line,$(b).slang,cd $(SRC_ROOT) && \
	  slang -Werror --top $(TOP) $(BUILD_$(b)_PARAMS) $(addprefix -f ,$(FILE_LISTS)))) } | \
	  dv/run_checks.sh $(OUT)/lint $(JOBS)

# Run registry rows in parallel, each on its simulator, then summarize
.PHONY: test
test:
	@set -o pipefail; rows=$$($(ROWS)) || { echo "0 passed, 1 failed"; exit 1; }; \
	mkdir -p $(OUT)/test; \
	echo "running $$(echo "$$rows" | grep -c .) registry rows, $(JOBS) at a time"; \
	eval "$$($(SIM_RUN_ROW) --settings)"; \
	echo "$$rows" | $(ROW_ENV) SIM_RUN_ROW=$(SIM_RUN_ROW) WAIVERS=$(WAIVERS) \
	  xargs -r -d '\n' -P $(JOBS) -I{} dv/run_row.sh {} $(OUT)/test || true; \
	$(REPORT) report --registry $(REGISTRY) --only '$(T)' --simulator '$(SIM)' --out $(OUT)/test \
	  --known $(KNOWN_FAILURES)

# Rows too long for CI, one at a time
.PHONY: fairness-full
fairness-full:
	@$(MAKE) --no-print-directory test REGISTRY=dv/tests/long.tsv T=top_mixed_full JOBS=1

# Reference model self-tests and the closed-loop settling check
.PHONY: model-check
model-check:
	@mkdir -p $(OUT)/model; passed=0; failed=0; \
	$(call check,pytest,$(OUT)/model,PYTHONPATH=$(CURDIR)/dv/model $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests) \
	$(call check,pi_loop,$(OUT)/model,$(PYTHON) dv/model/pi_loop.py --known $(KNOWN_FAILURES)) \
	$(COUNT_RESULT)

# On-off idle words over seeds 1 to 8, outside CI; IDLE_ROW names the row
IDLE_SEEDS ?= 1 2 3 4 5 6 7 8
IDLE_ROW ?= top_idle
.PHONY: idle-seeds
idle-seeds:
	@row=$$($(REPORT) rows --registry $(REGISTRY) --only $(IDLE_ROW)) || { echo "0 passed, 1 failed"; exit 1; }; \
	mkdir -p $(OUT)/idle-seeds; \
	echo "running $(IDLE_ROW) on seeds $(IDLE_SEEDS), $(JOBS) at a time"; \
	seeded="$${row/$(IDLE_ROW)/$(IDLE_ROW)_seed@}"; \
	printf '%s\n' $(IDLE_SEEDS) | $(ROW_ENV) xargs -P $(JOBS) -I@ env IDLE_SEED=@ \
	  $(SIM_RUN_ROW) "$$seeded" $(OUT)/idle-seeds || true; \
	$(PYTHON) dv/tests/top/idle_seeds.py --row $(IDLE_ROW) $(OUT)/idle-seeds $(IDLE_SEEDS)

# The same with sources of whole SDUs
.PHONY: idle-seeds-sdu
idle-seeds-sdu:
	@$(MAKE) --no-print-directory idle-seeds IDLE_ROW=top_idle_sdu

# Synthesis lint of every build
.PHONY: elab
elab:
	@mkdir -p $(OUT)/elab; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,$(b).elab,$(OUT)/elab,cd $(SRC_ROOT) && \
	  $(call ELAB_LINT,$(TOP),$(BUILD_$(b)_PARAMS),$(FILE_LISTS),$(MACRO_MODULES)))) \
	$(COUNT_RESULT)

# Mutation runs of the enabled units; MUTANTS_BASELINE names a folder of the simulator's results
# of the same RTL, which the baseline of the catching tests takes instead of running them again
MUTANTS_BASELINE ?=
.PHONY: mutants
mutants:
	@$(ROW_ENV) BUILD_DIR=$(OUT) JOBS=$(JOBS) REGISTRY=$(abspath $(REGISTRY)) \
	  MUTANTS_TABLE=$(abspath $(MUTANTS_TABLE)) BASELINE_RESULTS=$(MUTANTS_BASELINE) \
	  dv/mutants/run.sh --enabled $(UNITS_ENABLED)

# Every CI step, then one total. The coverage step runs and judges the rows marked verilator, so
# the test step runs only the rows of the simulator and every row runs once.
.PHONY: ci
ci:
	@mkdir -p $(OUT)/ci; passed=0; failed=0; \
	for step in lint test coverage model-check elab formal mutants; do \
	  echo "=== $$step"; \
	  args=; if [ $$step = test ]; then args=SIM=simulator; fi; \
	  if [ $$step = mutants ]; then args=MUTANTS_BASELINE=$(OUT)/test; fi; \
	  $(MAKE) --no-print-directory $$step $$args 2>&1 | tee $(OUT)/ci/$$step.log; status=$${PIPESTATUS[0]}; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(OUT)/ci/$$step.log | tail -n 1); \
	  step_passed=$$(echo "$$counts" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	  step_failed=$$(echo "$$counts" | sed -n 's/^[0-9]* passed, \([0-9]*\) failed.*/\1/p'); \
	  step_passed=$${step_passed:-0}; step_failed=$${step_failed:-0}; \
	  if [ $$status -ne 0 ] && [ $$step_failed -eq 0 ]; then step_failed=1; fi; \
	  if [ $$status -ne 0 ]; then echo "=== $$step failed"; fi; \
	  passed=$$((passed + step_passed)); failed=$$((failed + step_failed)); \
	done; \
	$(COUNT_RESULT)

# Registry rows marked verilator, with coverage, merged and checked against the targets
COVERAGE_REPORT = $(PYTHON) dv/coverage_report.py --src-root $(SRC_ROOT) \
	--exclusions dv/coverage_exclusions.tsv --cover-sources dv/cover/cq_cover_bind.sv \
	--readme README.md --min-line 90 --min-branch 90

.PHONY: coverage
coverage:
	@set -o pipefail; rows=$$($(call rows_of,verilator) | cut -f 2-) || { echo "0 passed, 1 failed"; exit 1; }; \
	rm -rf $(OUT)/coverage; mkdir -p $(OUT)/coverage; \
	echo "running $$(echo "$$rows" | wc -l) registry rows under Verilator with coverage, $(JOBS) at a time"; \
	echo "$$rows" | $(ROW_ENV) WAIVERS=$(WAIVERS) xargs -d '\n' -P $(JOBS) -I{} \
	  dv/run_coverage.sh {} $(OUT)/coverage || true; \
	$(REPORT) report --registry $(REGISTRY) --only '$(T)' --simulator verilator --out $(OUT)/coverage \
	  --known $(KNOWN_FAILURES) | tee $(OUT)/coverage/tests.txt; \
	shopt -s nullglob; data=($(OUT)/coverage/*/coverage.dat); \
	echo "merging the coverage data of $${#data[@]} rows"; \
	[ $${#data[@]} -eq 0 ] || verilator_coverage --write $(OUT)/coverage/merged.dat "$${data[@]}"; \
	$(COVERAGE_REPORT) --data $(OUT)/coverage/merged.dat --tests $(OUT)/coverage/tests.txt \
	  --out $(OUT)/coverage/report

# List the netlist and the cell models for the simulator
.PHONY: netlist-files
netlist-files:
	@mkdir -p $(OUT)/netlist; \
	if [ ! -f $(NETLIST) ]; then echo "netlist: no netlist $(NETLIST); run make synth first"; exit 1; fi; \
	if [ $(words $(CELL_MODELS)) -lt 6 ]; then \
	  echo "netlist: cell models missing under $(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; \
	fi; \
	printf '%s\n' $(abspath $(NETLIST)) $(CELL_MODELS) >$(NETLIST_F)

# Netlist registry rows; the row gives the test its parameters, since the netlist has none
.PHONY: netlist-test
netlist-test: netlist-files
	@rows=$$($(REPORT) rows --registry $(NETLIST_REGISTRY)) || { echo "0 passed, 1 failed"; exit 1; }; \
	echo "running $$(echo "$$rows" | wc -l) netlist rows on $(NETLIST)"; \
	echo "$$rows" | $(ROW_ENV) FILE_LISTS="$(NETLIST_F) $(MACROS_F)" SIM_PARAMETERS=off \
	  SIM_FLAGS="$(SIM_NETLIST_FLAGS)" xargs -d '\n' -P $(JOBS) -I{} $(SIM_RUN_ROW) {} $(OUT)/netlist/test || true; \
	$(REPORT) report --registry $(NETLIST_REGISTRY) --out $(OUT)/netlist/test

# Reset from unknown values, with no random start
.PHONY: netlist-reset
netlist-reset: netlist-files
	@echo "reset check on $(NETLIST), log in $(OUT)/netlist/reset.log"; \
	(cd $(SRC_ROOT) && $(call SIM_PLAIN,$(SIM_NETLIST_FLAGS) rtl/cq_pkg.sv -f $(NETLIST_F) -f $(MACROS_F) \
	  dv/netlist/cq_reset_x_tb.sv,cq_reset_x_tb)) >$(OUT)/netlist/reset.log 2>&1; status=$$?; \
	grep -E '^reset check:|ERROR|FATAL' $(OUT)/netlist/reset.log | head -n 30; \
	if [ $$status -eq 0 ] && grep -q '^reset check: PASS' $(OUT)/netlist/reset.log; then \
	  echo "1 passed, 0 failed"; \
	else \
	  echo "0 passed, 1 failed"; exit 1; \
	fi

.PHONY: format
format:
	verible-verilog-format --inplace rtl/*.sv


.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
