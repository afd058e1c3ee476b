# Synthesis, layout and equivalence targets

# BUILD: xgs, gpon, hs or small; TOP: cq_dba_top or one unit
BUILD ?= small
SYN_OUT = $(OUT)/syn
SYN_ENV = SRC_ROOT=$(abspath $(SRC_ROOT)) RTL_F=$(RTL_F) THREADS=$(JOBS)
SYN_UNITS = $(filter-out cq_pkg cq_dba_top,$(basename $(notdir $(shell \
	sed -e 's://.*$$::' $(SRC_ROOT)/$(RTL_F)))))

# The packer's ONU work table is a register array by design, 15,360 bits at XGS-PON size
# and 7,680 at GPON size
MEMORY_MAX_BITS_xgs := 16384
MEMORY_MAX_BITS_gpon := 8192
MEMORY_MAX_BITS_hs := 16384
SYN_MEMORY = $(if $(MEMORY_MAX_BITS_$(BUILD)),MEMORY_MAX_BITS=$(MEMORY_MAX_BITS_$(BUILD)))

# Synthesis of one build or unit
.PHONY: synth
synth:
	@$(SYN_ENV) $(SYN_MEMORY) BUILD=$(BUILD) TOP=$(TOP) OUT=$(SYN_OUT)/synth/$(BUILD)/$(TOP) tools/synth.sh

# Synthesis of every unit of the file list, one table
.PHONY: synth-units
synth-units:
	@table=$(SYN_OUT)/synth/$(BUILD)/units.tsv; mkdir -p $(SYN_OUT)/synth/$(BUILD); \
	passed=0; failed=0; : >$$table.rows; \
	for unit in $(SYN_UNITS); do \
	  run=$(SYN_OUT)/synth/$(BUILD)/$$unit; \
	  if $(SYN_ENV) $(SYN_MEMORY) BUILD=$(BUILD) TOP=$$unit OUT=$$run tools/synth.sh >$$run.log 2>&1; then \
	    tail -n 1 $$run/summary.tsv >>$$table.rows; echo "PASS   $$unit"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL   $$unit ($$run.log)"; grep -E 'ERROR|FAILED' $$run.log | head -n 3 | sed 's/^/       /'; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	{ tools/synth_summary.py --columns; cat $$table.rows; } >$$table; \
	rm -f $$table.rows; column -t $$table; $(COUNT_RESULT)

# Layout of the small build, timing at both corners, then the equivalence check;
# the netlist runs beside the layout
PNR_NETLIST = $(SYN_OUT)/synth/small/cq_dba_top/net.v
.PHONY: pnr
pnr:
	@$(SYN_ENV) BUILD=small TOP=cq_dba_top OUT=$(SYN_OUT)/synth/small/cq_dba_top tools/synth.sh
	@mkdir -p $(SYN_OUT)/pnr; rm -f $(SYN_OUT)/pnr/netlist-*; passed=0; failed=0; \
	echo "pnr: netlist reset check and netlist test in the background, logs in $(SYN_OUT)/pnr/netlist-*.log"; \
	( $(MAKE) --no-print-directory netlist-reset NETLIST=$(PNR_NETLIST) >$(SYN_OUT)/pnr/netlist-reset.log 2>&1; \
	  echo $$? >$(SYN_OUT)/pnr/netlist-reset.status; \
	  $(MAKE) --no-print-directory netlist-test NETLIST=$(PNR_NETLIST) >$(SYN_OUT)/pnr/netlist-test.log 2>&1; \
	  echo $$? >$(SYN_OUT)/pnr/netlist-test.status ) & netlist_job=$$!; \
	if $(SYN_ENV) NETLIST_DIR=$(SYN_OUT)/synth/small/cq_dba_top OUT=$(SYN_OUT)/pnr NUM_CORES=$(JOBS) tools/pnr.sh; then \
	  echo "PASS   layout"; passed=$$((passed + 1)); \
	else \
	  echo "FAIL   layout"; failed=$$((failed + 1)); \
	fi; \
	echo "pnr: waiting for the netlist runs"; wait $$netlist_job; \
	for run in netlist-reset netlist-test; do \
	  sed 's/^/       /' $(SYN_OUT)/pnr/$$run.log | tail -n 30; \
	  if [ "$$(cat $(SYN_OUT)/pnr/$$run.status 2>/dev/null)" = 0 ]; then \
	    echo "PASS   $$run"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL   $$run ($(SYN_OUT)/pnr/$$run.log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	$(COUNT_RESULT)

# Equivalence of one unit's netlist against its RTL at revision BASE; PREFIXES names the
# instances a split added, comma separated
.PHONY: equiv-unit
equiv-unit:
	@$(SYN_ENV) $(SYN_MEMORY) BUILD=$(BUILD) TOP=$(TOP) BASE=$(BASE) PREFIXES=$(PREFIXES) \
	  OUT=$(SYN_OUT)/equiv/$(BUILD)/$(TOP) tools/equiv_unit.sh
