[tasks]
dbru_demand
dbru_demand_hs
dbru_demand_control

[options]
dbru_demand: mode prove
dbru_demand_hs: mode prove
dbru_demand_control: mode bmc
depth 2
dbru_demand_control: depth 4

[engines]
smtbmc boolector

[script]
plugin -i slang
dbru_demand: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=0 --top cq_dbru_demand_mutant_miter cq_pkg.sv cq_dbru_demand.sv cq_dbru_demand_mutant.sv cq_dbru_demand_mutant_miter.sv
dbru_demand_hs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=2 --top cq_dbru_demand_mutant_miter cq_pkg.sv cq_dbru_demand.sv cq_dbru_demand_mutant.sv cq_dbru_demand_mutant_miter.sv
dbru_demand_control: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_NO_LEMMAS -G VARIANT=0 --top cq_dbru_demand_mutant_miter cq_pkg.sv cq_dbru_demand.sv cq_dbru_demand_mutant.sv cq_dbru_demand_mutant_miter.sv
prep -top cq_dbru_demand_mutant_miter

[files]
cq_pkg.sv
cq_dbru_demand.sv
cq_dbru_demand_mutant.sv
cq_dbru_demand_mutant_miter.sv
