[tasks]
pi_lane
pi_lane_gpon
pi_lane_control

[options]
pi_lane: mode prove
pi_lane_gpon: mode prove
pi_lane_control: mode bmc
depth 2
pi_lane_control: depth 16

[engines]
smtbmc boolector

[script]
plugin -i slang
pi_lane: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=0 --top cq_pi_lane_mutant_miter cq_pkg.sv cq_pi_multiply.sv cq_pi_gain_multiply.sv cq_pi_lane.sv cq_pi_lane_mutant.sv cq_pi_lane_mutant_miter.sv
pi_lane_gpon: read_slang -D SYNTHESIS -D FORMAL -G VARIANT=1 --top cq_pi_lane_mutant_miter cq_pkg.sv cq_pi_multiply.sv cq_pi_gain_multiply.sv cq_pi_lane.sv cq_pi_lane_mutant.sv cq_pi_lane_mutant_miter.sv
pi_lane_control: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_NO_LEMMAS -G VARIANT=0 --top cq_pi_lane_mutant_miter cq_pkg.sv cq_pi_multiply.sv cq_pi_gain_multiply.sv cq_pi_lane.sv cq_pi_lane_mutant.sv cq_pi_lane_mutant_miter.sv
prep -top cq_pi_lane_mutant_miter
# Merge the logic and registers that the copies share, which the common start state allows
memory_map
opt -keepdc
opt_merge -share_all
opt -keepdc

[files]
cq_pkg.sv
cq_pi_multiply.sv
cq_pi_gain_multiply.sv
cq_pi_lane.sv
cq_pi_lane_mutant.sv
cq_pi_lane_mutant_miter.sv
