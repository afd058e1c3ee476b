// PI lane

module cq_pi_lane
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    localparam int INTERVAL_W = 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_stall,
    input  logic                         i_valid,
    input  logic                         i_init,
    input  logic                         i_update,
    input  logic                         i_freeze,
    input  logic       [        OBS_W:0] i_gsum,
    input  logic       [        OBS_W:0] i_isum,
    input  logic       [FRAME_CNT_W-1:0] i_count,
    input  logic       [     UNIT_W-1:0] i_fixed_size,
    input  logic       [ INTERVAL_W-1:0] i_fixed_interval,
    input  logic       [     UNIT_W-1:0] i_assured,
    input  logic       [     UNIT_W-1:0] i_maximum,
    input  logic       [    SCALE_W-1:0] i_scale,
    input  logic       [ SETPOINT_W-1:0] i_idle_setpoint,
    input  logic       [ SETPOINT_W-1:0] i_saturation_setpoint,
    input  logic       [     GAIN_W-1:0] i_kp,
    input  logic       [     GAIN_W-1:0] i_ki,
    input  logic       [ INTEGRAL_W-1:0] i_integral,
    input  logic       [     UNIT_W-1:0] i_demand,
    input  logic       [    CLIMB_W-1:0] i_climb,
    input  cq_settle_t                   i_settle,
    input  logic       [    SHIFT_W-1:0] i_shift,
    output logic                         o_valid,
    output logic       [ INTEGRAL_W-1:0] o_integral,
    output logic       [     UNIT_W-1:0] o_demand,
    output logic       [    CLIMB_W-1:0] o_climb,
    output cq_settle_t                   o_settle,
    output logic       [     UNIT_W-1:0] o_assured_scaled,
    output logic       [     UNIT_W-1:0] o_lo,
    output logic       [     UNIT_W-1:0] o_hi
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
  localparam int SUM_PART_PRODUCT_W = SUM_PART_W + RECIP_LOW_W;
  localparam int SUM_PRODUCT_W = SUM_W + RECIP_W;
  localparam int AVERAGE_W = SUM_PRODUCT_W - RECIP_FRAC;
  localparam int LO_SUM_W = RATE_W + 1;
  localparam int DIGIT_W = 2;
  localparam int FACTOR_DIGITS = UNIT_W / DIGIT_W;
  localparam int FACTOR_DIGITS_PER_HALF = FACTOR_DIGITS / 2;
  localparam int TARGET_PART_W = SETPOINT_W + DIGIT_W;
  localparam int TARGET_HALF_W = SETPOINT_W + HALF_W;
  localparam int TARGET_PRODUCT_W = SETPOINT_W + UNIT_W;
  localparam int TARGET_W = TARGET_PRODUCT_W - SETPOINT_FRAC;
  localparam int IDLE_LESS_W = UNIT_W + 1;
  localparam int SNAP_W = TARGET_W + 1;
  localparam int BOOST_STEP = 3;
  localparam int BOOST_W = TARGET_W + 2 * BOOST_STEP;
  localparam int TRIPLE_W = ERROR_W + 2;
  localparam int DIGITS = GAIN_W / DIGIT_W;
  localparam int DIGITS_PER_HALF = DIGITS / 2;
  localparam int GAIN_PART_W = ERROR_W + DIGIT_W + 1;
  localparam int GAIN_HALF_W = ERROR_W + HALF_W + 1;
  localparam int GAIN_PRODUCT_W = ERROR_W + GAIN_W + 1;
  localparam int GAIN_LOWER_W = 16;
  localparam int GAIN_UPPER_W = GAIN_HALF_W - GAIN_LOWER_W;
  localparam int PROPORTIONAL_W = GAIN_PRODUCT_W - GAIN_FRAC;
  localparam int INCREMENT_FULL_W = GAIN_PRODUCT_W - (GAIN_FRAC - INTEGRAL_FRAC);
  localparam int CONTROL_W = PROPORTIONAL_W + 1;
  localparam int INCREMENT_W = INTEGRAL_W + 2;
  localparam int INTEGRAL_SUM_W = INTEGRAL_W + 3;
  localparam int LAST = PI_LATENCY - 1;

  // One XGEM header in units at each rate shift, and the idle allowance one unit above it
  localparam int HEADER_W = 3;
  localparam logic [HEADER_W-1:0] HEADER_AT_0 = HEADER_W'(header_units(VARIANT, 0));
  localparam logic [HEADER_W-1:0] HEADER_AT_1 = HEADER_W'(header_units(VARIANT, 1));
  localparam logic [HEADER_W-1:0] HEADER_AT_2 = HEADER_W'(header_units(VARIANT, 2));

  // Increment bounds, past which the clamped integral no longer changes
  localparam logic signed [INCREMENT_W-1:0] INCREMENT_MAX = INCREMENT_W'(1 << INTEGRAL_W);
  localparam logic signed [INCREMENT_W-1:0] INCREMENT_MIN = -INCREMENT_MAX;

  // Largest boosted error, the top of the signed error range
  localparam logic [BOOST_W-1:0] BOOST_MAX = BOOST_W'((1 << (ERROR_W - 1)) - 1);
  localparam logic [CLIMB_W-1:0] CLIMB_MAX = CLIMB_W'(2);

  // Settle after an update that skips its observation
  function automatic cq_settle_t settle_stepped(input cq_settle_t settle);
    case (settle)
      SETTLE_FIRST: return SETTLE_DUE;
      SETTLE_SECOND: return SETTLE_NONE;
      default: return settle;
    endcase
  endfunction

  if (DIGITS_PER_HALF != 4 || GAIN_LOWER_W + GAIN_UPPER_W + HALF_W != GAIN_PRODUCT_W)
  begin : g_gain_check
    $error("cq_pi_lane sums a gain half as four digits in two carry-save steps");
  end

  if (SUM_PARTS * SUM_PART_W != SUM_W) begin : g_sum_check
    $error("cq_pi_lane needs the sums in whole parts of %0d bits", SUM_PART_W);
  end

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

  // Products of the setpoint and two bits, and eight bits, of G or D
  typedef logic [TARGET_PART_W-1:0] target_part_t;
  typedef logic [TARGET_HALF_W-1:0] target_half_t;

  // Products of the error and two bits, and eight bits, of a gain
  typedef logic signed [GAIN_PART_W-1:0] gain_part_t;
  typedef logic signed [GAIN_HALF_W-1:0] gain_half_t;

  // Error times one digit of a gain, from the error and its triple
  function automatic gain_part_t digit_product(input logic signed [ERROR_W-1:0] error,
                                               input logic signed [TRIPLE_W-1:0] triple,
                                               input logic [DIGIT_W-1:0] digit);
    case (digit)
      2'd0: return '0;
      2'd1: return GAIN_PART_W'(error);
      2'd2: return GAIN_PART_W'(error) <<< 1;
      default: return GAIN_PART_W'(triple);
    endcase
  endfunction

  // Sum of two words of a gain product, modulo 2^33
  // A 33-bit carry chain is too long for the clock cycle, so the lower 16 bits and the upper 17
  // bits are added apart, the upper part for both carries in, and the lower carry picks one.
  function automatic logic [GAIN_HALF_W-1:0] split_sum(input logic [GAIN_HALF_W-1:0] a,
                                                       input logic [GAIN_HALF_W-1:0] b);
    logic [  GAIN_LOWER_W:0] lower;
    logic [GAIN_UPPER_W-1:0] upper_plain;
    // The low bit of the carried sum only brings the carry in
    // verilator lint_off UNUSEDSIGNAL
    logic [  GAIN_UPPER_W:0] upper_carried;
    // verilator lint_on UNUSEDSIGNAL
    lower = {1'b0, a[GAIN_LOWER_W-1:0]} + {1'b0, b[GAIN_LOWER_W-1:0]};
    upper_plain = a[GAIN_HALF_W-1-:GAIN_UPPER_W] + b[GAIN_HALF_W-1-:GAIN_UPPER_W];
    upper_carried = {a[GAIN_HALF_W-1-:GAIN_UPPER_W], 1'b1} + {b[GAIN_HALF_W-1-:GAIN_UPPER_W], 1'b1};
    return {
      lower[GAIN_LOWER_W] ? upper_carried[GAIN_UPPER_W:1] : upper_plain, lower[GAIN_LOWER_W-1:0]
    };
  endfunction

  // Sum of the four digit products of a gain half, each at its digit's weight
  // Two carry-save steps take the four words to two, so one split sum remains.
  function automatic logic [GAIN_HALF_W-1:0] half_sum(
      input gain_part_t [DIGITS_PER_HALF-1:0] parts);
    logic [GAIN_HALF_W-1:0] term[DIGITS_PER_HALF];
    logic [GAIN_HALF_W-1:0] sum_first;
    logic [GAIN_HALF_W-1:0] carry_first;
    logic [GAIN_HALF_W-1:0] sum_second;
    logic [GAIN_HALF_W-1:0] carry_second;
    for (int d = 0; d < DIGITS_PER_HALF; d++) begin
      term[d] = GAIN_HALF_W'(parts[d]) << (d * DIGIT_W);
    end
    sum_first = term[0] ^ term[1] ^ term[2];
    carry_first = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum_second = sum_first ^ carry_first ^ term[3];
    carry_second = ((sum_first & carry_first) | (sum_first & term[3]) | (carry_first & term[3]))
        << 1;
    return split_sum(sum_second, carry_second);
  endfunction

  // Pipeline payload, grouped by the stage that first sets each field
  typedef struct packed {
    logic                               init;
    logic                               update;
    logic                               freeze;
    logic [CLIMB_W-1:0]                 climb;
    cq_settle_t                         settle;
    logic [UNIT_W-1:0]                  maximum;
    logic [SETPOINT_W-1:0]              idle_setpoint;
    logic [SETPOINT_W-1:0]              saturation_setpoint;
    logic [GAIN_W-1:0]                  kp;
    logic [GAIN_W-1:0]                  ki;
    logic [INTEGRAL_W-1:0]              integral;
    logic [UNIT_W-1:0]                  demand;
    logic [SUM_W-1:0]                   gsum;
    logic [SUM_W-1:0]                   isum;
    logic [RECIP_W-1:0]                 recip_count;
    logic [UNIT_W-1:0]                  fixed_size;
    logic [RECIP_W-1:0]                 recip_interval;
    logic [UNIT_W-1:0]                  assured;
    logic [SCALE_W-1:0]                 scale;
    // stage 1
    fixed_part_t [3:0]                  fixed_part;
    assured_part_t [3:0]                assured_part;
    sum_part_t [2*SUM_PARTS-1:0]        gsum_part;
    sum_part_t [2*SUM_PARTS-1:0]        isum_part;
    // stage 2
    logic [HEADER_W-1:0]                header;
    logic [HEADER_W-1:0]                allowance;
    logic [RATE_W-1:0]                  fixed_rate;
    logic [RATE_W-1:0]                  assured_full;
    logic [AVERAGE_W-1:0]               received_full;
    logic [AVERAGE_W-1:0]               idle_full;
    // stage 3
    logic [LO_SUM_W-1:0]                lo_sum;
    logic [UNIT_W-1:0]                  assured_scaled;
    logic [UNIT_W-1:0]                  received;
    logic [UNIT_W-1:0]                  idle;
    logic [SETPOINT_W-1:0]              setpoint;
    logic                               hold;
    logic                               boost;
    logic                               snap;
    logic [CLIMB_W-1:0]                 climb_next;
    cq_settle_t                         settle_next;
    // stage 4
    logic [UNIT_W-1:0]                  lo;
    logic [UNIT_W-1:0]                  rate;
    logic [UNIT_W-1:0]                  factor;
    logic signed [IDLE_LESS_W-1:0]      idle_less;
    // stage 5
    logic [UNIT_W-1:0]                  hi;
    target_part_t [FACTOR_DIGITS-1:0]   target_part;
    // stage 6
    target_half_t [1:0]                 target_half;
    // stage 7
    logic [TARGET_W-1:0]                target;
    // stage 8
    logic signed [ERROR_W-1:0]          error;
    logic [SNAP_W-1:0]                  snap_sum;
    // stage 9
    logic [UNIT_W-1:0]                  snap_demand;
    logic signed [TRIPLE_W-1:0]         error_triple;
    // stage 10
    gain_part_t [DIGITS-1:0]            kp_part;
    gain_part_t [DIGITS-1:0]            ki_part;
    // stage 11
    gain_half_t [1:0]                   kp_half;
    gain_half_t [1:0]                   ki_half;
    // stage 12
    logic signed [PROPORTIONAL_W-1:0]   proportional;
    logic signed [INCREMENT_FULL_W-1:0] increment_full;
    // stage 13
    logic signed [CONTROL_W-1:0]        control;
    logic signed [INCREMENT_W-1:0]      increment;
    // stage 14
    logic [UNIT_W-1:0]                  demand_control;
    logic [UNIT_W-1:0]                  demand_held;
    logic                               integrate;
    logic signed [INTEGRAL_SUM_W-1:0]   integral_sum;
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
  logic [TARGET_PRODUCT_W-1:0] target_product;
  logic signed [GAIN_PRODUCT_W-1:0] kp_product;
  logic signed [GAIN_PRODUCT_W-1:0] ki_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [BOOST_W-1:0] boosted;
  logic signed [ERROR_W-1:0] idle_error;
  logic signed [INTEGRAL_SUM_W-1:0] candidate;
  logic signed [INTEGRAL_SUM_W-1:0] lo_wide;
  logic signed [INTEGRAL_SUM_W-1:0] hi_wide;

  always_comb begin
    // Register the inputs and their reciprocals
    // A state being initialized starts with no climb and no settle.
    stage_nxt[0] = '0;
    stage_nxt[0].init = i_init;
    stage_nxt[0].update = i_update;
    stage_nxt[0].freeze = i_freeze;
    stage_nxt[0].climb = i_init ? '0 : i_climb;
    stage_nxt[0].settle = i_init ? SETTLE_NONE : i_settle;
    stage_nxt[0].maximum = i_maximum;
    stage_nxt[0].idle_setpoint = i_idle_setpoint;
    stage_nxt[0].saturation_setpoint = i_saturation_setpoint;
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

    // Start the products of F, As, G and I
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
    // Thirds of G and I times each half of the reciprocal keep each product short enough for
    // the clock
    for (int part = 0; part < SUM_PARTS; part++) begin
      stage_nxt[1].gsum_part[2*part] = stage_r[0].gsum[part*SUM_PART_W+:SUM_PART_W] *
          stage_r[0].recip_count[RECIP_LOW_W-1:0];
      stage_nxt[1].gsum_part[2*part+1] = SUM_PART_PRODUCT_W'(
          stage_r[0].gsum[part*SUM_PART_W+:SUM_PART_W] *
          stage_r[0].recip_count[RECIP_W-1:RECIP_LOW_W]);
      stage_nxt[1].isum_part[2*part] = stage_r[0].isum[part*SUM_PART_W+:SUM_PART_W] *
          stage_r[0].recip_count[RECIP_LOW_W-1:0];
      stage_nxt[1].isum_part[2*part+1] = SUM_PART_PRODUCT_W'(
          stage_r[0].isum[part*SUM_PART_W+:SUM_PART_W] *
          stage_r[0].recip_count[RECIP_W-1:RECIP_LOW_W]);
    end

    // Sum the partial products of F, As, G and I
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
      received_product = received_product +
          (SUM_PRODUCT_W'(stage_r[1].gsum_part[2*part]) << (part * SUM_PART_W)) +
          (SUM_PRODUCT_W'(stage_r[1].gsum_part[2*part+1]) << (part * SUM_PART_W + RECIP_LOW_W));
      idle_product = idle_product +
          (SUM_PRODUCT_W'(stage_r[1].isum_part[2*part]) << (part * SUM_PART_W)) +
          (SUM_PRODUCT_W'(stage_r[1].isum_part[2*part+1]) << (part * SUM_PART_W + RECIP_LOW_W));
    end
    stage_nxt[2].fixed_rate = fixed_product[FIXED_PRODUCT_W-1-:RATE_W];
    stage_nxt[2].assured_full = assured_product[ASSURED_PRODUCT_W-1-:RATE_W];
    stage_nxt[2].received_full = received_product[SUM_PRODUCT_W-1:RECIP_FRAC];
    stage_nxt[2].idle_full = idle_product[SUM_PRODUCT_W-1:RECIP_FRAC];

    // Saturate G and I, pick the setpoint and the update case
    stage_nxt[3] = stage_r[2];
    stage_nxt[3].lo_sum = LO_SUM_W'(stage_r[2].fixed_rate) + LO_SUM_W'(stage_r[2].assured_full);
    stage_nxt[3].assured_scaled = stage_r[2].assured_full[UNIT_W] ? '1
        : stage_r[2].assured_full[UNIT_W-1:0];
    stage_nxt[3].received = (|stage_r[2].received_full[AVERAGE_W-1:UNIT_W]) ? '1
        : stage_r[2].received_full[UNIT_W-1:0];
    stage_nxt[3].idle = (|stage_r[2].idle_full[AVERAGE_W-1:UNIT_W]) ? '1
        : stage_r[2].idle_full[UNIT_W-1:0];
    stage_nxt[3].setpoint = (stage_r[2].idle_full == '0 && stage_r[2].climb != '0) ?
        stage_r[2].saturation_setpoint : stage_r[2].idle_setpoint;
    stage_nxt[3].hold = 1'b0;
    stage_nxt[3].boost = 1'b0;
    stage_nxt[3].snap = 1'b0;
    stage_nxt[3].climb_next = stage_r[2].climb;
    stage_nxt[3].settle_next = stage_r[2].settle;
    if (stage_r[2].update) begin
      if (stage_r[2].freeze || stage_r[2].received_full == '0) begin
        stage_nxt[3].hold = 1'b1;
        stage_nxt[3].settle_next = settle_stepped(stage_r[2].settle);
      end else if (stage_r[2].settle == SETTLE_FIRST || stage_r[2].settle == SETTLE_SECOND) begin
        stage_nxt[3].hold = 1'b1;
        stage_nxt[3].climb_next = '0;
        stage_nxt[3].settle_next = settle_stepped(stage_r[2].settle);
      end else if (stage_r[2].idle_full == '0 && stage_r[2].climb != '0) begin
        stage_nxt[3].boost = 1'b1;
        stage_nxt[3].climb_next = CLIMB_MAX;
        stage_nxt[3].settle_next = SETTLE_NONE;
      end else if (stage_r[2].idle_full == '0) begin
        // Take a single fully used reading as SDU jitter, the plain PI with no idle
        stage_nxt[3].climb_next  = CLIMB_W'(1);
        stage_nxt[3].settle_next = SETTLE_NONE;
      end else if (stage_r[2].idle_full <= AVERAGE_W'(stage_r[2].header)) begin
        // Idle of at most one header pads a backlogged allocation, so hold it during a climb
        stage_nxt[3].hold = stage_r[2].climb != '0;
        stage_nxt[3].settle_next = SETTLE_NONE;
      end else if (stage_r[2].climb != '0 || stage_r[2].settle == SETTLE_DUE) begin
        stage_nxt[3].snap = 1'b1;
        stage_nxt[3].climb_next = '0;
        stage_nxt[3].settle_next = (stage_r[2].climb != '0) ? SETTLE_FIRST : SETTLE_SECOND;
      end else begin
        stage_nxt[3].climb_next  = '0;
        stage_nxt[3].settle_next = SETTLE_NONE;
      end
    end

    // Saturate lo, form D = G - I and I - A, pick the setpoint's factor
    // The snap multiplies the idle setpoint by D and every other case by G, so one multiplier
    // serves both once its factor is chosen here, a stage ahead.
    stage_nxt[4] = stage_r[3];
    stage_nxt[4].lo = (|stage_r[3].lo_sum[LO_SUM_W-1:UNIT_W]) ? '1 : stage_r[3].lo_sum[UNIT_W-1:0];
    stage_nxt[4].rate = stage_r[3].received - stage_r[3].idle;
    stage_nxt[4].factor = stage_r[3].snap ? stage_nxt[4].rate : stage_r[3].received;
    stage_nxt[4].idle_less = $signed({1'b0, stage_r[3].idle}) - IDLE_LESS_W'(stage_r[3].allowance);

    // Find hi, apply the init values, start s x G or s x D two bits of the factor at a time
    stage_nxt[5] = stage_r[4];
    stage_nxt[5].hi = (stage_r[4].maximum > stage_r[4].lo) ? stage_r[4].maximum : stage_r[4].lo;
    if (stage_r[4].init) begin
      stage_nxt[5].integral = {stage_r[4].lo, INTEGRAL_FRAC'(0)};
      stage_nxt[5].demand   = stage_r[4].lo;
    end
    for (int d = 0; d < FACTOR_DIGITS; d++) begin
      stage_nxt[5].target_part[d] = stage_r[4].setpoint * stage_r[4].factor[d*DIGIT_W+:DIGIT_W];
    end

    // Sum the digits of each factor half
    stage_nxt[6] = stage_r[5];
    for (int half = 0; half < 2; half++) begin
      stage_nxt[6].target_half[half] = '0;
      for (int d = 0; d < FACTOR_DIGITS_PER_HALF; d++) begin
        stage_nxt[6].target_half[half] = stage_nxt[6].target_half[half] +
            (TARGET_HALF_W'(stage_r[5].target_part[half*FACTOR_DIGITS_PER_HALF+d]) << (d * DIGIT_W));
      end
    end

    // Finish s x G or s x D
    stage_nxt[7] = stage_r[6];
    target_product = TARGET_PRODUCT_W'(stage_r[6].target_half[0]) +
        (TARGET_PRODUCT_W'(stage_r[6].target_half[1]) << HALF_W);
    stage_nxt[7].target = target_product[TARGET_PRODUCT_W-1:SETPOINT_FRAC];

    // Form the boosted or the idle error and the snap grant D + ((s x D) >> 12) + A
    // A boost reads no idle units, so its error is s x G alone and the shift takes the unsigned
    // target. Only a climb of one or two boosts.
    stage_nxt[8] = stage_r[7];
    if (stage_r[7].climb[1]) begin
      boosted = BOOST_W'(stage_r[7].target) << (2 * BOOST_STEP);
    end else begin
      boosted = BOOST_W'(stage_r[7].target) << BOOST_STEP;
    end
    idle_error = $signed(ERROR_W'(stage_r[7].target)) - ERROR_W'(stage_r[7].idle_less);
    if (stage_r[7].boost) begin
      stage_nxt[8].error = (boosted > BOOST_MAX) ? BOOST_MAX[ERROR_W-1:0] : boosted[ERROR_W-1:0];
    end else begin
      stage_nxt[8].error = idle_error;
    end
    stage_nxt[8].snap_sum = SNAP_W'(stage_r[7].rate) + SNAP_W'(stage_r[7].target) +
        SNAP_W'(stage_r[7].allowance);

    // Clamp the snap grant, triple the error
    stage_nxt[9] = stage_r[8];
    if (stage_r[8].snap_sum > SNAP_W'(stage_r[8].hi)) begin
      stage_nxt[9].snap_demand = stage_r[8].hi;
    end else if (stage_r[8].snap_sum < SNAP_W'(stage_r[8].lo)) begin
      stage_nxt[9].snap_demand = stage_r[8].lo;
    end else begin
      stage_nxt[9].snap_demand = stage_r[8].snap_sum[UNIT_W-1:0];
    end
    stage_nxt[9].error_triple = TRIPLE_W'(stage_r[8].error) + (TRIPLE_W'(stage_r[8].error) <<< 1);

    // Start Kp x e and Ki x e, two bits of each gain at a time
    // The error's multiples by a digit are selected, so no add remains in this stage.
    stage_nxt[10] = stage_r[9];
    for (int d = 0; d < DIGITS; d++) begin
      stage_nxt[10].kp_part[d] = digit_product(stage_r[9].error, stage_r[9].error_triple,
                                               stage_r[9].kp[d*DIGIT_W+:DIGIT_W]);
      stage_nxt[10].ki_part[d] = digit_product(stage_r[9].error, stage_r[9].error_triple,
                                               stage_r[9].ki[d*DIGIT_W+:DIGIT_W]);
    end

    // Sum the digits of each gain half
    stage_nxt[11] = stage_r[10];
    for (int half = 0; half < 2; half++) begin
      stage_nxt[11].kp_half[half] =
          half_sum(stage_r[10].kp_part[half*DIGITS_PER_HALF+:DIGITS_PER_HALF]);
      stage_nxt[11].ki_half[half] =
          half_sum(stage_r[10].ki_part[half*DIGITS_PER_HALF+:DIGITS_PER_HALF]);
    end

    // Finish Kp x e and Ki x e, the lower half's eight low bits passing straight through
    stage_nxt[12] = stage_r[11];
    kp_product = {
      split_sum(GAIN_HALF_W'($signed(stage_r[11].kp_half[0]) >>> HALF_W), stage_r[11].kp_half[1]),
      stage_r[11].kp_half[0][HALF_W-1:0]
    };
    ki_product = {
      split_sum(GAIN_HALF_W'($signed(stage_r[11].ki_half[0]) >>> HALF_W), stage_r[11].ki_half[1]),
      stage_r[11].ki_half[0][HALF_W-1:0]
    };
    stage_nxt[12].proportional = kp_product[GAIN_PRODUCT_W-1:GAIN_FRAC];
    stage_nxt[12].increment_full = ki_product[GAIN_PRODUCT_W-1:GAIN_FRAC-INTEGRAL_FRAC];

    // Form u, bound the increment
    stage_nxt[13] = stage_r[12];
    stage_nxt[13].control = CONTROL_W'(stage_r[12].proportional) +
        $signed(CONTROL_W'(stage_r[12].integral[INTEGRAL_W-1:INTEGRAL_FRAC]));
    if (stage_r[12].increment_full > INCREMENT_FULL_W'(INCREMENT_MAX)) begin
      stage_nxt[13].increment = INCREMENT_MAX;
    end else if (stage_r[12].increment_full < INCREMENT_FULL_W'(INCREMENT_MIN)) begin
      stage_nxt[13].increment = INCREMENT_MIN;
    end else begin
      stage_nxt[13].increment = stage_r[12].increment_full[INCREMENT_W-1:0];
    end

    // Clamp u, decide whether to integrate
    stage_nxt[14] = stage_r[13];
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
    if (stage_r[13].demand > stage_r[13].hi) begin
      stage_nxt[14].demand_held = stage_r[13].hi;
    end else if (stage_r[13].demand < stage_r[13].lo) begin
      stage_nxt[14].demand_held = stage_r[13].lo;
    end else begin
      stage_nxt[14].demand_held = stage_r[13].demand;
    end
    stage_nxt[14].integral_sum = $signed(INTEGRAL_SUM_W'(stage_r[13].integral)) +
        INTEGRAL_SUM_W'(stage_r[13].increment);

    // Clamp the integral, select the results
    stage_nxt[15] = stage_r[14];
    lo_wide = $signed(INTEGRAL_SUM_W'({stage_r[14].lo, INTEGRAL_FRAC'(0)}));
    hi_wide = $signed(INTEGRAL_SUM_W'({stage_r[14].hi, INTEGRAL_FRAC'(0)}));
    if (!stage_r[14].hold && stage_r[14].integrate) begin
      candidate = stage_r[14].integral_sum;
    end else begin
      candidate = $signed(INTEGRAL_SUM_W'(stage_r[14].integral));
    end
    stage_nxt[15].climb  = stage_r[14].climb_next;
    stage_nxt[15].settle = stage_r[14].settle_next;
    if (stage_r[14].update) begin
      if (candidate < lo_wide) begin
        stage_nxt[15].integral = {stage_r[14].lo, INTEGRAL_FRAC'(0)};
      end else if (candidate > hi_wide) begin
        stage_nxt[15].integral = {stage_r[14].hi, INTEGRAL_FRAC'(0)};
      end else begin
        stage_nxt[15].integral = candidate[INTEGRAL_W-1:0];
      end
      stage_nxt[15].demand = stage_r[14].hold ? stage_r[14].demand_held
          : stage_r[14].demand_control;
      if (stage_r[14].snap) begin
        stage_nxt[15].integral = {stage_r[14].snap_demand, INTEGRAL_FRAC'(0)};
        stage_nxt[15].demand   = stage_r[14].snap_demand;
      end
    end
  end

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
  assign o_climb = stage_r[LAST].climb;
  assign o_settle = stage_r[LAST].settle;
  assign o_assured_scaled = stage_r[LAST].assured_scaled;
  assign o_lo = stage_r[LAST].lo;
  assign o_hi = stage_r[LAST].hi;

`ifndef SYNTHESIS
  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_stall, i_valid}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_init, i_update, i_freeze}
  ));

  // A state holds a climb of at most two and none while it settles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_init |-> i_climb <= CLIMB_MAX && (i_settle == SETTLE_NONE || i_climb == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_climb <= CLIMB_MAX && (o_settle == SETTLE_NONE || o_climb == '0));

  // The idle units are part of the received units, so D = G - I never wraps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_isum <= i_gsum);

  // Bounds ordered
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_lo <= o_hi);

  // Updated state inside the bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (stage_r[LAST].update || stage_r[LAST].init)
      |-> o_demand >= o_lo && o_demand <= o_hi);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && stage_r[LAST].update
      |-> o_integral >= {o_lo, INTEGRAL_FRAC'(0)} && o_integral <= {o_hi, INTEGRAL_FRAC'(0)});
`endif

endmodule
