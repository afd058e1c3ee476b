[tasks]
prove
prove_8
prove_16

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc boolector

[script]
plugin -i slang
prove: read_slang -D SYNTHESIS -D FORMAL -G TCONTS_PER_PORT=4 --top cq_obs_store_prop cq_pkg.sv cq_ram_1rw.sv cq_obs_store.sv cq_obs_store_prop.sv
prove_8: read_slang -D SYNTHESIS -D FORMAL -G TCONTS_PER_PORT=8 --top cq_obs_store_prop cq_pkg.sv cq_ram_1rw.sv cq_obs_store.sv cq_obs_store_prop.sv
prove_16: read_slang -D SYNTHESIS -D FORMAL -G TCONTS_PER_PORT=16 --top cq_obs_store_prop cq_pkg.sv cq_ram_1rw.sv cq_obs_store.sv cq_obs_store_prop.sv
prep -top cq_obs_store_prop

[files]
../rtl/cq_pkg.sv
../rtl/cq_ram_1rw.sv
../rtl/cq_obs_store.sv
cq_obs_store_prop.sv
