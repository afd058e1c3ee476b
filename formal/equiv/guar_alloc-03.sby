[tasks]
guar_alloc_xgs
guar_alloc_gpon
guar_alloc_xgs_control

[options]
guar_alloc_xgs: mode prove
guar_alloc_gpon: mode prove
guar_alloc_xgs_control: mode bmc
depth 2
guar_alloc_xgs_control: depth 6

[engines]
smtbmc boolector

[script]
plugin -i slang
guar_alloc_xgs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=0 --top cq_guar_alloc_mutant_miter cq_pkg.sv cq_guar_alloc.sv cq_guar_alloc_mutant.sv cq_guar_alloc_mutant_miter.sv
guar_alloc_gpon: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=1 --top cq_guar_alloc_mutant_miter cq_pkg.sv cq_guar_alloc.sv cq_guar_alloc_mutant.sv cq_guar_alloc_mutant_miter.sv
guar_alloc_xgs_control: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_NO_LEMMAS -G VARIANT=0 --top cq_guar_alloc_mutant_miter cq_pkg.sv cq_guar_alloc.sv cq_guar_alloc_mutant.sv cq_guar_alloc_mutant_miter.sv
prep -top cq_guar_alloc_mutant_miter

[files]
cq_pkg.sv
cq_guar_alloc.sv
cq_guar_alloc_mutant.sv
cq_guar_alloc_mutant_miter.sv
