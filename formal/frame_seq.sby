[tasks]
prove

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc boolector

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL -G NUM_PORTS=4 --top cq_frame_seq_prop cq_pkg.sv cq_frame_seq.sv cq_frame_seq_prop.sv
prep -top cq_frame_seq_prop

[files]
../rtl/cq_pkg.sv
../rtl/cq_frame_seq.sv
cq_frame_seq_prop.sv
