// PI lane mutant miter

module cq_pi_lane_mutant_miter
  import cq_pkg::*;
#(
    parameter  int VARIANT    = VARIANT_XGS,
    localparam int INTERVAL_W = 3,
    localparam int LAST       = PI_LATENCY - 1,
    localparam int LOADS_W    = $clog2(PI_LATENCY + 1)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_stall,
    input logic                           i_valid,
    input logic                           i_init,
    input logic                           i_update,
    input logic                           i_freeze,
    input logic         [        OBS_W:0] i_gsum,
    input logic         [        OBS_W:0] i_isum,
    input logic         [FRAME_CNT_W-1:0] i_count,
    input logic         [     UNIT_W-1:0] i_fixed_size,
    input logic         [ INTERVAL_W-1:0] i_fixed_interval,
    input logic         [     UNIT_W-1:0] i_assured,
    input logic         [     UNIT_W-1:0] i_maximum,
    input logic         [    SCALE_W-1:0] i_scale,
    input logic         [ SETPOINT_W-1:0] i_idle_setpoint,
    input logic         [     GAIN_W-1:0] i_kp,
    input logic         [     GAIN_W-1:0] i_ki,
    input logic         [ INTEGRAL_W-1:0] i_integral,
    input logic         [     UNIT_W-1:0] i_demand,
    input cq_pi_state_t                   i_pi,
    input logic         [    SHIFT_W-1:0] i_shift
);

  // Stage that forms hi, and the stage of the mutated clamp
  localparam int HI_STAGE = 4;
  localparam int CLAMP_STAGE = 13;

  // Outputs of one copy
  typedef struct packed {
    logic                  valid;
    logic [INTEGRAL_W-1:0] integral;
    logic [UNIT_W-1:0]     demand;
    cq_pi_state_t          pi;
    logic [UNIT_W-1:0]     assured_scaled;
    logic [UNIT_W-1:0]     lo;
    logic [UNIT_W-1:0]     hi;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // Drive both copies from the same inputs
  cq_pi_lane #(
      .VARIANT(VARIANT)
  ) u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_stall),
      .i_valid         (i_valid),
      .i_init          (i_init),
      .i_update        (i_update),
      .i_freeze        (i_freeze),
      .i_gsum          (i_gsum),
      .i_isum          (i_isum),
      .i_count         (i_count),
      .i_fixed_size    (i_fixed_size),
      .i_fixed_interval(i_fixed_interval),
      .i_assured       (i_assured),
      .i_maximum       (i_maximum),
      .i_scale         (i_scale),
      .i_idle_setpoint (i_idle_setpoint),
      .i_kp            (i_kp),
      .i_ki            (i_ki),
      .i_integral      (i_integral),
      .i_demand        (i_demand),
      .i_pi            (i_pi),
      .i_shift         (i_shift),
      .o_valid         (gold.valid),
      .o_integral      (gold.integral),
      .o_demand        (gold.demand),
      .o_pi            (gold.pi),
      .o_assured_scaled(gold.assured_scaled),
      .o_lo            (gold.lo),
      .o_hi            (gold.hi)
  );

  cq_pi_lane_mutant #(
      .VARIANT(VARIANT)
  ) u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stall         (i_stall),
      .i_valid         (i_valid),
      .i_init          (i_init),
      .i_update        (i_update),
      .i_freeze        (i_freeze),
      .i_gsum          (i_gsum),
      .i_isum          (i_isum),
      .i_count         (i_count),
      .i_fixed_size    (i_fixed_size),
      .i_fixed_interval(i_fixed_interval),
      .i_assured       (i_assured),
      .i_maximum       (i_maximum),
      .i_scale         (i_scale),
      .i_idle_setpoint (i_idle_setpoint),
      .i_kp            (i_kp),
      .i_ki            (i_ki),
      .i_integral      (i_integral),
      .i_demand        (i_demand),
      .i_pi            (i_pi),
      .i_shift         (i_shift),
      .o_valid         (mutant.valid),
      .o_integral      (mutant.integral),
      .o_demand        (mutant.demand),
      .o_pi            (mutant.pi),
      .o_assured_scaled(mutant.assured_scaled),
      .o_lo            (mutant.lo),
      .o_hi            (mutant.hi)
  );

