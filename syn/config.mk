# Casiquiare-DBA layout of the small build (2 ports, 128 T-CONTs and 8 forecast channels each)

export PLATFORM = asap7
export DESIGN_NAME = cq_dba_top
export DESIGN_NICKNAME = cq_dba_small

# Take the synthesized netlist in place of the RTL
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# Add the SRAM macros, which have no layout of their own
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib))
export GDS_ALLOW_EMPTY = fake.*

# Sign off at the slow corner, check hold at the fast one too
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the die from the netlist
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6
export MACRO_PLACE_HALO = 2 2
