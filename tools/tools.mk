# Tool command lines

# Simulator: one test registry row through cocotb
SIM_RUN_ROW = $(CURDIR)/tools/run_cocotb.sh

# Synthesis lint with chip rules, no latches
# $(1): top module, $(2): -G parameters, $(3): file lists, $(4): black-box modules
ELAB_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --blackbox ,$(4)) $(2) $(addprefix -f ,$(3))

# Simulator: a plain SystemVerilog testbench, $(1): sources, $(2): top module
SIM_PLAIN = poppy sim $(1) --top $(2)

# Simulator: gate-level netlist with the cell models' paths and timing checks off
SIM_NETLIST_FLAGS = -nospecify
