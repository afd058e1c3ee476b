// Status-reporting demand stage

module cq_dbru_demand
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stall,

    // T-CONT and request
    input logic                   i_valid,
    input logic                   i_active,
    input logic                   i_init,
    input logic                   i_reporting,
    input logic                   i_opens_cycle,
    input logic [      AGE_W-1:0] i_stale_limit,
    input logic [      SEQ_W-1:0] i_report_seq,
    input logic [OCCUPANCY_W-1:0] i_report_occupancy,
    input logic [      SEQ_W-1:0] i_dbru_seq,
    input logic [      AGE_W-1:0] i_dbru_age,
    input logic [OCCUPANCY_W-1:0] i_remaining,

    // ONU rate, read in the 25G/50G variant only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SHIFT_W-1:0] i_shift,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rate freeze and the stored figures it holds
    input logic                          i_freeze,
    input logic         [    UNIT_W-1:0] i_stored_demand,
    input logic         [INTEGRAL_W-1:0] i_stored_integral,
    input cq_pi_state_t                  i_stored_pi,

    // PI lane results
    input logic         [    UNIT_W-1:0] i_assured_scaled,
    input logic         [    UNIT_W-1:0] i_lo,
    input logic         [    UNIT_W-1:0] i_hi,
    input logic         [    UNIT_W-1:0] i_demand,
    input logic         [INTEGRAL_W-1:0] i_integral,
    input cq_pi_state_t                  i_pi,

    // Forecast frame and what its need lacks after the fixed grant
    input logic              i_forecast,
    input logic [UNIT_W-1:0] i_need,

    output logic                           o_valid,
    output logic         [     UNIT_W-1:0] o_demand,
    output logic         [     UNIT_W-1:0] o_alloc_demand,
    output logic         [     UNIT_W-1:0] o_assured_grant,
    output logic         [ INTEGRAL_W-1:0] o_integral,
    output cq_pi_state_t                   o_pi,
    output logic         [      SEQ_W-1:0] o_dbru_seq,
    output logic         [      AGE_W-1:0] o_dbru_age,
    output logic         [OCCUPANCY_W-1:0] o_remaining
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Words to quanta at a rate shift, rounded up
  function automatic logic [OCCUPANCY_W-1:0] words_to_quanta(input logic [OCCUPANCY_W-1:0] words,
                                                             input logic [SHIFT_W-1:0] shift);
    case (shift)
      2'd0: return OCCUPANCY_W'(({2'b00, words} + (OCCUPANCY_W + 2)'(3)) >> 2);
      2'd1: return OCCUPANCY_W'(({1'b0, words} + (OCCUPANCY_W + 1)'(1)) >> 1);
      default: return words;
    endcase
  endfunction

  // First stage
  logic new_report;
  logic [SEQ_W-1:0] seq;
  logic [AGE_W-1:0] age;
  logic [OCCUPANCY_W-1:0] remaining;
  logic [OCCUPANCY_W-1:0] report_units;
  logic update;
  logic [UNIT_W-1:0] held_demand;
  logic [INTEGRAL_W-1:0] held_integral;
  logic [INTEGRAL_W-1:0] integral_lo;
  logic [INTEGRAL_W-1:0] integral_hi;
  logic valid_r;
  logic fresh_r;
  logic [SEQ_W-1:0] seq_r;
  logic [AGE_W-1:0] age_r;
  logic [OCCUPANCY_W-1:0] remaining_r;
  logic [UNIT_W-1:0] assured_scaled_r;
  logic [UNIT_W-1:0] lo_r;
  logic [UNIT_W-1:0] hi_r;
  logic [UNIT_W-1:0] lane_demand_r;
  logic [INTEGRAL_W-1:0] lane_integral_r;
  cq_pi_state_t lane_pi_r;
  logic forecast_r;
  logic [UNIT_W-1:0] need_r;

  // Second stage
  logic [UNIT_W-1:0] reported_demand;
  logic [UNIT_W-1:0] alloc_demand;
  logic out_valid_r;
  logic [UNIT_W-1:0] demand_r;
  logic [UNIT_W-1:0] alloc_demand_r;
  logic [UNIT_W-1:0] assured_grant_r;
  logic [INTEGRAL_W-1:0] integral_r;
  cq_pi_state_t reported_pi;
  cq_pi_state_t pi_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [AGE_W-1:0] out_age_r;
  logic [OCCUPANCY_W-1:0] out_remaining_r;

  // Track the report sequence and age
  // A state being initialized adopts the stored sequence with the age saturated, so a report
  // written before the activation never counts as new.
  assign new_report = i_report_seq != i_dbru_seq;

  // Read the occupancy at the ONU's rate
  if (VARIANT == VARIANT_50G) begin : g_quanta
    assign report_units = words_to_quanta(i_report_occupancy, i_shift);
  end else begin : g_units
    assign report_units = i_report_occupancy;
  end

  always_comb begin
    seq = i_dbru_seq;
    age = i_dbru_age;
    remaining = i_remaining;
    if (i_active && i_init) begin
      seq = i_report_seq;
      age = AGE_MAX;
      remaining = '0;
    end else if (i_active && new_report) begin
      seq = i_report_seq;
      age = '0;
      remaining = report_units;
    end else if (i_active && i_opens_cycle && i_dbru_age != AGE_MAX) begin
      age = i_dbru_age + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (!i_stall) begin
      valid_r <= i_valid;
    end
  end

  // Hold the stored figures through a rate freeze, inside the bounds when the update runs
  assign update = i_active & i_opens_cycle;
  assign integral_lo = {i_lo, INTEGRAL_FRAC'(0)};
  assign integral_hi = {i_hi, INTEGRAL_FRAC'(0)};

  always_comb begin
    held_demand   = i_stored_demand;
    held_integral = i_stored_integral;
    if (update) begin
      if (held_demand < i_lo) begin
        held_demand = i_lo;
      end else if (held_demand > i_hi) begin
        held_demand = i_hi;
      end
      if (i_stored_integral < integral_lo) begin
        held_integral = integral_lo;
      end else if (i_stored_integral > integral_hi) begin
        held_integral = integral_hi;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      fresh_r <= i_active & i_reporting & (age < i_stale_limit);
      seq_r <= seq;
      age_r <= age;
      remaining_r <= remaining;
      assured_scaled_r <= i_assured_scaled;
      lo_r <= i_lo;
      hi_r <= i_hi;
      lane_demand_r <= i_freeze ? held_demand : i_demand;
      lane_integral_r <= i_freeze ? held_integral : i_integral;
      lane_pi_r <= i_freeze ? i_stored_pi : i_pi;
      forecast_r <= i_forecast;
      need_r <= i_need;
    end
  end

  // Clamp the remaining occupancy
  always_comb begin
    if (remaining_r < OCCUPANCY_W'(lo_r)) begin
      reported_demand = lo_r;
    end else if (remaining_r > OCCUPANCY_W'(hi_r)) begin
      reported_demand = hi_r;
    end else begin
      reported_demand = remaining_r[UNIT_W-1:0];
    end
  end

  // Close the epoch under a fresh report, keeping the caution that earlier probes learnt
  always_comb begin
    reported_pi = '0;
    reported_pi.caution = lane_pi_r.caution;
  end

  // Pick the reported or the estimated demand, the allocator's demand and its assured part
  // The assured part, min(As, demand), is formed here rather than in the allocator, where its
  // compare in front of the guaranteed total's adder left too little of the clock cycle.
  assign alloc_demand = forecast_r ? need_r : fresh_r ? reported_demand : lane_demand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (!i_stall) begin
      out_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      demand_r <= fresh_r ? reported_demand : lane_demand_r;
      alloc_demand_r <= alloc_demand;
      assured_grant_r <= (assured_scaled_r < alloc_demand) ? assured_scaled_r : alloc_demand;
      integral_r <= fresh_r ? {reported_demand, INTEGRAL_FRAC'(0)} : lane_integral_r;
      pi_r <= fresh_r ? reported_pi : lane_pi_r;
      out_seq_r <= seq_r;
      out_age_r <= age_r;
      out_remaining_r <= remaining_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_demand = demand_r;
  assign o_alloc_demand = alloc_demand_r;
  assign o_assured_grant = assured_grant_r;
  assign o_integral = integral_r;
  assign o_pi = pi_r;
  assign o_dbru_seq = out_seq_r;
  assign o_dbru_age = out_age_r;
  assign o_remaining = out_remaining_r;

`ifndef SYNTHESIS
  // Both stages hold on a stall
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stall |=> $stable(
      valid_r
  ) && $stable(
      o_valid
  ) && $stable(
      o_demand
  ));

  // The allocator's demand is the stored demand outside a forecast frame, and its assured part
  // is As up to that demand
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !i_stall && !forecast_r |=> o_alloc_demand == o_demand);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !i_stall |=> o_assured_grant <= o_alloc_demand
      && o_assured_grant <= $past(
      assured_scaled_r
  ) && (o_assured_grant == o_alloc_demand || o_assured_grant == $past(
      assured_scaled_r
  )));

  // Bounds from the lane are ordered
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_active && !i_stall |-> i_lo <= i_hi);

  // A reported demand stays inside the bounds and the integral follows it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && fresh_r |-> reported_demand >= lo_r && reported_demand <= hi_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && fresh_r && !i_stall |=> o_integral == {o_demand, INTEGRAL_FRAC'(0)});
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && fresh_r && !i_stall |=> o_pi.epoch_count == '0 && o_pi.epoch_mean == '0
      && !o_pi.low && !o_pi.probe && !o_pi.fresh && o_pi.caution == $past(
      lane_pi_r.caution
  ));

  // A new sequence starts the age at zero, an initialized state starts stale
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_stall && i_active && !i_init && new_report |=> age_r == '0 && seq_r == $past(
      i_report_seq
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_stall && i_active && i_init |=> !fresh_r && remaining_r == '0);

  // A rate freeze holds a valid state, inside the bounds when the update runs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_freeze |-> i_active && !i_init);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_freeze && update |-> held_demand >= i_lo && held_demand <= i_hi
      && held_integral >= integral_lo && held_integral <= integral_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_freeze && !i_stall |=> lane_pi_r == $past(
      i_stored_pi
  ));

  // A new report's occupancy becomes the rounded-up quanta of its words
  if (VARIANT == VARIANT_50G) begin : g_quanta_check
    logic [OCCUPANCY_W+1:0] words_back;
    logic [1:0] shift_down;

    assign shift_down = 2'd2 - i_shift;
    assign words_back = (OCCUPANCY_W + 2)'(report_units) << shift_down;

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_active |-> int'(i_shift) <= rate_shift_max(
        VARIANT
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_active && new_report |-> words_back >= (OCCUPANCY_W + 2)'(i_report_occupancy)
        && words_back < (OCCUPANCY_W + 2)'(i_report_occupancy)
        + ((OCCUPANCY_W + 2)'(1) << shift_down));
  end
`endif

endmodule
