rtl/cq_pkg.sv
rtl/cq_ram_1rw.sv
rtl/cq_ram_1r1w.sv
rtl/cq_fifo.sv
rtl/cq_init_sweep.sv
rtl/cq_div_serial.sv
rtl/cq_alloc_hash.sv
rtl/cq_channel_owners.sv
rtl/cq_table_engine.sv
rtl/cq_axil_slave.sv
rtl/cq_port_regs.sv
rtl/cq_regs.sv
rtl/cq_sla_charge.sv
rtl/cq_sla_sums.sv
rtl/cq_sla_check.sv
rtl/cq_sla_ctrl.sv
rtl/cq_sla_table.sv
rtl/cq_allocmap.sv
rtl/cq_burst_acct.sv
rtl/cq_dbru_intake.sv
rtl/cq_dbru_demand.sv
rtl/cq_obs_store.sv
rtl/cq_frame_seq.sv
rtl/cq_pi_multiply.sv
rtl/cq_pi_gain_multiply.sv
rtl/cq_pi_lane.sv
rtl/cq_stats.sv
rtl/cq_guar_alloc.sv
rtl/cq_codeword_div.sv
rtl/cq_charge_calc.sv
rtl/cq_onu_totals.sv
rtl/cq_surplus_share.sv
rtl/cq_surplus_predict.sv
rtl/cq_surplus_decide.sv
rtl/cq_surplus_fit.sv
rtl/cq_surplus_update.sv
rtl/cq_surplus_alloc.sv
rtl/cq_rescale.sv
rtl/cq_power_gate.sv
rtl/cq_est_charge.sv
rtl/cq_fc_need.sv
rtl/cq_est_sums.sv
rtl/cq_est_pipe.sv
rtl/cq_round_pipe.sv
rtl/cq_place_pipe.sv
rtl/cq_fec_divmod.sv
rtl/cq_packer_config.sv
rtl/cq_packer_acc.sv
rtl/cq_burst_trim.sv
rtl/cq_burst_layout.sv
rtl/cq_burst_place.sv
rtl/cq_burst_packer.sv
rtl/cq_pass_ctrl.sv
rtl/cq_state_store.sv
rtl/cq_land_queues.sv
rtl/cq_slot_access.sv
rtl/cq_list_stage.sv
rtl/cq_engine.sv
rtl/cq_list_buf.sv
rtl/cq_fc_calendar.sv
rtl/cq_fc_intake.sv
rtl/cq_forecast.sv
rtl/cq_dba_top.sv
