# Formal proofs, planted-fault runs and harness simulations

FORMAL_OUT = $(OUT)/formal

# Proofs as sby file and task, the longest first
FORMAL_PROOFS := forecast.place forecast.read forecast.conserve packer_prove.hs packer_prove.xgs_wide \
	packer_prove.xgs packer_prove.gpon packer.hs obs_store.prove_16 packer.xgs packer.gpon \
	obs_store.prove_8 obs_store.prove frame_seq.prove lowpower.hs lowpower.xgs lowpower.gpon

# Planted faults, each must give a counterexample
FORMAL_FAULTS = $(shell cut -f 1 $(SRC_ROOT)/formal/faults.tsv | grep '^[a-z]')

# Harness simulations under random stimulus, with the units they need
FORMAL_SIMS := obs_store frame_seq forecast lowpower
FORMAL_SIM_obs_store := rtl/cq_pkg.sv rtl/cq_ram_1rw.sv rtl/cq_obs_store.sv
FORMAL_SIM_frame_seq := rtl/cq_pkg.sv rtl/cq_frame_seq.sv
FORMAL_SIM_forecast := rtl/cq_pkg.sv rtl/cq_ram_1rw.sv rtl/cq_fifo.sv rtl/cq_init_sweep.sv \
	rtl/cq_fc_calendar.sv rtl/cq_fc_intake.sv rtl/cq_forecast.sv
FORMAL_SIM_lowpower := rtl/cq_pkg.sv rtl/cq_guar_alloc.sv rtl/cq_power_gate.sv

# Build and run one harness testbench, $(1): unit
define formal_sim
cd $(SRC_ROOT) && $(call SIM_PLAIN,$(FORMAL_SIM_$(1)) formal/cq_$(1)_prop.sv formal/cq_$(1)_prop_tb.sv,cq_$(1)_prop_tb)
endef

.PHONY: formal
formal:
	@{ $(foreach f,$(FORMAL_FAULTS),$(call check_line,fault.$(f),\
	  $(SRC_ROOT)/formal/fault.sh $(FORMAL_OUT)/fault.$(f) $(f))) \
	  $(foreach p,$(FORMAL_PROOFS),$(call check_line,$(p),cd $(SRC_ROOT)/formal && \
	  sby -f -d $(FORMAL_OUT)/$(p) $(basename $(p)).sby $(patsubst .%,%,$(suffix $(p))))) \
	  $(foreach s,$(FORMAL_SIMS),$(call check_line,sim.$(s),$(call formal_sim,$(s)))) } | \
	  $(SRC_ROOT)/dv/run_checks.sh $(FORMAL_OUT) $(JOBS)
