// PI lane

module cq_pi_lane
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    localparam int INTERVAL_W = 3
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_stall,
    input  logic                           i_valid,
    input  logic                           i_init,
    input  logic                           i_update,
    input  logic                           i_freeze,
    input  logic         [        OBS_W:0] i_gsum,
    input  logic         [        OBS_W:0] i_isum,
    input  logic         [FRAME_CNT_W-1:0] i_count,
    input  logic         [     UNIT_W-1:0] i_fixed_size,
    input  logic         [ INTERVAL_W-1:0] i_fixed_interval,
    input  logic         [     UNIT_W-1:0] i_assured,
    input  logic         [     UNIT_W-1:0] i_maximum,
    input  logic         [    SCALE_W-1:0] i_scale,
    input  logic         [ SETPOINT_W-1:0] i_idle_setpoint,
    input  logic         [     GAIN_W-1:0] i_kp,
    input  logic         [     GAIN_W-1:0] i_ki,
    input  logic         [ INTEGRAL_W-1:0] i_integral,
    input  logic         [     UNIT_W-1:0] i_demand,
    input  cq_pi_state_t                   i_pi,
    input  logic         [    SHIFT_W-1:0] i_shift,
    output logic                           o_valid,
    output logic         [ INTEGRAL_W-1:0] o_integral,
    output logic         [     UNIT_W-1:0] o_demand,
    output cq_pi_state_t                   o_pi,
    output logic         [     UNIT_W-1:0] o_assured_scaled,
    output logic         [     UNIT_W-1:0] o_lo,
    output logic         [     UNIT_W-1:0] o_hi
);

  // Operand widths
  localparam int HALF_W = 8;
  localparam int SUM_W = OBS_W + 1;
  localparam int SUM_PART_W = 7;
  localparam int SUM_PARTS = SUM_W / SUM_PART_W;
  localparam int RECIP_LOW_W = 9;
  localparam int RATE_W = UNIT_W + 1;
  localparam int FIXED_PART_W = HALF_W + RECIP_LOW_W;
  localparam int FIXED_PRODUCT_W = UNIT_W + RECIP_W;
  localparam int SCALE_LOW_W = 9;
  localparam int ASSURED_PART_W = HALF_W + SCALE_LOW_W;
  localparam int ASSURED_PRODUCT_W = UNIT_W + SCALE_W;
  localparam int RECIP_PART_W = 6;
  localparam int RECIP_PARTS = 3;
  localparam int SUM_PART_PRODUCT_W = SUM_PART_W + RECIP_PART_W;
  localparam int SUM_PRODUCT_W = SUM_W + RECIP_W;
  localparam int AVERAGE_W = SUM_PRODUCT_W - RECIP_FRAC;
  localparam int LO_SUM_W = RATE_W + 1;
  localparam int WEIGHTED_W = EPOCH_COUNT_W + GAIN_W;
  localparam int WEIGHTED_HALF_W = EPOCH_COUNT_W + HALF_W;
  localparam int TRIPLE_UNIT_W = UNIT_W + 2;
  localparam int COMPARE_W = UNIT_W + 2;
  localparam int STEP_W = UNIT_W + 1;
  localparam int GROW_W = UNIT_W + 3;
  localparam int OFFSET_W = UNIT_W + 2;
  localparam int MULTIPLY_W = 34;
  localparam int SCALED_W = 2 * UNIT_W - SETPOINT_FRAC;
  localparam int TARGET_W = SCALED_W + 1;
  localparam int GAIN_PRODUCT_W = ERROR_W + GAIN_W + 1;
  localparam int PROPORTIONAL_W = GAIN_PRODUCT_W - GAIN_FRAC;
  localparam int INCREMENT_FULL_W = GAIN_PRODUCT_W - (GAIN_FRAC - INTEGRAL_FRAC);
  localparam int CONTROL_W = PROPORTIONAL_W + 1;
  localparam int INCREMENT_W = INTEGRAL_W + 2;
  localparam int INTEGRAL_SUM_W = INTEGRAL_W + 3;
  localparam int LAST = PI_LATENCY - 1;

  // Stages whose logic feeds each multiplier, and the multipliers' latencies
  localparam int ESTIMATE_STAGE = 4;
  localparam int MEAN_STAGE = 5;
  localparam int SNAP_STAGE = 8;
  localparam int MULTIPLY_LATENCY = 3;
  localparam int GAIN_STAGE = 9;
  localparam int GAIN_LATENCY = 4;

  // One XGEM header in units at each rate shift, and the idle allowance one unit above it
  localparam int HEADER_W = 3;
  localparam logic [HEADER_W-1:0] HEADER_AT_0 = HEADER_W'(header_units(VARIANT, 0));
  localparam logic [HEADER_W-1:0] HEADER_AT_1 = HEADER_W'(header_units(VARIANT, 1));
  localparam logic [HEADER_W-1:0] HEADER_AT_2 = HEADER_W'(header_units(VARIANT, 2));

  // Increment bounds, past which the clamped integral no longer changes
  localparam logic signed [INCREMENT_W-1:0] INCREMENT_MAX = INCREMENT_W'(1 << INTEGRAL_W);
  localparam logic signed [INCREMENT_W-1:0] INCREMENT_MIN = -INCREMENT_MAX;

  // Epoch and gain limits
  localparam logic [EPOCH_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [CAUTION_W-1:0] CAUTION_MAX = '1;
  localparam logic [GAIN_W-1:0] GAIN_UNIT = GAIN_W'(1 << GAIN_FRAC);
  localparam logic [EPOCH_COUNT_W-1:0] PROBE_BASE = EPOCH_COUNT_W'(2);
  localparam int FRESH_STEPS = 1;
  localparam logic [EPOCH_COUNT_W-1:0] LOW_SNAP_COUNT = EPOCH_COUNT_W'(2);
  localparam logic [CAUTION_W:0] PROBE_SHIFT_MAX = (CAUTION_W + 1)'(4);

  if (SUM_PARTS * SUM_PART_W != SUM_W) begin : g_sum_check
    $error("cq_pi_lane needs the sums in whole parts of %0d bits", SUM_PART_W);
  end

  if (ESTIMATE_STAGE + MULTIPLY_LATENCY != 7 || MEAN_STAGE + MULTIPLY_LATENCY != 8
      || SNAP_STAGE + MULTIPLY_LATENCY != 11 || GAIN_STAGE + GAIN_LATENCY != 13)
  begin : g_stage_check
    $error("cq_pi_lane multipliers do not fit the stages");
  end

  // Update cases; a plain reading becomes low in stage 5, once 4 x D is compared with 3 x E
  typedef enum logic [2:0] {
    CASE_PASS  = 3'd0,
    CASE_HELD  = 3'd1,
    CASE_FULL  = 3'd2,
    CASE_EPOCH = 3'd3,
    CASE_LOW   = 3'd4,
    CASE_PLAIN = 3'd5
  } update_case_e;

  // Reciprocal table
  typedef logic [RECIP_W-1:0] recip_table_t[2**FRAME_CNT_W];

  function automatic recip_table_t build_recip_table();
    recip_table_t table_value;
    for (int n = 0; n < 2 ** FRAME_CNT_W; n++) begin
      table_value[n] = recip(n);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = build_recip_table();

  // Product of seven bits of a sum and one half of a reciprocal
  typedef logic [SUM_PART_PRODUCT_W-1:0] sum_part_t;

  // Products of a half of F or As and a half of its factor
  typedef logic [FIXED_PART_W-1:0] fixed_part_t;
  typedef logic [ASSURED_PART_W-1:0] assured_part_t;

  // Saturated F + As
  function automatic logic [UNIT_W-1:0] saturated_lo(input logic [RATE_W-1:0] fixed_rate,
                                                     input logic [RATE_W-1:0] assured);
    logic [LO_SUM_W-1:0] sum;
    sum = LO_SUM_W'(fixed_rate) + LO_SUM_W'(assured);
    return (|sum[LO_SUM_W-1:UNIT_W]) ? '1 : sum[UNIT_W-1:0];
  endfunction

  // A weighted gain bounded at 1.0
  function automatic logic [GAIN_W-1:0] bounded_gain(input logic [WEIGHTED_W-1:0] weighted);
    return (weighted > WEIGHTED_W'(GAIN_UNIT)) ? GAIN_UNIT : weighted[GAIN_W-1:0];
  endfunction

  // An epoch is open while it counts fully used readings
  function automatic logic epoch_open(input logic [EPOCH_COUNT_W-1:0] count, input logic low);
    return (count != '0) && !low;
  endfunction

  // Pipeline payload, grouped by the stage that first sets each field
  typedef struct packed {
    logic                                  init;
    logic                                  update;
    logic                                  freeze;
    cq_pi_state_t                          pi;
    logic [UNIT_W-1:0]                     maximum;
    logic [SETPOINT_W-1:0]                 setpoint;
    logic [GAIN_W-1:0]                     kp;
    logic [GAIN_W-1:0]                     ki;
    logic [INTEGRAL_W-1:0]                 integral;
    logic [UNIT_W-1:0]                     demand;
    logic [SUM_W-1:0]                      gsum;
    logic [SUM_W-1:0]                      isum;
    logic [RECIP_W-1:0]                    recip_count;
    logic [UNIT_W-1:0]                     fixed_size;
    logic [RECIP_W-1:0]                    recip_interval;
    logic [UNIT_W-1:0]                     assured;
    logic [SCALE_W-1:0]                    scale;
    // stage 1
    fixed_part_t [3:0]                     fixed_part;
    assured_part_t [3:0]                   assured_part;
    sum_part_t [RECIP_PARTS*SUM_PARTS-1:0] gsum_part;
    sum_part_t [RECIP_PARTS*SUM_PARTS-1:0] isum_part;
    logic [EPOCH_COUNT_W-1:0]              count;
    logic [UNIT_W-1:0]                     recip_mean;
    logic [EPOCH_COUNT_W-1:0]              threshold;
    logic [TRIPLE_UNIT_W-1:0]              setpoint_triple;
    // stage 2
    logic [HEADER_W-1:0]                   header;
    logic [HEADER_W-1:0]                   allowance;
    logic [RATE_W-1:0]                     fixed_rate;
    logic [RATE_W-1:0]                     assured_full;
    logic [AVERAGE_W-1:0]                  received_full;
    logic [AVERAGE_W-1:0]                  idle_full;
    logic [1:0][WEIGHTED_HALF_W-1:0]       kp_weighted_half;
    logic [1:0][WEIGHTED_HALF_W-1:0]       ki_weighted_half;
    logic [GAIN_W-1:0]                     kp_single;
    logic [GAIN_W-1:0]                     ki_single;
    logic [TRIPLE_UNIT_W-1:0]              recip_triple;
    logic signed [OFFSET_W-1:0]            mean_less_recip;
    logic                                  probe_due;
    logic                                  probe_snap;
    logic                                  low_second;
    logic                                  low_threshold;
    // stage 3
    logic [WEIGHTED_W-1:0]                 kp_weighted;
    logic [WEIGHTED_W-1:0]                 ki_weighted;
    logic [UNIT_W-1:0]                     assured_scaled;
    logic [UNIT_W-1:0]                     received;
    logic [UNIT_W-1:0]                     idle;
    logic [UNIT_W-1:0]                     lo;
    update_case_e                          update_case;
    logic                                  first;
    // stage 4
    logic [UNIT_W-1:0]                     hi;
    logic [UNIT_W-1:0]                     estimate;
    logic [COMPARE_W-1:0]                  estimate_triple;
    logic [UNIT_W-1:0]                     rate;
    logic signed [STEP_W-1:0]              mean_step;
    logic [GAIN_W-1:0]                     kp_gain;
    logic [GAIN_W-1:0]                     ki_gain;
    // stage 5
    logic [RATE_W-1:0]                     estimate_rise;
    logic [RATE_W-1:0]                     floor;
    logic [UNIT_W-1:0]                     probe_held;
    // stage 6
    logic [UNIT_W-1:0]                     probe_fill;
    // stage 7
    logic signed [ERROR_W-1:0]             error_base;
    logic                                  probe_filled;
    // stage 8
    logic signed [ERROR_W-1:0]             error;
    logic [UNIT_W-1:0]                     mean;
    logic [UNIT_W-1:0]                     probe_base;
    // stage 9
    logic [UNIT_W-1:0]                     probe_demand;
    logic                                  low_snap;
    // stage 11
    logic [TARGET_W-1:0]                   target;
    // stage 12
    logic [UNIT_W-1:0]                     snap_demand;
    logic                                  rose;
    // stage 13
    logic signed [CONTROL_W-1:0]           control;
    logic signed [INCREMENT_W-1:0]         increment;
    // stage 14
    logic [UNIT_W-1:0]                     demand_control;
    logic [UNIT_W-1:0]                     demand_held;
    logic                                  integrate;
    logic signed [INTEGRAL_SUM_W-1:0]      integral_sum;
  } stage_t;

  logic [LAST:0] valid_r;
  stage_t stage_r[PI_LATENCY];
  stage_t stage_nxt[PI_LATENCY];

  // The fraction bits of the products are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  logic [FIXED_PRODUCT_W-1:0] fixed_product;
  logic [ASSURED_PRODUCT_W-1:0] assured_product;
  logic [SUM_PRODUCT_W-1:0] received_product;
  logic [SUM_PRODUCT_W-1:0] idle_product;
  logic [MULTIPLY_W-1:0] estimate_product;
  logic [MULTIPLY_W-1:0] mean_product;
  logic [MULTIPLY_W-1:0] snap_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [RECIP_PARTS*RECIP_PART_W-1:0] recip_parts;
  logic [EPOCH_COUNT_W-1:0] full_count;
  logic [CAUTION_W-1:0] threshold_steps;
  logic signed [OFFSET_W-1:0] mean_offset;
  logic [UNIT_W-1:0] mean_rate;
  logic signed [PROPORTIONAL_W-1:0] proportional;
  logic signed [INCREMENT_FULL_W-1:0] increment_full;
  logic [UNIT_W-1:0] held_source;
  logic [GROW_W-1:0] probe_grow;
  logic epoch_snap;
  logic pi_runs;
  logic snap;
  logic signed [INTEGRAL_SUM_W-1:0] candidate;
  logic signed [INTEGRAL_SUM_W-1:0] lo_wide;
  logic signed [INTEGRAL_SUM_W-1:0] hi_wide;

  always_comb begin
    // Register the inputs and their reciprocals
    // A state being initialized starts with every PI field at zero.
    stage_nxt[0] = '0;
    stage_nxt[0].init = i_init;
    stage_nxt[0].update = i_update;
    stage_nxt[0].freeze = i_freeze;
    stage_nxt[0].pi = i_init ? '0 : i_pi;
    stage_nxt[0].maximum = i_maximum;
    stage_nxt[0].setpoint = i_idle_setpoint;
    stage_nxt[0].kp = i_kp;
    stage_nxt[0].ki = i_ki;
    stage_nxt[0].integral = i_integral;
    stage_nxt[0].demand = i_demand;
    stage_nxt[0].gsum = i_gsum;
    stage_nxt[0].isum = i_isum;
    stage_nxt[0].recip_count = RECIP[i_count];
    stage_nxt[0].fixed_size = i_fixed_size;
    stage_nxt[0].recip_interval = RECIP[FRAME_CNT_W'(i_fixed_interval)+FRAME_CNT_W'(1)];
    stage_nxt[0].assured = i_assured;
    stage_nxt[0].scale = i_scale;

    // Start the products of F, As, G and I, find n = min(epoch_count + 1, 31), RECIP[n] and K
    stage_nxt[1] = stage_r[0];
    // Each half of F and As times each half of its factor, indexed {half, factor half}
    for (int half = 0; half < 2; half++) begin
      stage_nxt[1].fixed_part[2*half] = stage_r[0].fixed_size[half*HALF_W+:HALF_W] *
          stage_r[0].recip_interval[RECIP_LOW_W-1:0];
      stage_nxt[1].fixed_part[2*half+1] = FIXED_PART_W'(
          stage_r[0].fixed_size[half*HALF_W+:HALF_W] *
          stage_r[0].recip_interval[RECIP_W-1:RECIP_LOW_W]);
      stage_nxt[1].assured_part[2*half] = stage_r[0].assured[half*HALF_W+:HALF_W] *
          stage_r[0].scale[SCALE_LOW_W-1:0];
      stage_nxt[1].assured_part[2*half+1] = ASSURED_PART_W'(
          stage_r[0].assured[half*HALF_W+:HALF_W] * stage_r[0].scale[SCALE_W-1:SCALE_LOW_W]);
    end
    // Take each 7-bit third of the sums times each 6-bit third of the reciprocal
    // The products stay short because the reciprocal's fan-out to all 18 of them takes much of
    // the clock cycle.
    recip_parts = (RECIP_PARTS * RECIP_PART_W)'(stage_r[0].recip_count);
    for (int part = 0; part < SUM_PARTS; part++) begin
      for (int r = 0; r < RECIP_PARTS; r++) begin
        stage_nxt[1].gsum_part[RECIP_PARTS*part+r] = stage_r[0].gsum[part*SUM_PART_W+:SUM_PART_W] *
            recip_parts[r*RECIP_PART_W+:RECIP_PART_W];
        stage_nxt[1].isum_part[RECIP_PARTS*part+r] = stage_r[0].isum[part*SUM_PART_W+:SUM_PART_W] *
            recip_parts[r*RECIP_PART_W+:RECIP_PART_W];
      end
    end
    stage_nxt[1].count = (stage_r[0].pi.epoch_count == COUNT_MAX) ? COUNT_MAX
        : stage_r[0].pi.epoch_count + 1'b1;
    // RECIP[1] = 2^16 reads as 0 here, where the mean step takes D itself
    stage_nxt[1].recip_mean = RECIP[stage_nxt[1].count][UNIT_W-1:0];
    threshold_steps = stage_r[0].pi.caution;
    if (stage_r[0].pi.fresh) begin
      threshold_steps = (stage_r[0].pi.caution > CAUTION_W'(FRESH_STEPS)) ?
          stage_r[0].pi.caution - CAUTION_W'(FRESH_STEPS) : '0;
    end
    stage_nxt[1].threshold = PROBE_BASE << threshold_steps;
    stage_nxt[1].setpoint_triple = TRIPLE_UNIT_W'(stage_r[0].setpoint) +
        (TRIPLE_UNIT_W'(stage_r[0].setpoint) << 1);

    // Sum the partial products of F, As, G and I, weigh the gains, decide the probe and the snaps
    stage_nxt[2] = stage_r[1];

    // Take the header size at the ONU's rate shift, which arrives with the T-CONT in stage 1
    case (i_shift)
      2'd0: stage_nxt[2].header = HEADER_AT_0;
      2'd1: stage_nxt[2].header = HEADER_AT_1;
      default: stage_nxt[2].header = HEADER_AT_2;
    endcase
    stage_nxt[2].allowance = stage_nxt[2].header + 1'b1;
    fixed_product = '0;
    assured_product = '0;
    for (int half = 0; half < 2; half++) begin
      fixed_product = fixed_product +
          (FIXED_PRODUCT_W'(stage_r[1].fixed_part[2*half]) << (half * HALF_W)) +
          (FIXED_PRODUCT_W'(stage_r[1].fixed_part[2*half+1]) << (half * HALF_W + RECIP_LOW_W));
      assured_product = assured_product +
          (ASSURED_PRODUCT_W'(stage_r[1].assured_part[2*half]) << (half * HALF_W)) +
          (ASSURED_PRODUCT_W'(stage_r[1].assured_part[2*half+1]) << (half * HALF_W + SCALE_LOW_W));
    end
    received_product = '0;
    idle_product = '0;
    for (int part = 0; part < SUM_PARTS; part++) begin
      for (int r = 0; r < RECIP_PARTS; r++) begin
        received_product = received_product + (SUM_PRODUCT_W'(
            stage_r[1].gsum_part[RECIP_PARTS*part+r]) << (part * SUM_PART_W + r * RECIP_PART_W));
        idle_product = idle_product + (SUM_PRODUCT_W'(
            stage_r[1].isum_part[RECIP_PARTS*part+r]) << (part * SUM_PART_W + r * RECIP_PART_W));
      end
    end
    stage_nxt[2].fixed_rate = fixed_product[FIXED_PRODUCT_W-1-:RATE_W];
    stage_nxt[2].assured_full = assured_product[ASSURED_PRODUCT_W-1-:RATE_W];
    stage_nxt[2].received_full = received_product[SUM_PRODUCT_W-1:RECIP_FRAC];
    stage_nxt[2].idle_full = idle_product[SUM_PRODUCT_W-1:RECIP_FRAC];
    for (int half = 0; half < 2; half++) begin
      stage_nxt[2].kp_weighted_half[half] = stage_r[1].count * stage_r[1].kp[half*HALF_W+:HALF_W];
      stage_nxt[2].ki_weighted_half[half] = stage_r[1].count * stage_r[1].ki[half*HALF_W+:HALF_W];
    end
    stage_nxt[2].kp_single = (stage_r[1].kp > GAIN_UNIT) ? GAIN_UNIT : stage_r[1].kp;
    stage_nxt[2].ki_single = (stage_r[1].ki > GAIN_UNIT) ? GAIN_UNIT : stage_r[1].ki;
    stage_nxt[2].recip_triple = TRIPLE_UNIT_W'(stage_r[1].recip_mean) +
        (TRIPLE_UNIT_W'(stage_r[1].recip_mean) << 1);
    stage_nxt[2].mean_less_recip = $signed(OFFSET_W'(stage_r[1].pi.epoch_mean)) -
        $signed(OFFSET_W'(stage_r[1].recip_mean));
    // A fully used reading after a low run restarts the count at 1
    full_count = stage_r[1].pi.low ? EPOCH_COUNT_W'(1) : stage_r[1].count;
    stage_nxt[2].probe_due = stage_r[1].pi.probe | (full_count >= stage_r[1].threshold);
    stage_nxt[2].probe_snap = stage_r[1].pi.probe &
        (stage_r[1].count > stage_r[1].threshold + EPOCH_COUNT_W'(2));
    stage_nxt[2].low_second = stage_r[1].count >= LOW_SNAP_COUNT;
    stage_nxt[2].low_threshold = stage_r[1].count >= stage_r[1].threshold;

    // Saturate G, I, As and lo, sum the weighted gains, pick the update case but for a low reading
    // I <= H is compared on the unsaturated idle average, which is the same test.
    stage_nxt[3] = stage_r[2];
    stage_nxt[3].kp_weighted = WEIGHTED_W'(stage_r[2].kp_weighted_half[0]) +
        (WEIGHTED_W'(stage_r[2].kp_weighted_half[1]) << HALF_W);
    stage_nxt[3].ki_weighted = WEIGHTED_W'(stage_r[2].ki_weighted_half[0]) +
        (WEIGHTED_W'(stage_r[2].ki_weighted_half[1]) << HALF_W);
    stage_nxt[3].assured_scaled = stage_r[2].assured_full[UNIT_W] ? '1
        : stage_r[2].assured_full[UNIT_W-1:0];
    stage_nxt[3].received = (|stage_r[2].received_full[AVERAGE_W-1:UNIT_W]) ? '1
        : stage_r[2].received_full[UNIT_W-1:0];
    stage_nxt[3].idle = (|stage_r[2].idle_full[AVERAGE_W-1:UNIT_W]) ? '1
        : stage_r[2].idle_full[UNIT_W-1:0];
    stage_nxt[3].lo = saturated_lo(stage_r[2].fixed_rate, stage_r[2].assured_full);
    if (!stage_r[2].update) begin
      stage_nxt[3].update_case = CASE_PASS;
    end else if (stage_r[2].freeze || stage_r[2].received_full == '0) begin
      stage_nxt[3].update_case = CASE_HELD;
    end else if (stage_r[2].idle_full <= AVERAGE_W'(stage_r[2].header)) begin
      stage_nxt[3].update_case = CASE_FULL;
    end else if (epoch_open(stage_r[2].pi.epoch_count, stage_r[2].pi.low)) begin
      stage_nxt[3].update_case = CASE_EPOCH;
    end else begin
      stage_nxt[3].update_case = CASE_PLAIN;
    end
    stage_nxt[3].first = (stage_r[2].count == EPOCH_COUNT_W'(1)) |
        ((stage_nxt[3].update_case == CASE_FULL) & stage_r[2].pi.low);

    // Find hi and E, apply the init values, form D, D - epoch_mean and 3 x E, bound and pick the
    // gains
    stage_nxt[4] = stage_r[3];
    stage_nxt[4].hi = (stage_r[3].maximum > stage_r[3].lo) ? stage_r[3].maximum : stage_r[3].lo;
    stage_nxt[4].estimate = stage_r[3].integral[INTEGRAL_W-1:INTEGRAL_FRAC];
    if (stage_r[3].init) begin
      stage_nxt[4].integral = {stage_r[3].lo, INTEGRAL_FRAC'(0)};
      stage_nxt[4].demand   = stage_r[3].lo;
      stage_nxt[4].estimate = stage_r[3].lo;
    end
    stage_nxt[4].estimate_triple = COMPARE_W'(stage_nxt[4].estimate) +
        (COMPARE_W'(stage_nxt[4].estimate) << 1);
    stage_nxt[4].rate = stage_r[3].received - stage_r[3].idle;
    stage_nxt[4].mean_step = $signed(STEP_W'(stage_r[3].received)) -
        $signed(STEP_W'(stage_r[3].idle)) - $signed(STEP_W'(stage_r[3].pi.epoch_mean));
    if (stage_r[3].update_case == CASE_EPOCH) begin
      stage_nxt[4].kp_gain = bounded_gain(stage_r[3].kp_weighted);
      stage_nxt[4].ki_gain = bounded_gain(stage_r[3].ki_weighted);
    end else begin
      stage_nxt[4].kp_gain = stage_r[3].kp_single;
      stage_nxt[4].ki_gain = stage_r[3].ki_single;
    end

    // Take a low reading, 4 x D < 3 x E, from the plain case, form E + (E >> 2) and lo + A, clamp
    // the demand a probe holds
    stage_nxt[5] = stage_r[4];
    if (stage_r[4].update_case == CASE_PLAIN &&
        {stage_r[4].rate, 2'b00} < stage_r[4].estimate_triple) begin
      stage_nxt[5].update_case = CASE_LOW;
    end
    stage_nxt[5].estimate_rise = RATE_W'(stage_r[4].estimate) + RATE_W'(stage_r[4].estimate >> 2);
    stage_nxt[5].floor = RATE_W'(stage_r[4].lo) + RATE_W'(stage_r[4].allowance);
    if (stage_r[4].demand > stage_r[4].hi) begin
      stage_nxt[5].probe_held = stage_r[4].hi;
    end else if (stage_r[4].demand < stage_r[4].lo) begin
      stage_nxt[5].probe_held = stage_r[4].lo;
    end else begin
      stage_nxt[5].probe_held = stage_r[4].demand;
    end

    // Probe at once on a jump from the floor while Sidle x E and the mean step multiply, take the
    // held demand less 1/16, the least reading that fills a probe grant
    stage_nxt[6] = stage_r[5];
    stage_nxt[6].probe_fill = stage_r[5].probe_held - (stage_r[5].probe_held >> 4);
    if (RATE_W'(stage_r[5].estimate) <= stage_r[5].floor &&
        RATE_W'(stage_r[5].rate) > stage_r[5].estimate_rise + RATE_W'(stage_r[5].allowance)) begin
      stage_nxt[6].probe_due = 1'b1;
    end

    // Form ((Sidle x E) >> 12) + A - E, the idle error less the rate, test the fill of a probe
    stage_nxt[7] = stage_r[6];
    stage_nxt[7].probe_filled = stage_r[6].received >= stage_r[6].probe_fill;
    stage_nxt[7].error_base = $signed(ERROR_W'(estimate_product[SETPOINT_FRAC+:SCALED_W])) +
        $signed(ERROR_W'(stage_r[6].allowance)) - $signed(ERROR_W'(stage_r[6].estimate));

    // Finish the mean step and add the rate to the idle error, the epoch's mean or D, take
    // max(E, D) for a probe start
    stage_nxt[8] = stage_r[7];
    mean_rate = mean_product[RECIP_FRAC+:UNIT_W];
    stage_nxt[8].mean = stage_r[7].first ? stage_r[7].rate : mean_rate;
    stage_nxt[8].error = stage_r[7].error_base +
        $signed(ERROR_W'((stage_r[7].update_case == CASE_EPOCH) ? mean_rate : stage_r[7].rate));
    stage_nxt[8].probe_base = (stage_r[7].rate > stage_r[7].estimate) ? stage_r[7].rate
        : stage_r[7].estimate;

    // Size the probe grant, decide the low snap
    // A probe starts at max(E, D) times 8, 4 or 2 for caution 1 to 3, and hi at caution 0, and
    // doubles its held demand while its grants are filled, inside [lo, hi]. A low run whose mean
    // is still 0 waits for K readings before it snaps.
    stage_nxt[9] = stage_r[8];
    if (stage_r[8].pi.probe) begin
      probe_grow = GROW_W'(stage_r[8].probe_held) << 1;
    end else begin
      probe_grow = GROW_W'(stage_r[8].probe_base) <<
          (PROBE_SHIFT_MAX - {1'b0, stage_r[8].pi.caution});
    end
    if (stage_r[8].pi.probe && !stage_r[8].probe_filled) begin
      stage_nxt[9].probe_demand = stage_r[8].probe_held;
    end else if ((!stage_r[8].pi.probe && stage_r[8].pi.caution == '0) ||
                 probe_grow > GROW_W'(stage_r[8].hi)) begin
      stage_nxt[9].probe_demand = stage_r[8].hi;
    end else if (probe_grow < GROW_W'(stage_r[8].lo)) begin
      stage_nxt[9].probe_demand = stage_r[8].lo;
    end else begin
      stage_nxt[9].probe_demand = probe_grow[UNIT_W-1:0];
    end
    stage_nxt[9].low_snap = (stage_r[8].mean == '0) ? stage_r[8].low_threshold
        : stage_r[8].low_second;

    // Wait for Kpn x e and Kin x e, form the snap target T(epoch_mean) and clamp it
    stage_nxt[10] = stage_r[9];
    stage_nxt[11] = stage_r[10];
    stage_nxt[11].target = TARGET_W'(stage_r[10].mean) +
        TARGET_W'(snap_product[SETPOINT_FRAC+:SCALED_W]) + TARGET_W'(stage_r[10].allowance);
    stage_nxt[12] = stage_r[11];
    stage_nxt[12].rose = stage_r[11].target > TARGET_W'(stage_r[11].estimate_rise);
    if (stage_r[11].target > TARGET_W'(stage_r[11].hi)) begin
      stage_nxt[12].snap_demand = stage_r[11].hi;
    end else if (stage_r[11].target < TARGET_W'(stage_r[11].lo)) begin
      stage_nxt[12].snap_demand = stage_r[11].lo;
    end else begin
      stage_nxt[12].snap_demand = stage_r[11].target[UNIT_W-1:0];
    end

    // Form u = P + E, bound the increment
    stage_nxt[13] = stage_r[12];
    stage_nxt[13].control = CONTROL_W'(proportional) + $signed(CONTROL_W'(stage_r[12].estimate));
    if (increment_full > INCREMENT_FULL_W'(INCREMENT_MAX)) begin
      stage_nxt[13].increment = INCREMENT_MAX;
    end else if (increment_full < INCREMENT_FULL_W'(INCREMENT_MIN)) begin
      stage_nxt[13].increment = INCREMENT_MIN;
    end else begin
      stage_nxt[13].increment = increment_full[INCREMENT_W-1:0];
    end

    // Clamp u, decide whether to integrate, clamp the held demand
    stage_nxt[14] = stage_r[13];
    held_source   = stage_r[13].demand;
    if (stage_r[13].control > $signed(CONTROL_W'(stage_r[13].hi))) begin
      stage_nxt[14].demand_control = stage_r[13].hi;
      stage_nxt[14].integrate = stage_r[13].error < 0;
    end else if (stage_r[13].control < $signed(CONTROL_W'(stage_r[13].lo))) begin
      stage_nxt[14].demand_control = stage_r[13].lo;
      stage_nxt[14].integrate = stage_r[13].error > 0;
    end else begin
      stage_nxt[14].demand_control = stage_r[13].control[UNIT_W-1:0];
      stage_nxt[14].integrate = 1'b1;
    end
    if (held_source > stage_r[13].hi) begin
      stage_nxt[14].demand_held = stage_r[13].hi;
    end else if (held_source < stage_r[13].lo) begin
      stage_nxt[14].demand_held = stage_r[13].lo;
    end else begin
      stage_nxt[14].demand_held = held_source;
    end
    stage_nxt[14].integral_sum = $signed(INTEGRAL_SUM_W'(stage_r[13].integral)) +
        INTEGRAL_SUM_W'(stage_r[13].increment);

    // Clamp the integral, select the held, probe, snapped or PI results and the new PI fields
    stage_nxt[15] = stage_r[14];
    // A probe snaps when it outlasted K + 2 readings or its rate needs more than 5/4 of E
    epoch_snap = stage_r[14].probe_snap | (stage_r[14].pi.probe & stage_r[14].rose);
    snap = (stage_r[14].update_case == CASE_EPOCH && epoch_snap) ||
        (stage_r[14].update_case == CASE_LOW && stage_r[14].low_snap);
    pi_runs = !snap && (stage_r[14].update_case == CASE_EPOCH ||
        stage_r[14].update_case == CASE_LOW || stage_r[14].update_case == CASE_PLAIN);
    lo_wide = $signed(INTEGRAL_SUM_W'({stage_r[14].lo, INTEGRAL_FRAC'(0)}));
    hi_wide = $signed(INTEGRAL_SUM_W'({stage_r[14].hi, INTEGRAL_FRAC'(0)}));
    if (pi_runs && stage_r[14].integrate) begin
      candidate = stage_r[14].integral_sum;
    end else begin
      candidate = $signed(INTEGRAL_SUM_W'(stage_r[14].integral));
    end
    if (stage_r[14].update) begin
      if (candidate < lo_wide) begin
        stage_nxt[15].integral = {stage_r[14].lo, INTEGRAL_FRAC'(0)};
      end else if (candidate > hi_wide) begin
        stage_nxt[15].integral = {stage_r[14].hi, INTEGRAL_FRAC'(0)};
      end else begin
        stage_nxt[15].integral = candidate[INTEGRAL_W-1:0];
      end
      stage_nxt[15].demand = pi_runs ? stage_r[14].demand_control : stage_r[14].demand_held;
      if (snap) begin
        stage_nxt[15].integral = {stage_r[14].snap_demand, INTEGRAL_FRAC'(0)};
        stage_nxt[15].demand   = stage_r[14].snap_demand;
      end
    end
    case (stage_r[14].update_case)
      CASE_FULL: begin
        stage_nxt[15].pi.epoch_count = stage_r[14].pi.low ? EPOCH_COUNT_W'(1) : stage_r[14].count;
        stage_nxt[15].pi.epoch_mean = stage_r[14].mean;
        stage_nxt[15].pi.low = 1'b0;
        stage_nxt[15].pi.probe = stage_r[14].probe_due;
        if (stage_r[14].probe_due) begin
          stage_nxt[15].demand = stage_r[14].probe_demand;
        end
      end
      CASE_EPOCH: begin
        if (epoch_snap) begin
          stage_nxt[15].pi.fresh = 1'b1;
        end else begin
          if (stage_r[14].pi.probe && stage_r[14].pi.caution != CAUTION_MAX) begin
            stage_nxt[15].pi.caution = stage_r[14].pi.caution + 1'b1;
          end
          stage_nxt[15].pi.fresh = 1'b0;
        end
        stage_nxt[15].pi.probe = 1'b0;
        stage_nxt[15].pi.epoch_count = '0;
        stage_nxt[15].pi.epoch_mean = '0;
      end
      CASE_LOW: begin
        stage_nxt[15].pi.low = !stage_r[14].low_snap;
        stage_nxt[15].pi.epoch_count = stage_r[14].low_snap ? '0 : stage_r[14].count;
        stage_nxt[15].pi.epoch_mean = stage_r[14].low_snap ? '0 : stage_r[14].mean;
        // Raise caution on a low snap after a probe snap, which found no lasting rise
        if (stage_r[14].low_snap && stage_r[14].pi.fresh) begin
          if (stage_r[14].pi.caution != CAUTION_MAX) begin
            stage_nxt[15].pi.caution = stage_r[14].pi.caution + 1'b1;
          end
          stage_nxt[15].pi.fresh = 1'b0;
        end
      end
      CASE_PLAIN: begin
        stage_nxt[15].pi.low = 1'b0;
        stage_nxt[15].pi.epoch_count = '0;
        stage_nxt[15].pi.epoch_mean = '0;
      end
      default: ;
    endcase
  end

  // Multiply Sidle x E, the mean step (D - epoch_mean) x RECIP[n] with epoch_mean << 16 added,
  // and Sidle x epoch_mean
  // The step's 17-bit difference is taken as its low 16 bits less 2^16 when negative, so that
  // offset is folded into the added mean a stage ahead (mean_less_recip).
  assign mean_offset = stage_r[MEAN_STAGE-1].mean_step[STEP_W-1] ?
      stage_r[MEAN_STAGE-1].mean_less_recip
      : $signed(
      OFFSET_W'(stage_r[MEAN_STAGE-1].pi.epoch_mean)
  );

  cq_pi_multiply u_estimate_multiply (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stall       (i_stall),
      .i_valid       (valid_r[ESTIMATE_STAGE-1]),
      .i_multiplicand(stage_r[ESTIMATE_STAGE-1].setpoint),
      .i_triple      (stage_r[ESTIMATE_STAGE-1].setpoint_triple),
      .i_factor      (stage_nxt[ESTIMATE_STAGE].estimate),
      .i_offset      ('0),
      .o_product     (estimate_product)
  );

  cq_pi_multiply u_mean_multiply (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stall       (i_stall),
      .i_valid       (valid_r[MEAN_STAGE-1]),
      .i_multiplicand(stage_r[MEAN_STAGE-1].recip_mean),
      .i_triple      (stage_r[MEAN_STAGE-1].recip_triple),
      .i_factor      (stage_r[MEAN_STAGE-1].mean_step[UNIT_W-1:0]),
      .i_offset      (mean_offset),
      .o_product     (mean_product)
  );

  cq_pi_multiply u_snap_multiply (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stall       (i_stall),
      .i_valid       (valid_r[SNAP_STAGE-1]),
      .i_multiplicand(stage_r[SNAP_STAGE-1].setpoint),
      .i_triple      (stage_r[SNAP_STAGE-1].setpoint_triple),
      .i_factor      (stage_nxt[SNAP_STAGE].mean),
      .i_offset      ('0),
      .o_product     (snap_product)
  );

  // Multiply the error by the gains, Kpn x e and Kin x e, in stages 9 to 12
  cq_pi_gain_multiply u_gain_multiply (
      .i_clk         (i_clk),
      .i_stall       (i_stall),
      .i_rst_n       (i_rst_n),
      .i_valid       (valid_r[GAIN_STAGE-1]),
      .i_error       (stage_r[GAIN_STAGE-1].error),
      .i_kp          (stage_r[GAIN_STAGE-1].kp_gain),
      .i_ki          (stage_r[GAIN_STAGE-1].ki_gain),
      .o_proportional(proportional),
      .o_increment   (increment_full)
  );

  // Advance valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!i_stall) begin
      valid_r <= {valid_r[LAST-1:0], i_valid};
    end
  end

  // Advance the payload
  always_ff @(posedge i_clk) begin
    if (!i_stall) begin
      for (int stage = 0; stage < PI_LATENCY; stage++) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
  end

  assign o_valid = valid_r[LAST];
  assign o_integral = stage_r[LAST].integral;
  assign o_demand = stage_r[LAST].demand;
  assign o_pi = stage_r[LAST].pi;
  assign o_assured_scaled = stage_r[LAST].assured_scaled;
  assign o_lo = stage_r[LAST].lo;
  assign o_hi = stage_r[LAST].hi;

`ifndef SYNTHESIS
  function automatic logic between(input logic [UNIT_W-1:0] value, input logic [UNIT_W-1:0] a,
                                   input logic [UNIT_W-1:0] b);
    return (a <= b) ? (value >= a && value <= b) : (value >= b && value <= a);
  endfunction

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_stall, i_valid}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_init, i_update, i_freeze}
  ));

  // The idle units are part of the received units, so D = G - I never wraps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_isum <= i_gsum);

  // Bounds ordered, weighted gains at most 1.0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_lo <= o_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ESTIMATE_STAGE] |-> stage_r[ESTIMATE_STAGE].kp_gain <= GAIN_UNIT
      && stage_r[ESTIMATE_STAGE].ki_gain <= GAIN_UNIT);

  // The mean step lands between the old mean and the reading
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[SNAP_STAGE] |-> between(
      stage_r[SNAP_STAGE].mean, stage_r[SNAP_STAGE].pi.epoch_mean, stage_r[SNAP_STAGE].rate
  ));

  // Updated state inside the bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (stage_r[LAST].update || stage_r[LAST].init)
      |-> o_demand >= o_lo && o_demand <= o_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && stage_r[LAST].update
      |-> o_integral >= {o_lo, INTEGRAL_FRAC'(0)} && o_integral <= {o_hi, INTEGRAL_FRAC'(0)});

  // A probe starts at hi at caution 0, never lowers the held demand once on, and the end of an
  // epoch closes it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST-1] && stage_r[LAST-1].update_case == CASE_FULL && stage_r[LAST-1].probe_due
      && !stage_r[LAST-1].pi.probe && stage_r[LAST-1].pi.caution == '0
      |-> stage_nxt[LAST].demand == stage_r[LAST-1].hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST-1] && stage_r[LAST-1].update_case == CASE_FULL && stage_r[LAST-1].pi.probe
      |-> stage_nxt[LAST].demand >= stage_r[LAST-1].demand_held);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && stage_r[LAST].update_case == CASE_EPOCH |-> o_pi.epoch_count == '0
      && o_pi.epoch_mean == '0 && !o_pi.probe && !o_pi.low);
`endif

endmodule
