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

# Shipped builds
BUILDS := xgs gpon small
BUILD_xgs_PARAMS :=
BUILD_gpon_PARAMS := -GVARIANT=1
BUILD_small_PARAMS := -GNUM_PORTS=2 -GTCONTS_PER_PORT=128 -GONUS_PER_PORT=32

FILE_LISTS = $(RTL_F) $(MACROS_F)
OUT := $(abspath $(BUILD_DIR))
ROW_ENV = SRC_ROOT=$(abspath $(SRC_ROOT)) FILE_LISTS="$(FILE_LISTS)" \
	PYTHONPATH=$(TEST_PYTHONPATH)$${PYTHONPATH:+:$$PYTHONPATH}
REPORT = $(PYTHON) dv/registry_report.py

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

COUNT_RESULT = echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: help
help:
	@echo "Targets:"
	@echo "  lint       Verilator -Wall and slang on each build ($(BUILDS))"
	@echo "  test       every test registry row on the simulator; T=name runs one row"
	@echo "  model-check  reference model self-tests and the closed-loop settling check"
	@echo "  elab       synthesis lint with chip rules and no latches on each build"
	@echo "  mutants    mutation runs of the enabled units"
	@echo "  ci         lint, test, model-check, elab, formal and mutants, with one total"
	@echo "  coverage   the tests under Verilator with line, branch and user coverage"
	@echo "  format     Verible formatting of rtl/*.sv in place"
	@echo "  formal     SymbiYosys proofs and their planted-fault runs"
	@echo "  synth      synthesis of BUILD (xgs, gpon, small) or of one unit (TOP=name); synth-units for all"
	@echo "  pnr        layout of the small build, timing at both corners, equivalence of the routed netlist"
	@echo "  clean      remove $(BUILD_DIR)/"
	@echo "Variables: T=name JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) REGISTRY=$(REGISTRY) RTL_F=$(RTL_F)"

# Lint every build with both tools
.PHONY: lint
lint:
	@mkdir -p $(OUT)/lint; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,$(b).verilator,$(OUT)/lint,cd $(SRC_ROOT) && \
	  verilator --lint-only -Wall --top-module $(TOP) $(BUILD_$(b)_PARAMS) $(WAIVERS) $(addprefix -f ,$(FILE_LISTS)))) \
	$(foreach b,$(BUILDS),$(call check,$(b).slang,$(OUT)/lint,cd $(SRC_ROOT) && \
	  slang -Werror --top $(TOP) $(BUILD_$(b)_PARAMS) $(addprefix -f ,$(FILE_LISTS)))) \
	$(COUNT_RESULT)

# Run registry rows in parallel, then summarize
.PHONY: test
test:
	@rows=$$($(REPORT) rows --registry $(REGISTRY) --only '$(T)') || { echo "0 passed, 1 failed"; exit 1; }; \
	mkdir -p $(OUT)/test; \
	echo "running $$(echo "$$rows" | wc -l) registry rows, $(JOBS) at a time"; \
	echo "$$rows" | $(ROW_ENV) xargs -d '\n' -P $(JOBS) -I{} $(SIM_RUN_ROW) {} $(OUT)/test || true; \
	$(REPORT) report --registry $(REGISTRY) --only '$(T)' --out $(OUT)/test --known $(KNOWN_FAILURES)

# Reference model self-tests and the closed-loop settling check
.PHONY: model-check
model-check:
	@mkdir -p $(OUT)/model; passed=0; failed=0; \
	$(call check,pytest,$(OUT)/model,PYTHONPATH=$(CURDIR)/dv/model $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests) \
	$(call check,pi_loop,$(OUT)/model,$(PYTHON) dv/model/pi_loop.py) \
	$(COUNT_RESULT)

# Synthesis lint of every build
.PHONY: elab
elab:
	@mkdir -p $(OUT)/elab; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,$(b).elab,$(OUT)/elab,cd $(SRC_ROOT) && \
	  $(call ELAB_LINT,$(TOP),$(BUILD_$(b)_PARAMS),$(FILE_LISTS),$(MACRO_MODULES)))) \
	$(COUNT_RESULT)

# Mutation runs of the enabled units
.PHONY: mutants
mutants:
	@$(ROW_ENV) BUILD_DIR=$(OUT) JOBS=$(JOBS) REGISTRY=$(abspath $(REGISTRY)) \
	  MUTANTS_TABLE=$(abspath $(MUTANTS_TABLE)) dv/mutants/run.sh --enabled $(UNITS_ENABLED)

# Every CI step, then one total
.PHONY: ci
ci:
	@mkdir -p $(OUT)/ci; passed=0; failed=0; \
	for step in lint test model-check elab formal mutants; do \
	  echo "=== $$step"; \
	  $(MAKE) --no-print-directory $$step 2>&1 | tee $(OUT)/ci/$$step.log; status=$${PIPESTATUS[0]}; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(OUT)/ci/$$step.log | tail -n 1); \
	  step_passed=$$(echo "$$counts" | sed -n 's/^\([0-9]*\) passed.*/\1/p'); \
	  step_failed=$$(echo "$$counts" | sed -n 's/^[0-9]* passed, \([0-9]*\) failed.*/\1/p'); \
	  step_passed=$${step_passed:-0}; step_failed=$${step_failed:-0}; \
	  if [ $$status -ne 0 ] && [ $$step_failed -eq 0 ]; then step_failed=1; fi; \
	  if [ $$status -ne 0 ]; then echo "=== $$step failed"; fi; \
	  passed=$$((passed + step_passed)); failed=$$((failed + step_failed)); \
	done; \
	$(COUNT_RESULT)

# Registry rows under Verilator with coverage, merged and checked against the targets
COVERAGE_REPORT = $(PYTHON) dv/coverage_report.py --src-root $(SRC_ROOT) \
	--exclusions dv/coverage_exclusions.tsv --cover-sources dv/cover/cq_cover_bind.sv \
	--readme README.md --min-line 90 --min-branch 90

.PHONY: coverage
coverage:
	@rows=$$($(REPORT) rows --registry $(REGISTRY) --only '$(T)') || { echo "0 passed, 1 failed"; exit 1; }; \
	rm -rf $(OUT)/coverage; mkdir -p $(OUT)/coverage; \
	echo "running $$(echo "$$rows" | wc -l) registry rows under Verilator with coverage, $(JOBS) at a time"; \
	echo "$$rows" | $(ROW_ENV) WAIVERS=$(WAIVERS) xargs -d '\n' -P $(JOBS) -I{} \
	  dv/run_coverage.sh {} $(OUT)/coverage || true; \
	$(REPORT) report --registry $(REGISTRY) --only '$(T)' --out $(OUT)/coverage \
	  --known $(KNOWN_FAILURES) | tee $(OUT)/coverage/tests.txt; \
	shopt -s nullglob; data=($(OUT)/coverage/*/coverage.dat); \
	echo "merging the coverage data of $${#data[@]} rows"; \
	[ $${#data[@]} -eq 0 ] || verilator_coverage --write $(OUT)/coverage/merged.dat "$${data[@]}"; \
	$(COVERAGE_REPORT) --data $(OUT)/coverage/merged.dat --tests $(OUT)/coverage/tests.txt \
	  --out $(OUT)/coverage/report

.PHONY: format
format:
	verible-verilog-format --inplace rtl/*.sv


.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
