// Casiquiare-DBA types and constants

package cq_pkg;

  // Variants
  localparam int VARIANT_XGS = 0;
  localparam int VARIANT_GPON = 1;
  localparam int VARIANT_50G = 2;

  // Full-size bounds, used for field widths at the ports and registers
  localparam int MAX_PORTS = 16;
  localparam int PORT_W = 4;
  localparam int LOCAL_W = 10;
  localparam int ONU_W = 8;
  localparam int TCONT_W = 13;
  localparam int ALLOC_ID_W = 14;
  localparam int UNIT_W = 16;
  localparam int FRAME_NUM_W = 16;
  localparam int RECORDS_PER_FRAME = 512;
  localparam int SLOT_W = 9;
  localparam int COUNT_W = 10;
  localparam int PROFILE_W = 2;
  localparam int NUM_PROFILES = 4;
  localparam int SHIFT_W = 2;
  localparam int SEQ_W = 4;
  localparam int AGE_W = 4;

  // Observation accumulators
  localparam int OBS_W = 20;
  localparam int FRAME_CNT_W = 5;

  // PI formats
  localparam int SETPOINT_W = 16;
  localparam int SETPOINT_FRAC = 12;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 12;
  localparam int ERROR_W = 24;
  localparam int INTEGRAL_W = 24;
  localparam int INTEGRAL_FRAC = 8;
  localparam int RECIP_W = 17;
  localparam int RECIP_FRAC = 16;
  localparam int SCALE_W = 17;
  localparam int SCALE_FRAC = 16;
  localparam int DEFICIT_W = 24;
  localparam int DEFICIT_FRAC = 8;
  localparam int EPOCH_COUNT_W = 5;
  localparam int CAUTION_W = 2;

  // Carry aging, in computations of an averaging window
  localparam int CARRY_WINDOW = 8;
  localparam int CARRY_AGE_W = $clog2(CARRY_WINDOW);

  // PI update fields besides the demand and the integral
  typedef struct packed {
    logic [UNIT_W-1:0]        epoch_mean;
    logic [EPOCH_COUNT_W-1:0] epoch_count;
    logic                     low;
    logic                     probe;
    logic [CAUTION_W-1:0]     caution;
    logic                     fresh;
  } cq_pi_state_t;

  // Surplus formats
  localparam int WEIGHT_W = 8;
  localparam int WEIGHT_SUM_W = 18;
  localparam int QUANTUM_W = 24;
  localparam int QUANTUM_FRAC = 8;

  // Further T-CONT state fields
  localparam int POLL_W = 8;
  localparam int OCCUPANCY_W = 24;
  localparam int CYCLE_UNITS_W = 20;

  // FEC cost factor of the surplus weights, 1 + P / K in 1/256
  localparam int COST_W = 9;
  localparam int COST_FRAC = 8;

  // Weight sums with the cost factor, in 1/256 weight units
  localparam int COST_SUM_W = WEIGHT_SUM_W + COST_W;

  // Surplus allocator pipeline fields, in groups by the stage that first sets them
  localparam int SURPLUS_PART_W = QUANTUM_W / 2 + WEIGHT_W;
  localparam int SURPLUS_CREDIT_W = QUANTUM_W + WEIGHT_W + 2;
  localparam int SURPLUS_SUM_W = UNIT_W + 3;
  localparam int SURPLUS_TOP_W = UNIT_W + 2;

  // A T-CONT's figures as the round reads them, its ONU apart
  typedef struct packed {
    logic [LOCAL_W-1:0]          index;
    logic                        active;
    logic [WEIGHT_W-1:0]         weight;
    logic [UNIT_W-1:0]           residual;
    logic signed [DEFICIT_W-1:0] deficit;
    logic [UNIT_W-1:0]           grant;
    logic [1:0]                  records;
  } cq_surplus_tcont_t;

  // Its ONU's opening charge and burst profile
  typedef struct packed {
    logic [UNIT_W:0]    charge;
    logic               fec;
    logic [SHIFT_W-1:0] shift;
    logic               ploam;
  } cq_surplus_profile_t;

  // Halves of q x w, room left in the records, reach of a grant
  typedef struct packed {
    logic [SURPLUS_PART_W-1:0] part_low;
    logic [SURPLUS_PART_W-1:0] part_high;
    logic [UNIT_W-1:0]         room;
    logic [UNIT_W-1:0]         reach;
    logic                      hungry;
  } cq_surplus_parts_t;

  // Credit, share and the record steps of the grant
  typedef struct packed {
    logic signed [SURPLUS_CREDIT_W-1:0] credit;
    logic [UNIT_W-1:0]                  share;
    logic                               handled;
    logic [1:0]                         reach_records;
    logic                               past_one;
    logic                               past_two;
    logic [UNIT_W-1:0]                  below_one;
    logic [UNIT_W-1:0]                  below_two;
  } cq_surplus_claim_t;

  // Want, extra records and keep, with the ONU's committed total, the grant decided last that the
  // total was still to take when it was read, and which older T-CONTs in stages 4 to 6 and which
  // decision as the T-CONT enters stage 3 are of the same ONU
  typedef struct packed {
    logic [UNIT_W-1:0] want;
    logic [1:0]        extra;
    logic [UNIT_W-1:0] keep;
    logic [UNIT_W:0]   total;
    logic [UNIT_W-1:0] pending;
    logic [2:0]        older_same;
    logic              last_same;
  } cq_surplus_request_t;

  // Predicted given and the forwarded sums ahead of the T-CONT
  typedef struct packed {
    logic [UNIT_W-1:0]        predicted;
    logic [SURPLUS_SUM_W-1:0] ahead;
    logic [SURPLUS_SUM_W-1:0] ahead_top;
    logic                     behind;
  } cq_surplus_prediction_t;

  // Predicted total and its codeword sums for the calculator, as they are and shifted right by
  // the rate shift
  typedef struct packed {
    logic [SURPLUS_SUM_W-1:0] granted;
    logic [SURPLUS_TOP_W-1:0] top_data;
    logic [SURPLUS_TOP_W-1:0] scaled_data;
    logic [SURPLUS_TOP_W-1:0] scaled_want;
    logic [SURPLUS_TOP_W-1:0] scaled_keep;
  } cq_surplus_sums_t;

  // What the decision stage takes of the T-CONT's ONU: its flags, its committed total, whether the
  // grant decided as the T-CONT entered the stage went to it and is still to be added, the charge
  // a taking pays, and the burst's start data plus the codeword data less one
  localparam int SURPLUS_BASE_W = 10;

  typedef struct packed {
    logic                      holds;
    logic                      spent;
    logic                      shut;
    logic                      forward;
    logic [UNIT_W:0]           committed;
    logic [UNIT_W:0]           due;
    logic [SURPLUS_BASE_W-1:0] base;
  } cq_surplus_check_t;

  // Forecasts
  localparam int FC_CHANNEL_W = 6;
  localparam int FC_COLUMNS = 32;
  localparam int FC_COLUMN_W = 5;
  localparam int FC_SLOT_W = 16;
  localparam int FC_BYTES_W = 24;
  localparam int FC_SLOT_LOG2_W = 2;
  localparam int FC_QUEUE_DEPTH = 8;
  localparam int FC_READ_LATENCY = 4;

  // Indirect table entry, TBL_DATA0 to TBL_DATA7
  localparam int TABLE_DATA_W = 256;

  // Word offsets inside a port's parameter, counter and utilization blocks
  localparam int REG_OFFSET_W = 4;
  localparam int REG_BLOCK_WORDS = 16;
  localparam int UTIL_WORDS = 11;
  localparam logic [REG_OFFSET_W-1:0] PARAM_PORT_CTRL = 4'd0;
  localparam logic [REG_OFFSET_W-1:0] PARAM_SETPOINTS = 4'd1;
  localparam logic [REG_OFFSET_W-1:0] PARAM_GAINS = 4'd2;
  localparam logic [REG_OFFSET_W-1:0] PARAM_POLL = 4'd3;
  localparam logic [REG_OFFSET_W-1:0] PARAM_GAPS01 = 4'd4;
  localparam logic [REG_OFFSET_W-1:0] PARAM_GAPS23 = 4'd5;
  localparam logic [REG_OFFSET_W-1:0] PARAM_GUARANTEE = 4'd6;
  localparam logic [REG_OFFSET_W-1:0] PARAM_QUIET_FRAME = 4'd7;
  localparam logic [REG_OFFSET_W-1:0] PARAM_QUIET_WINDOW = 4'd8;
  localparam logic [REG_OFFSET_W-1:0] PARAM_QUIET_STATUS = 4'd9;
  localparam logic [REG_OFFSET_W-1:0] PARAM_FORECAST = 4'd10;
  localparam logic [REG_OFFSET_W-1:0] PARAM_SLOT_EPOCH = 4'd11;
  localparam logic [REG_OFFSET_W-1:0] PARAM_PROFILES = 4'd12;
  localparam logic [REG_OFFSET_W-1:0] PARAM_POWER = 4'd13;
  localparam logic [REG_OFFSET_W-1:0] PARAM_WAKE = 4'd14;
  localparam logic [REG_OFFSET_W-1:0] COUNTER_LATENCY_MAX = 4'd9;
  localparam logic [REG_OFFSET_W-1:0] COUNTER_GUARANTEE_DROPS = 4'd14;
  localparam logic [REG_OFFSET_W-1:0] UTIL_USED_UNITS = 4'd0;
  localparam logic [REG_OFFSET_W-1:0] UTIL_IDLE_UNITS = 4'd1;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_RECORDS = 4'd2;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_LATE_SHARES = 4'd3;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_REFUSED_OLD = 4'd4;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_REFUSED_HORIZON = 4'd5;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_REFUSED_UNBOUND = 4'd6;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_REFUSED_DISABLED = 4'd7;
  localparam logic [REG_OFFSET_W-1:0] UTIL_FC_DROPPED_UNITS = 4'd8;
  localparam logic [REG_OFFSET_W-1:0] UTIL_PROBES = 4'd9;
  localparam logic [REG_OFFSET_W-1:0] UTIL_WAKES = 4'd10;

  // Statistics counters, each in a 64-bit lane of the table entry
  localparam int STATS_W = 48;
  localparam int STATS_LANE_W = 64;
  localparam int STATS_ENTRY_W = 3 * STATS_LANE_W;
  localparam int PORT_FIGURE_W = 32;

  // Fixed latencies between units
  localparam int RAM_LATENCY = 2;
  localparam int MAP_LOOKUP_LATENCY = 3;
  localparam int OBS_LATENCY = 4;
  localparam int PI_LATENCY = 16;
  localparam int GUAR_LATENCY = 2;
  localparam int DBRU_LATENCY = 2;
  localparam int PLACE_LATENCY = 4;
  localparam int STATS_LATENCY = 3;
  localparam int SURPLUS_LATENCY = 10;
  localparam int CHECK_CYCLES_PER_PORT = 24;
  localparam int QUEUE_DEPTH = 8;

  // Derived per-variant figures
  // These functions run at elaboration only, so they are kept out of coverage.
  /* verilator coverage_off */
  function automatic int frame_units(input int variant);
    case (variant)
      VARIANT_GPON: return 19440;
      VARIANT_50G: return 48600;
      default: return 38880;
    endcase
  endfunction

  function automatic int max_grant(input int variant);
    return (variant == VARIANT_GPON) ? 19440 : 16383;
  endfunction

  // Largest PLOAMu of the variant, the one that sizes split records
  function automatic int ploamu_units(input int variant);
    return (variant == VARIANT_GPON) ? 13 : 12;
  endfunction

  // PLOAMu of 48 bytes at a rate shift
  function automatic int ploamu_at(input int variant, input int shift);
    return (variant == VARIANT_50G) ? (3 << shift) : ploamu_units(variant);
  endfunction

  function automatic int split_units(input int variant);
    return max_grant(variant) - ploamu_units(variant);
  endfunction

  function automatic int alloc_id_width(input int variant);
    return (variant == VARIANT_GPON) ? 12 : 14;
  endfunction

  function automatic int forecast_channels(input int variant);
    return (variant == VARIANT_GPON) ? 32 : 64;
  endfunction

  // Largest rate shift a profile may hold
  function automatic int rate_shift_max(input int variant);
    return (variant == VARIANT_50G) ? 2 : 0;
  endfunction

  // FEC codeword data K and parity P, in units at a rate shift
  function automatic int fec_data(input int variant, input int shift);
    case (variant)
      VARIANT_GPON: return 239;
      VARIANT_50G: return 114 << shift;
      default: return 54;
    endcase
  endfunction

  function automatic int fec_parity(input int variant, input int shift);
    case (variant)
      VARIANT_GPON: return 16;
      VARIANT_50G: return 21 << shift;
      default: return 8;
    endcase
  endfunction

  // Surplus weight cost of FEC, round(256 x P / K)
  function automatic int fec_cost(input int variant);
    case (variant)
      VARIANT_GPON: return 17;
      VARIANT_50G: return 47;
      default: return 38;
    endcase
  endfunction

  // Idle allowance of one XGEM header, in units at a rate shift
  function automatic int header_units(input int variant, input int shift);
    case (variant)
      VARIANT_GPON: return 5;
      VARIANT_50G: return (shift == 2) ? 2 : 1;
      default: return 2;
    endcase
  endfunction

  // Reciprocal of a frame count or service interval, 2^16 / n truncated
  function automatic logic [RECIP_W-1:0] recip(input int n);
    return (n == 0) ? '0 : RECIP_W'((1 << RECIP_FRAC) / n);
  endfunction
  /* verilator coverage_on */

  // a + b + carry_in by a parallel-prefix carry, for sums on paths that have no time for a carry
  // to run along the word; the carries are found by doubling spans, and unused high bits fold
  // away
  localparam int PREFIX_W = 40;

  function automatic logic [PREFIX_W-1:0] prefix_sum(
      input logic [PREFIX_W-1:0] a, input logic [PREFIX_W-1:0] b, input logic carry_in);
    logic [PREFIX_W-1:0] generate_span;
    logic [PREFIX_W-1:0] propagate_span;
    logic [PREFIX_W-1:0] generate_next;
    logic [PREFIX_W-1:0] propagate_next;
    generate_span = a & b;
    propagate_span = a ^ b;
    generate_span[0] = generate_span[0] | (propagate_span[0] & carry_in);
    for (int span = 1; span < PREFIX_W; span = span * 2) begin
      for (int bit_index = 0; bit_index < PREFIX_W; bit_index++) begin
        generate_next[bit_index]  = generate_span[bit_index];
        propagate_next[bit_index] = propagate_span[bit_index];
        if (bit_index >= span) begin
          generate_next[bit_index] = generate_span[bit_index]
              | (propagate_span[bit_index] & generate_span[bit_index-span]);
          propagate_next[bit_index] = propagate_span[bit_index] & propagate_span[bit_index-span];
        end
      end
      generate_span  = generate_next;
      propagate_span = propagate_next;
    end
    return a ^ b ^ {generate_span[PREFIX_W-2:0], carry_in};
  endfunction

  // Data units an ONU's burst starts with, its PLOAMu when it has a PLOAM request
  function automatic logic [3:0] surplus_start(input int variant, input logic ploam,
                                               input logic [SHIFT_W-1:0] shift);
    return ploam ? 4'(ploamu_at(variant, 0)) << shift : '0;
  endfunction

  // Records that a surplus grant needs, each holding up to the variant's split
  function automatic logic [1:0] surplus_records(input int variant, input logic [UNIT_W:0] amount);
    if (amount == '0) begin
      return 2'd0;
    end else if (amount <= (UNIT_W + 1)'(split_units(variant))) begin
      return 2'd1;
    end else if (amount <= (UNIT_W + 1)'(2 * split_units(variant))) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // SLA entry, one per T-CONT and bank
  typedef struct packed {
    logic                    probe;
    logic [FC_CHANNEL_W-1:0] channel;
    logic                    channel_valid;
    logic                    active;
    logic [ALLOC_ID_W-1:0]   alloc_id;
    logic [ONU_W-1:0]        onu;
    logic                    reporting;
    logic [2:0]              fixed_interval;  // interval minus one
    logic [UNIT_W-1:0]       fixed_size;
    logic [UNIT_W-1:0]       assured;
    logic [UNIT_W-1:0]       nonassured;
    logic [UNIT_W-1:0]       maximum;
    logic [7:0]              weight;
  } cq_sla_t;

  localparam int SLA_W = $bits(cq_sla_t);

  // T-CONT state, one per T-CONT, exactly the 256 bits of the table data words
  typedef struct packed {
    logic                        low;
    logic [EPOCH_COUNT_W-1:0]    epoch_count;
    logic [UNIT_W-1:0]           epoch_mean;
    logic                        lp_edge;
    logic                        awake_cycle;
    logic                        lp_cycle;
    logic                        lp_prior;
    logic                        lp_last;
    logic                        rescale_hold;
    logic [SHIFT_W-1:0]          rate_shift;
    logic                        fc_edge;
    logic                        fc_cycle;
    logic                        fc_last;
    logic [UNIT_W-1:0]           fc_backlog;
    logic [CARRY_AGE_W-1:0]      carry_age;
    logic                        fresh;
    logic                        probe;
    logic [CAUTION_W-1:0]        caution;
    logic [CYCLE_UNITS_W-1:0]    cycle_granted;
    logic [OCCUPANCY_W-1:0]      remaining;
    logic [POLL_W-1:0]           poll_countdown;
    logic [UNIT_W-1:0]           unserved;
    logic                        valid;
    logic [INTEGRAL_W-1:0]       integral;
    logic [UNIT_W-1:0]           demand;
    logic [2:0]                  fixed_countdown;
    logic [UNIT_W-1:0]           carry;
    logic signed [DEFICIT_W-1:0] deficit_na;
    logic signed [DEFICIT_W-1:0] deficit_be;
    logic [SEQ_W-1:0]            dbru_seq;
    logic [AGE_W-1:0]            dbru_age;
    logic [UNIT_W-1:0]           last_grant;
  } cq_state_t;

  localparam int STATE_W = $bits(cq_state_t);

  // Per-frame figures of one T-CONT, from the estimate pass to the placement pass
  typedef struct packed {
    logic                        probe;
    logic                        forecast;
    logic [UNIT_W-1:0]           hi;
    logic [ALLOC_ID_W-1:0]       alloc_id;
    logic [ONU_W-1:0]            onu;
    logic                        dbru;
    logic                        active;
    logic                        hungry;
    logic [WEIGHT_W-1:0]         weight;
    logic [UNIT_W:0]             charge;
    logic [SHIFT_W-1:0]          shift;
    logic                        fec;
    logic                        ploam;
    logic [UNIT_W-1:0]           need;
    logic [UNIT_W-1:0]           grant;
    logic [1:0]                  records;
    logic [UNIT_W-1:0]           residual_na;
    logic [UNIT_W-1:0]           residual_be;
    logic signed [DEFICIT_W-1:0] deficit_na;
    logic signed [DEFICIT_W-1:0] deficit_be;
    logic [UNIT_W-1:0]           given_na;
    logic [UNIT_W-1:0]           given_be;
  } cq_scratch_t;

  localparam int SCRATCH_W = $bits(cq_scratch_t);

  // Burst packer work entry of one ONU, sums until the layout and placement state after
  localparam int WORK_UNITS_W = 17;
  localparam int FEC_REM_W = 9;

  typedef struct packed {
    logic [WORK_UNITS_W-1:0] room;
    logic [FEC_REM_W-1:0]    codeword_fill;
    logic [SHIFT_W-1:0]      shift;
    logic                    fec;
    logic [WORK_UNITS_W-1:0] units_cursor;
    logic [COUNT_W-1:0]      records_slot;
    logic                    deferred;
    logic                    ploam_owed;
    logic [PROFILE_W-1:0]    profile;
  } cq_work_entry_t;

  // Observation entry, one per T-CONT and bank
  typedef struct packed {
    logic             invalid;
    logic [OBS_W-1:0] data_units;
    logic [OBS_W-1:0] idle_units;
  } cq_obs_t;

  localparam int OBS_ENTRY_W = $bits(cq_obs_t);

  // Statistics entry, one per T-CONT
  typedef struct packed {
    logic [STATS_W-1:0] idle;
    logic [STATS_W-1:0] used;
    logic [STATS_W-1:0] granted;
  } cq_stats_t;

  localparam int STATS_STORE_W = $bits(cq_stats_t);
  // ONU power modes, written through table 4
  localparam int PROBE_LOG2_W = 3;

  typedef enum logic [1:0] {
    ONU_AWAKE = 2'd0,
    ONU_DOZE  = 2'd1,
    ONU_SLEEP = 2'd2
  } cq_onu_mode_e;

  // DBRu report entry, one per T-CONT
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OCCUPANCY_W-1:0] occupancy;
  } cq_report_t;

  localparam int REPORT_W = $bits(cq_report_t);

  // Allocation update, burst accounting to observation store
  typedef struct packed {
    logic [LOCAL_W-1:0] index;
    logic [UNIT_W-1:0]  data_units;
    logic [UNIT_W-1:0]  idle_units;
    logic               invalid;
  } cq_obs_update_t;

  // ONU configuration; the shadow index takes effect with the port's commit
  typedef struct packed {
    cq_onu_mode_e         mode;
    logic                 wake;
    logic [PROFILE_W-1:0] shadow_profile;
    logic [PROFILE_W-1:0] profile;
    logic                 ploam_request;
  } cq_onu_cfg_t;

  // ONU figures in force, from the ONU's active profile and the modes taken at the start;
  // the PLOAM request is the effective one, set in the ONU's probe frames
  typedef struct packed {
    logic                 lowpower;
    logic                 doze;
    logic                 probe_frame;
    logic [PROFILE_W-1:0] profile;
    logic [UNIT_W-1:0]    gap;
    logic [SHIFT_W-1:0]   shift;
    logic                 fec;
    logic                 ploam_request;
  } cq_onu_view_t;

  // Per-port parameters, sampled into every request
  typedef struct packed {
    logic                                 enable;
    logic [1:0]                           cycle_log2;
    logic [SETPOINT_W-1:0]                idle_setpoint;
    logic [GAIN_W-1:0]                    kp;
    logic [GAIN_W-1:0]                    ki;
    logic [UNIT_W-1:0]                    poll_size;
    logic [7:0]                           poll_interval;
    logic [AGE_W-1:0]                     stale_limit;
    logic [NUM_PROFILES-1:0][UNIT_W-1:0]  gap;
    logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shift;
    logic [NUM_PROFILES-1:0]              fec;
    logic [COUNT_W-1:0]                   surplus_reserve;
    logic [UNIT_W-1:0]                    probe_size;
    logic [PROBE_LOG2_W-1:0]              doze_log2;
    logic [PROBE_LOG2_W-1:0]              sleep_log2;
    logic [UNIT_W-1:0]                    wake_threshold;
  } cq_port_cfg_t;

  // Quiet window as programmed
  typedef struct packed {
    logic                   armed;
    logic [FRAME_NUM_W-1:0] frame;
    logic [UNIT_W-1:0]      start;
    logic [UNIT_W-1:0]      length;
  } cq_quiet_t;

  // Computation request, a snapshot taken at the sync
  typedef struct packed {
    logic                   late;
    logic [PORT_W-1:0]      port;
    logic [FRAME_NUM_W-1:0] frame;
    logic                   opens_cycle;
    logic                   commit;
    logic [SCALE_W-1:0]     assured_scale;
    logic [UNIT_W-1:0]      quiet_start;
    logic [UNIT_W-1:0]      quiet_end;
    logic [UNIT_W-1:0]      spill;
    cq_port_cfg_t           cfg;
  } cq_request_t;

  // Allocation record and list header, one 64-bit beat each
  typedef struct packed {
    logic [13:0]           reserved;
    logic [PROFILE_W-1:0]  profile;
    logic                  ploam;
    logic                  dbru;
    logic [UNIT_W-1:0]     size;
    logic [UNIT_W-1:0]     start;
    logic [ALLOC_ID_W-1:0] alloc_id;
  } cq_record_t;

  typedef struct packed {
    logic [36:0]            reserved;
    logic                   missed;
    logic [COUNT_W-1:0]     count;
    logic [FRAME_NUM_W-1:0] frame;
  } cq_header_t;

  localparam int BEAT_W = 64;

  // Engine slot operations from the table access engine
  typedef enum logic [2:0] {
    SLOT_SLA_READ = 3'd0,
    SLOT_SLA_WRITE = 3'd1,
    SLOT_STATE_READ = 3'd2,
    SLOT_STATE_WRITE = 3'd3,
    SLOT_STATS_READ = 3'd4,
    SLOT_STATS_TAKE = 3'd5,
    SLOT_STATS_CLEAR = 3'd6
  } cq_slot_op_e;

  // Alloc-ID map operations
  typedef enum logic [1:0] {
    MAP_LOOKUP = 2'd0,
    MAP_INSERT = 2'd1,
    MAP_DELETE = 2'd2
  } cq_map_op_e;

  typedef enum logic [1:0] {
    MAP_OK        = 2'd0,
    MAP_FULL      = 2'd1,
    MAP_DUPLICATE = 2'd2,
    MAP_NOT_FOUND = 2'd3
  } cq_map_status_e;

  // Forecast calendar entry, one per channel and column
  typedef struct packed {
    logic                   valid;
    logic [FRAME_NUM_W-1:0] frame;
    logic [UNIT_W-1:0]      amount;
  } cq_fc_entry_t;

  localparam int FC_ENTRY_W = $bits(cq_fc_entry_t);

  // Per-port forecast parameters; enable is the port and forecast enables ANDed
  typedef struct packed {
    logic                      enable;
    logic [FC_SLOT_LOG2_W-1:0] slot_log2;
    logic [FRAME_NUM_W-1:0]    epoch;
    logic [UNIT_W-1:0]         overhead;
  } cq_fc_cfg_t;

  // Per-port forecast event pulses towards the counters
  typedef struct packed {
    logic record;
    logic late_share;
    logic refused_old;
    logic refused_horizon;
    logic refused_unbound;
    logic refused_disabled;
  } cq_fc_events_t;

  // Per-port event pulses towards the counters
  typedef struct packed {
    logic miss;
    logic overrun;
    logic fifo_overflow;
    logic unmapped;
    logic report_unmapped;
    logic header_error;
    logic lost_burst;
    logic crc_error;
    logic late_quiet;
  } cq_port_events_t;

endpackage
