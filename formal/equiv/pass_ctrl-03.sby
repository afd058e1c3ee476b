[tasks]
engine
engine_engine1_t32
engine_control

[options]
engine: mode prove
engine_engine1_t32: mode prove
engine_control: mode bmc
depth 2
engine_control: depth 6

[engines]
smtbmc boolector

[script]
plugin -i slang
engine: read_slang -D SYNTHESIS -D FORMAL -G NUM_PORTS=2 -G TCONTS_PER_PORT=16 -G ONUS_PER_PORT=4 --top cq_pass_ctrl_mutant_miter cq_pkg.sv cq_div_serial.sv cq_pass_ctrl.sv cq_pass_ctrl_mutant.sv cq_pass_ctrl_mutant_miter.sv
engine_engine1_t32: read_slang -D SYNTHESIS -D FORMAL -G ENGINE=1 -G NUM_PORTS=2 -G TCONTS_PER_PORT=32 -G ONUS_PER_PORT=8 --top cq_pass_ctrl_mutant_miter cq_pkg.sv cq_div_serial.sv cq_pass_ctrl.sv cq_pass_ctrl_mutant.sv cq_pass_ctrl_mutant_miter.sv
engine_control: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_NO_LEMMAS -G NUM_PORTS=2 -G TCONTS_PER_PORT=16 -G ONUS_PER_PORT=4 --top cq_pass_ctrl_mutant_miter cq_pkg.sv cq_div_serial.sv cq_pass_ctrl.sv cq_pass_ctrl_mutant.sv cq_pass_ctrl_mutant_miter.sv
prep -top cq_pass_ctrl_mutant_miter

[files]
cq_pkg.sv
cq_div_serial.sv
cq_pass_ctrl.sv
cq_pass_ctrl_mutant.sv
cq_pass_ctrl_mutant_miter.sv
