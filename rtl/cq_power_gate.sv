// Estimate pass low-power decisions

module cq_power_gate
  import cq_pkg::*;
(
    // Clock, reset and the T-CONTs present in the stages, for the assertions only
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fc_valid,
    input logic i_write_valid,

    // Request
    input logic              i_opens_cycle,
    input logic [UNIT_W-1:0] i_wake_threshold,

    // Read stage: the stored flags, the closed observation and the report of an active T-CONT
    // with valid state
    input  logic                   i_read_known,
    input  logic                   i_read_lp_last,
    input  logic                   i_read_lp_prior,
    input  logic                   i_read_lp_cycle,
    input  logic                   i_read_awake_cycle,
    input  logic                   i_read_lp_edge,
    input  logic       [SEQ_W-1:0] i_read_dbru_seq,
    input  logic                   i_read_obs_invalid,
    input  logic       [OBS_W-1:0] i_read_obs_data,
    input  cq_report_t             i_read_report,
    output logic                   o_read_hold,
    output logic                   o_read_evidence,

    // Forecast stage: the ONU's view, the SLA probe bit and the calendar answer at the T-CONT's
    // rate
    input  logic              i_fc_known,
    input  logic              i_fc_evidence,
    input  logic              i_fc_lowpower,
    input  logic              i_fc_doze,
    input  logic              i_fc_probe_frame,
    input  logic              i_fc_probe,
    input  logic              i_fc_hit,
    input  logic [UNIT_W-1:0] i_fc_units,
    output logic              o_fc_lowpower,
    output logic              o_fc_probe,
    output logic              o_fc_forecast,
    output logic              o_fc_wake,

    // Write stage: the ONU's low power and the stored flags
    input  logic i_write_lowpower,
    input  logic i_write_lp_last,
    input  logic i_write_lp_cycle,
    input  logic i_write_awake_cycle,
    input  logic i_write_lp_edge,
    output logic o_write_lp_last,
    output logic o_write_lp_prior,
    output logic o_write_lp_cycle,
    output logic o_write_awake_cycle,
    output logic o_write_lp_edge
);

  logic observed_wake;
  logic reported_wake;
  logic cycle_lowpower;
  logic cycle_awake;

  // Hold the PI update after a low-power computation in this or the last DBA cycle
  assign o_read_hold = i_read_lp_cycle | i_read_lp_edge;

  // Find the evidence of an observation or a report that only low-power lists can hold
  assign observed_wake = i_opens_cycle & ~i_read_obs_invalid & i_read_lp_edge
      & ~i_read_awake_cycle & (i_read_obs_data > OBS_W'(i_wake_threshold));
  assign reported_wake = (i_read_report.seq != i_read_dbru_seq)
      & (i_read_report.occupancy != '0) & i_read_lp_last & i_read_lp_prior;
  assign o_read_evidence = i_read_known & (observed_wake | reported_wake);

  // Serve in low power, unless a dozing ONU's T-CONT has a forecast frame
  assign o_fc_lowpower = i_fc_lowpower & ~(i_fc_doze & i_fc_hit);
  assign o_fc_probe = o_fc_lowpower & i_fc_probe & i_fc_probe_frame;
  assign o_fc_forecast = i_fc_hit & ~o_fc_lowpower;

  // Wake the ONU on the evidence or on a dozing forecast above the threshold
  assign o_fc_wake = i_fc_known & i_fc_lowpower & (i_fc_evidence
      | (i_fc_doze & i_fc_hit & (i_fc_units > i_wake_threshold)));

  // Move the flags past the boundary, then record this computation
  assign cycle_lowpower = ~i_opens_cycle & i_write_lp_cycle;
  assign cycle_awake = ~i_opens_cycle & i_write_awake_cycle;
  assign o_write_lp_edge = i_opens_cycle ? i_write_lp_last : i_write_lp_edge;
  assign o_write_lp_prior = i_write_lp_last;
  assign o_write_lp_last = i_write_lowpower;
  assign o_write_lp_cycle = cycle_lowpower | i_write_lowpower;
  assign o_write_awake_cycle = cycle_awake | ~i_write_lowpower;

`ifndef SYNTHESIS
  // A T-CONT is probed only in low power, and a forecast is served in low power or as such
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fc_valid && o_fc_probe |-> o_fc_lowpower);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fc_valid && o_fc_lowpower |-> i_fc_lowpower && !o_fc_forecast);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fc_valid && i_fc_hit |-> o_fc_forecast || o_fc_lowpower);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fc_valid && o_fc_forecast |-> i_fc_hit);

  // Only a low-power computation of a known T-CONT wakes its ONU
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fc_valid && o_fc_wake |-> i_fc_known && i_fc_lowpower);

  // Each computation is low-power or awake, and the written cycle flags say which
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> o_write_lp_cycle || o_write_awake_cycle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> (o_write_lp_last ? o_write_lp_cycle : o_write_awake_cycle));
`endif

endmodule
