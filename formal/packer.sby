[tasks]
xgs
gpon
hs

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
plugin -i slang
xgs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=0 -G PPE=1 -G ONUS_PER_PORT=4 --top cq_burst_packer cq_pkg.sv cq_fec_divmod.sv cq_packer_config.sv cq_packer_acc.sv cq_burst_trim.sv cq_burst_layout.sv cq_burst_place.sv cq_burst_packer.sv
gpon: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=1 -G PPE=1 -G ONUS_PER_PORT=4 --top cq_burst_packer cq_pkg.sv cq_fec_divmod.sv cq_packer_config.sv cq_packer_acc.sv cq_burst_trim.sv cq_burst_layout.sv cq_burst_place.sv cq_burst_packer.sv
hs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=2 -G PPE=1 -G ONUS_PER_PORT=4 --top cq_burst_packer cq_pkg.sv cq_fec_divmod.sv cq_packer_config.sv cq_packer_acc.sv cq_burst_trim.sv cq_burst_layout.sv cq_burst_place.sv cq_burst_packer.sv
prep -top cq_burst_packer

[files]
../rtl/cq_pkg.sv
../rtl/cq_fec_divmod.sv
../rtl/cq_packer_config.sv
../rtl/cq_packer_acc.sv
../rtl/cq_burst_trim.sv
../rtl/cq_burst_layout.sv
../rtl/cq_burst_place.sv
../rtl/cq_burst_packer.sv