`ifdef FORMAL
  logic started_r = 1'b0;
  logic [LOADS_W-1:0] loads_r = '0;
  logic [LAST:0] filled;
  logic [LAST:0] same_stage;
  logic same_multipliers;

  // Note the first clock cycle and count the advances of the payload, which is not reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_stall && loads_r != LOADS_W'(PI_LATENCY)) begin
      loads_r <= loads_r + 1'b1;
    end
  end

  // Mark the stages past HI_STAGE whose payload has passed through it since power-up, those of a
  // valid T-CONT after reset and all of them once the payload has advanced far enough
  always_comb begin
    filled = '0;
    for (int stage = HI_STAGE; stage <= LAST; stage++) begin
      filled[stage] = (started_r && u_gold.valid_r[stage])
          || (int'(loads_r) > stage - HI_STAGE);
    end
  end

  // Compare the payload of each stage and every register of the multipliers
  always_comb begin
    for (int stage = 0; stage <= LAST; stage++) begin
      same_stage[stage] = u_mutant.stage_r[stage] == u_gold.stage_r[stage];
    end
  end

  assign same_multipliers =
      (u_mutant.u_estimate_multiply.part_r == u_gold.u_estimate_multiply.part_r)
      && (u_mutant.u_estimate_multiply.offset_r == u_gold.u_estimate_multiply.offset_r)
      && (u_mutant.u_estimate_multiply.half_r == u_gold.u_estimate_multiply.half_r)
      && (u_mutant.u_estimate_multiply.half_offset_r == u_gold.u_estimate_multiply.half_offset_r)
      && (u_mutant.u_estimate_multiply.product_r == u_gold.u_estimate_multiply.product_r)
      && (u_mutant.u_mean_multiply.part_r == u_gold.u_mean_multiply.part_r)
      && (u_mutant.u_mean_multiply.offset_r == u_gold.u_mean_multiply.offset_r)
      && (u_mutant.u_mean_multiply.half_r == u_gold.u_mean_multiply.half_r)
      && (u_mutant.u_mean_multiply.half_offset_r == u_gold.u_mean_multiply.half_offset_r)
      && (u_mutant.u_mean_multiply.product_r == u_gold.u_mean_multiply.product_r)
      && (u_mutant.u_snap_multiply.part_r == u_gold.u_snap_multiply.part_r)
      && (u_mutant.u_snap_multiply.offset_r == u_gold.u_snap_multiply.offset_r)
      && (u_mutant.u_snap_multiply.half_r == u_gold.u_snap_multiply.half_r)
      && (u_mutant.u_snap_multiply.half_offset_r == u_gold.u_snap_multiply.half_offset_r)
      && (u_mutant.u_snap_multiply.product_r == u_gold.u_snap_multiply.product_r)
      && (u_mutant.u_gain_multiply.error_r == u_gold.u_gain_multiply.error_r)
      && (u_mutant.u_gain_multiply.triple_r == u_gold.u_gain_multiply.triple_r)
      && (u_mutant.u_gain_multiply.kp_r == u_gold.u_gain_multiply.kp_r)
      && (u_mutant.u_gain_multiply.ki_r == u_gold.u_gain_multiply.ki_r)
      && (u_mutant.u_gain_multiply.kp_part_r == u_gold.u_gain_multiply.kp_part_r)
      && (u_mutant.u_gain_multiply.ki_part_r == u_gold.u_gain_multiply.ki_part_r)
      && (u_mutant.u_gain_multiply.kp_half_r == u_gold.u_gain_multiply.kp_half_r)
      && (u_mutant.u_gain_multiply.ki_half_r == u_gold.u_gain_multiply.ki_half_r)
      && (u_mutant.u_gain_multiply.proportional_r == u_gold.u_gain_multiply.proportional_r)
      && (u_mutant.u_gain_multiply.increment_r == u_gold.u_gain_multiply.increment_r);

  // Start both copies in one state, the power-up state of every register being free, and reset
  // them together in the first clock cycle
  // Reset may come again at any time, and every other input is free in every clock cycle.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (u_mutant.valid_r == u_gold.valid_r);
      assume (&same_stage);
      assume (same_multipliers);
    end
  end

`ifndef FORMAL_NO_LEMMAS
  // Prove the lemmas that make the comparison inductive
  // Stage 4 forms hi as max(maximum, lo), so every payload that has passed it has lo <= hi, and the
  // clamps of stage 13 differ only where the held demand equals hi and lo lies above it. Only the
  // payload left from power-up in the last two stages can differ.
  always_comb begin
    assert (u_mutant.valid_r == u_gold.valid_r);
    assert (same_multipliers);
    for (int stage = 0; stage <= CLAMP_STAGE; stage++) begin
      assert (same_stage[stage]);
    end
    for (int stage = HI_STAGE; stage <= CLAMP_STAGE; stage++) begin
      if (filled[stage]) begin
        assert (u_gold.stage_r[stage].lo <= u_gold.stage_r[stage].hi);
      end
    end
    for (int stage = CLAMP_STAGE + 1; stage <= LAST; stage++) begin
      if (filled[stage]) begin
        assert (same_stage[stage]);
      end
    end
  end
`endif

  // Compare every output whenever o_valid is high and, once the payload from power-up has left
  // the lane, in every clock cycle
  always_comb begin
    assert (mutant.valid == gold.valid);
    if (!started_r || gold.valid || filled[LAST]) begin
      assert (mutant == gold);
    end
  end
`endif

endmodule
