[tasks]
xgs
gpon
hs

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc boolector

[script]
plugin -i slang
xgs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=0 --top cq_lowpower_prop cq_pkg.sv cq_guar_alloc.sv cq_power_gate.sv cq_lowpower_prop.sv
gpon: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=1 --top cq_lowpower_prop cq_pkg.sv cq_guar_alloc.sv cq_power_gate.sv cq_lowpower_prop.sv
hs: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=2 --top cq_lowpower_prop cq_pkg.sv cq_guar_alloc.sv cq_power_gate.sv cq_lowpower_prop.sv
prep -top cq_lowpower_prop

[files]
../rtl/cq_pkg.sv
../rtl/cq_guar_alloc.sv
../rtl/cq_power_gate.sv
cq_lowpower_prop.sv
