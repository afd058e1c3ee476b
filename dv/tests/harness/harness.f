dv/tests/harness/cq_fec_calc_harness.sv
