// Surplus allocator

module cq_surplus_alloc
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int CHARGE_W = UNIT_W + 1,
    localparam int RECORDS_W = 2,
    localparam int FIGURE_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Computation and estimate-pass takings
    input  logic                i_comp_start,
    input  logic                i_mark_valid,
    input  logic [  OIDX_W-1:0] i_mark_onu,
    input  logic [  UNIT_W-1:0] i_mark_units,
    input  logic [CHARGE_W-1:0] i_mark_charge,
    input  logic                i_mark_fec,
    input  logic [ SHIFT_W-1:0] i_mark_shift,
    input  logic                i_mark_ploam,
    output logic [FIGURE_W-1:0] o_charges,

    // Round control
    input logic                 i_load,
    input logic [   UNIT_W-1:0] i_capacity,
    input logic [  COUNT_W-1:0] i_free_records,
    input logic                 i_round_start,
    input logic                 i_later,
    input logic [QUANTUM_W-1:0] i_quantum,

    // One T-CONT per clock cycle, taken while neither stall is high
    input  logic                        i_stall,
    output logic                        o_hold,
    input  logic                        i_valid,
    input  logic        [  LOCAL_W-1:0] i_index,
    input  logic                        i_active,
    input  logic        [ WEIGHT_W-1:0] i_weight,
    input  logic        [   UNIT_W-1:0] i_residual,
    input  logic signed [DEFICIT_W-1:0] i_deficit,
    input  logic        [   UNIT_W-1:0] i_grant,
    input  logic        [RECORDS_W-1:0] i_records,
    input  logic        [   OIDX_W-1:0] i_onu,
    input  logic        [ CHARGE_W-1:0] i_charge,
    input  logic                        i_fec,
    input  logic        [  SHIFT_W-1:0] i_shift,
    input  logic                        i_ploam,

    // Results
    output logic                        o_valid,
    output logic        [  LOCAL_W-1:0] o_index,
    output logic        [   UNIT_W-1:0] o_given,
    output logic        [   UNIT_W-1:0] o_grant,
    output logic        [RECORDS_W-1:0] o_records,
    output logic        [   UNIT_W-1:0] o_residual,
    output logic signed [DEFICIT_W-1:0] o_deficit,
    output logic                        o_unmet,

    // Held figures
    output logic [    UNIT_W-1:0] o_capacity,
    output logic [   COUNT_W-1:0] o_free_records,
    output logic [COST_SUM_W-1:0] o_later_weight,
    output logic                  o_unmet_any,
    output logic [   LOCAL_W-1:0] o_first_unmet,
    output logic [    UNIT_W-1:0] o_charged
);

  // Operand widths
  localparam int QUANTUM_HALF_W = QUANTUM_W / 2;
  localparam int PART_W = QUANTUM_HALF_W + WEIGHT_W;
  localparam int PRODUCT_W = QUANTUM_W + WEIGHT_W;
  localparam int CREDIT_W = PRODUCT_W + 2;
  localparam int CREDIT_UNITS_W = CREDIT_W - DEFICIT_FRAC;
  localparam int SHARE_W = PRODUCT_W - DEFICIT_FRAC;
  localparam int SPEND_W = DEFICIT_W + 11;
  localparam int LAST = SURPLUS_LATENCY - 1;
  localparam int GRANTED_W = UNIT_W + 1;
  localparam int SPEC_W = GRANTED_W + 2;
  localparam int COST_FIG_W = UNIT_W + 1;
  localparam int ROOM_W = 9;
  localparam int LIMIT_W = UNIT_W + 3;
  localparam int WEIGHTED_W = WEIGHT_W + COST_W;
  localparam int START_W = 4;
  localparam int TOP_W = UNIT_W + 2;

  // Stages of the charge: total read at stage 3, prediction and forwarded sum, running total,
  // the calculator's two stages, decision
  localparam int PREDICT_STAGE = 4;
  localparam int TOTAL_STAGE = 5;
  localparam int DECIDE_STAGE = 7;
  localparam int GIVEN_STAGE = DECIDE_STAGE + 1;
  localparam int CALC_LATENCY = 2;
  localparam int REPAIR_LATENCY = CALC_LATENCY + 1;
  localparam int FIT_LATENCY = 3;

  if (LAST != GIVEN_STAGE + 1 || DECIDE_STAGE != TOTAL_STAGE + CALC_LATENCY) begin : g_stage_check
    $error("cq_surplus_alloc stages do not match SURPLUS_LATENCY");
  end

  // Grant steps of one, two and three records
  localparam logic [UNIT_W:0] SPLIT = (UNIT_W + 1)'(split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_TWICE = (UNIT_W + 1)'(2 * split_units(VARIANT));
  localparam logic [UNIT_W:0] SPLIT_THRICE = (UNIT_W + 1)'(3 * split_units(VARIANT));
  localparam logic signed [SPEND_W-1:0] DEFICIT_MAX = SPEND_W'((1 << (DEFICIT_W - 1)) - 1);
  localparam logic signed [SPEND_W-1:0] DEFICIT_MIN = -SPEND_W'(1 << (DEFICIT_W - 1));

  // Codeword figures at rate shift 0
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);
  localparam int PLOAM_BASE = ploamu_at(VARIANT, 0);
  localparam logic [COST_W-1:0] FACTOR_PLAIN = COST_W'(1 << COST_FRAC);
  localparam logic [COST_W-1:0] FACTOR_FEC = COST_W'((1 << COST_FRAC) + fec_cost(VARIANT));

  // Records that a grant needs
  function automatic logic [RECORDS_W-1:0] records_for(input logic [UNIT_W:0] amount);
    if (amount == '0) begin
      return RECORDS_W'(0);
    end else if (amount <= SPLIT) begin
      return RECORDS_W'(1);
    end else if (amount <= SPLIT_TWICE) begin
      return RECORDS_W'(2);
    end
    return RECORDS_W'(3);
  endfunction

  // Room left in a T-CONT's records
  function automatic logic [UNIT_W-1:0] room_in(input logic [RECORDS_W-1:0] records,
                                                input logic [UNIT_W-1:0] grant);
    logic [UNIT_W:0] top;
    case (records)
      2'd1: top = SPLIT;
      2'd2: top = SPLIT_TWICE;
      2'd3: top = SPLIT_THRICE;
      default: top = '0;
    endcase
    return ({1'b0, grant} < top) ? UNIT_W'(top - {1'b0, grant}) : '0;
  endfunction

  // Data units an ONU's burst starts with
  function automatic logic [START_W-1:0] start_data(input logic ploam,
                                                    input logic [SHIFT_W-1:0] shift);
    return ploam ? START_W'(PLOAM_BASE) << shift : '0;
  endfunction

  // The burst's start data plus the codeword data less one, for the calculator's ceil(x / K)
  function automatic logic [SPEC_W-1:0] top_base(input logic ploam,
                                                 input logic [SHIFT_W-1:0] shift);
    return SPEC_W'(start_data(ploam, shift)) + (SPEC_W'(DATA_BASE) << shift) - 1'b1;
  endfunction

  // Saturate a codeword sum to the calculator's width
  function automatic logic [TOP_W-1:0] top_sat(input logic [SPEC_W-1:0] sum);
    return (sum > SPEC_W'({TOP_W{1'b1}})) ? '1 : TOP_W'(sum);
  endfunction

  // Pipeline payload, grouped by the stage that first sets each field
  typedef struct packed {
    logic [LOCAL_W-1:0]          index;
    logic                        active;
    logic [WEIGHT_W-1:0]         weight;
    logic [UNIT_W-1:0]           residual;
    logic signed [DEFICIT_W-1:0] deficit;
    logic [UNIT_W-1:0]           grant;
    logic [RECORDS_W-1:0]        records;
    logic [OIDX_W-1:0]           onu;
    logic [CHARGE_W-1:0]         charge;
    logic                        fec;
    logic [SHIFT_W-1:0]          shift;
    logic                        ploam;
    // stage 1
    logic [PART_W-1:0]           part_low;
    logic [PART_W-1:0]           part_high;
    logic [UNIT_W-1:0]           room;
    logic [UNIT_W-1:0]           reach;
    logic                        hungry;
    // stage 2
    logic signed [CREDIT_W-1:0]  credit;
    logic [UNIT_W-1:0]           share;
    logic                        handled;
    logic [RECORDS_W-1:0]        reach_records;
    logic                        past_one;
    logic                        past_two;
    logic [UNIT_W-1:0]           below_one;
    logic [UNIT_W-1:0]           below_two;
    // stage 3
    logic [UNIT_W-1:0]           want;
    logic [RECORDS_W-1:0]        extra;
    logic [UNIT_W-1:0]           keep;
    logic [GRANTED_W-1:0]        total;
    // stage 4
    logic [UNIT_W-1:0]           predicted;
    logic [SPEC_W-1:0]           ahead;
    logic [SPEC_W-1:0]           ahead_top;
    logic                        behind;
    // stage 5
    logic [SPEC_W-1:0]           granted;
    logic [TOP_W-1:0]            top_data;
    logic [TOP_W-1:0]            top_want;
    logic [TOP_W-1:0]            top_keep;
    // stage 7
    logic                        holds;
    logic                        spent;
    logic                        shut;
    logic                        stale;
    // stage 8
    logic [UNIT_W-1:0]           given;
    // stage 9
    logic                        unmet;
  } stage_t;

  // Round figures
  logic later_r;
  logic [QUANTUM_W-1:0] quantum_r;
  logic [UNIT_W-1:0] capacity_r;
  logic [UNIT_W-1:0] capacity_nxt;
  logic [COUNT_W-1:0] free_r;
  logic [COUNT_W-1:0] free_nxt;
  logic [COST_SUM_W-1:0] later_weight_r;
  logic unmet_any_r;
  logic [LOCAL_W-1:0] first_unmet_r;
  logic [UNIT_W-1:0] charged_r;
  logic [DEFICIT_FRAC-1:0] fraction_r;

  // Pipeline
  logic hold;
  logic [LAST:0] valid_r;
  stage_t stage_r[SURPLUS_LATENCY];
  stage_t stage_nxt[SURPLUS_LATENCY];

  // Stage 1 to 3 working values
  logic [UNIT_W-1:0] headroom;
  // The product's top bits above the credit range are always zero
  logic [PRODUCT_W-1:0] product;
  logic [PRODUCT_W-1:0] product_share;
  logic [CREDIT_UNITS_W-1:0] credit_units;
  logic [SHARE_W-1:0] share_units;
  logic [UNIT_W-1:0] want;
  logic [UNIT_W:0] grant_wanted;
  logic [UNIT_W:0] grant_reach;
  logic [UNIT_W:0] grant_share;
  logic [RECORDS_W-1:0] credit_records;
  logic [RECORDS_W-1:0] want_records;

  // Running data totals
  logic [GRANTED_W-1:0] spec_granted;
  logic [SPEC_W-1:0] ahead_sum;
  logic [SPEC_W-1:0] behind_given;
  logic [SPEC_W-1:0] top_sum;
  logic [GRANTED_W-1:0] check_granted;
  logic check_holds;
  logic check_spent;
  logic check_shut;
  logic [SPEC_W-1:0] check_gap;
  logic decided_same;

  // Charges of the T-CONT in the decision stage
  logic [ROOM_W-1:0] prep_room;
  logic [COST_FIG_W-1:0] prep_cost_want;
  // The prepared charges are taken from the calculator's registers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COST_FIG_W-1:0] prep_cost_want_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COST_FIG_W-1:0] prep_cost_keep;
  logic [COST_FIG_W-1:0] prep_cost_first;
  logic [ROOM_W-1:0] repair_room;
  logic [COST_FIG_W-1:0] repair_cost_want;
  logic [COST_FIG_W-1:0] repair_cost_keep;
  logic [COST_FIG_W-1:0] repair_cost_first;
  logic [ROOM_W-1:0] fig_room;
  logic [COST_FIG_W-1:0] fig_cost_want;
  logic [COST_FIG_W-1:0] fig_cost_keep;
  logic [COST_FIG_W-1:0] fig_cost_first;
  logic [1:0] repair_count_r;
  logic [1:0] fit_count_r;
  logic repair_ready;
  logic fit_ready;

  // Decision
  stage_t decide;
  logic [ROOM_W-1:0] block;
  logic [ROOM_W-1:0] parity;
  logic [LIMIT_W-1:0] capacity_wide;
  logic [CHARGE_W-1:0] charge_due;
  logic [1:0][ROOM_W-1:0] source_room;
  logic [1:0][COST_FIG_W-1:0] source_cost_want;
  logic [1:0][COST_FIG_W-1:0] source_cost_keep;
  logic [1:0][COST_FIG_W-1:0] source_cost_first;
  logic [1:0][LIMIT_W-1:0] source_limit_first;
  logic [1:0][LIMIT_W-1:0] source_limit_want;
  logic [1:0][LIMIT_W-1:0] source_limit_keep;
  logic [1:0][1:0][LIMIT_W-1:0] source_limit_room;
  logic [1:0] source_first_fits;
  logic [1:0] source_want_fits;
  logic [1:0] source_keep_fits;
  logic [1:0][1:0] source_within_room;
  logic [1:0][1:0] source_past_pad;
  logic [1:0][1:0] source_past_big;
  logic [LIMIT_W-1:0] limit_want;
  logic [LIMIT_W-1:0] limit_keep;
  logic [1:0][LIMIT_W-1:0] limit_room;
  logic [1:0][LIMIT_W-1:0] limit_trim;
  logic first_fits;
  logic want_fits;
  logic keep_fits;
  logic [1:0] within_room;
  logic [1:0] past_pad;
  logic [1:0] past_big;
  logic short_form;
  logic live;
  logic records_fit;
  logic takes;
  logic keeps;
  logic full;
  logic short;
  logic refused;
  logic spent;
  logic shut;
  logic need_repair;
  logic need_fit;
  logic [UNIT_W-1:0] short_given;
  logic [UNIT_W-1:0] short_capacity;
  logic [UNIT_W-1:0] given_now;

  // Fit of a large shortfall
  logic [UNIT_W-1:0] fit_excess;
  logic [UNIT_W-1:0] fit_blocks;
  logic [UNIT_W-1:0] fit_excess_r;
  logic [UNIT_W-1:0] fit_blocks_r;
  logic [LIMIT_W-1:0] fit_rest;
  logic [UNIT_W-1:0] fit_given_r;
  logic [UNIT_W-1:0] fit_capacity_r;

  // Results
  logic [UNIT_W:0] grant_after;
  logic [UNIT_W-1:0] residual_after;
  logic signed [SPEND_W-1:0] deficit_base;
  logic signed [SPEND_W-1:0] deficit_spent;
  logic signed [DEFICIT_W-1:0] deficit_after;
  logic later_add;
  logic [WEIGHTED_W-1:0] weighted;

  assign hold   = i_stall | o_hold;
  assign decide = stage_r[DECIDE_STAGE];

  always_comb begin
    // Register the inputs
    stage_nxt[0] = '0;
    stage_nxt[0].index = i_index;
    stage_nxt[0].active = i_active;
    stage_nxt[0].weight = i_weight;
    stage_nxt[0].residual = i_residual;
    stage_nxt[0].deficit = i_deficit;
    stage_nxt[0].grant = i_grant;
    stage_nxt[0].records = i_records;
    stage_nxt[0].onu = i_onu;
    stage_nxt[0].charge = i_charge;
    stage_nxt[0].fec = i_fec;
    stage_nxt[0].shift = (VARIANT == VARIANT_50G) ? i_shift : '0;
    stage_nxt[0].ploam = i_ploam;

    // Start q x w, find the room left in the records and the reach of a grant
    stage_nxt[1] = stage_r[0];
    stage_nxt[1].part_low = quantum_r[QUANTUM_HALF_W-1:0] * stage_r[0].weight;
    stage_nxt[1].part_high = quantum_r[QUANTUM_W-1:QUANTUM_HALF_W] * stage_r[0].weight;
    stage_nxt[1].room = room_in(stage_r[0].records, stage_r[0].grant);
    headroom = UNIT_W'(SPLIT_THRICE - {1'b0, stage_r[0].grant});
    stage_nxt[1].reach = (headroom < stage_r[0].residual) ? headroom : stage_r[0].residual;
    stage_nxt[1].hungry = stage_r[0].active & (stage_r[0].weight != '0)
        & (stage_r[0].residual != '0);

    // Sum q x w, add the deficit, bound a later round's share
    // A later round adds the remainder it carries, which stays 0 in a first round.
    stage_nxt[2] = stage_r[1];
    product = PRODUCT_W'(stage_r[1].part_low)
        + PRODUCT_W'({stage_r[1].part_high, QUANTUM_HALF_W'(0)});
    product_share = PRODUCT_W'(stage_r[1].part_low)
        + PRODUCT_W'({stage_r[1].part_high, QUANTUM_HALF_W'(0)}) + PRODUCT_W'(fraction_r);
    stage_nxt[2].credit = CREDIT_W'(stage_r[1].deficit) + $signed({2'b00, product});
    share_units = product_share[PRODUCT_W-1:DEFICIT_FRAC];
    stage_nxt[2].share = stage_r[1].residual;
    if (stage_r[1].room < stage_nxt[2].share) begin
      stage_nxt[2].share = stage_r[1].room;
    end
    if (SHARE_W'(stage_nxt[2].share) > share_units) begin
      stage_nxt[2].share = UNIT_W'(share_units);
    end
    stage_nxt[2].handled = stage_r[1].hungry;

    // Count the records of the grant and its reach, and the room below each record step
    // Records grow with the amount, so the records of the grant and the want are the fewer of
    // those for the reach and for the credit, and the credit is compared with the steps directly.
    grant_reach = {1'b0, stage_r[1].grant} + {1'b0, stage_r[1].reach};
    stage_nxt[2].reach_records = records_for(grant_reach);
    stage_nxt[2].past_one = {1'b0, stage_r[1].grant} > SPLIT;
    stage_nxt[2].past_two = {1'b0, stage_r[1].grant} > SPLIT_TWICE;
    stage_nxt[2].below_one = UNIT_W'(SPLIT - {1'b0, stage_r[1].grant});
    stage_nxt[2].below_two = UNIT_W'(SPLIT_TWICE - {1'b0, stage_r[1].grant});
    if (later_r) begin
      stage_nxt[2].handled = stage_r[1].hungry & (stage_r[1].records != '0)
          & (stage_r[1].room != '0);
    end

    // Bound the first round's want, count its extra records
    stage_nxt[3] = stage_r[2];
    credit_units = stage_r[2].credit[CREDIT_W-1] ? '0 : stage_r[2].credit[CREDIT_W-1:DEFICIT_FRAC];
    want = stage_r[2].reach;
    if (CREDIT_UNITS_W'(want) > credit_units) begin
      want = UNIT_W'(credit_units);
    end
    if (later_r) begin
      want = stage_r[2].share;
    end
    grant_wanted   = {1'b0, stage_r[2].grant} + {1'b0, want};
    credit_records = RECORDS_W'(1);
    if ((stage_r[2].grant == '0) && (credit_units == '0)) begin
      credit_records = RECORDS_W'(0);
    end else if (stage_r[2].past_two || (credit_units > CREDIT_UNITS_W'(stage_r[2].below_two))) begin
      credit_records = RECORDS_W'(3);
    end else if (stage_r[2].past_one || (credit_units > CREDIT_UNITS_W'(stage_r[2].below_one))) begin
      credit_records = RECORDS_W'(2);
    end
    want_records = (credit_records < stage_r[2].reach_records) ? credit_records
        : stage_r[2].reach_records;
    grant_share = {1'b0, stage_r[2].grant} + {1'b0, stage_r[2].share};
    if (later_r) begin
      want_records = records_for(grant_share);
    end
    stage_nxt[3].want = want;
    stage_nxt[3].extra = want_records - stage_r[2].records;
    stage_nxt[3].keep = (stage_r[2].room < want) ? stage_r[2].room : want;

    // Read the ONU's committed total two stages ahead of the sum
    stage_nxt[3].total = spec_granted;

    // Predict what the T-CONT is given when the capacity lasts
    // The records left only fall, so too few records now are too few at the decision.
    stage_nxt[PREDICT_STAGE] = stage_r[3];
    stage_nxt[PREDICT_STAGE].predicted = '0;
    if (stage_r[3].handled) begin
      if (later_r || (COUNT_W'(stage_r[3].extra) <= free_r)) begin
        stage_nxt[PREDICT_STAGE].predicted = stage_r[3].want;
      end else if (stage_r[3].records != '0) begin
        stage_nxt[PREDICT_STAGE].predicted = stage_r[3].keep;
      end
    end

    // Add the predictions of older T-CONTs of the same ONU and the grant decided last
    // The total was read before the T-CONT now in the given stage wrote its grant, and the
    // T-CONT in the decision stage writes its own at this edge, so both are added here.
    ahead_sum = '0;
    for (int stage = PREDICT_STAGE; stage < DECIDE_STAGE; stage++) begin
      if (valid_r[stage] && stage_r[stage].onu == stage_r[3].onu) begin
        ahead_sum = ahead_sum + SPEC_W'(stage_r[stage].predicted);
      end
    end
    if (valid_r[GIVEN_STAGE] && stage_r[GIVEN_STAGE].onu == stage_r[3].onu) begin
      ahead_sum = ahead_sum + SPEC_W'(stage_r[GIVEN_STAGE].given);
    end
    stage_nxt[PREDICT_STAGE].ahead = SPEC_W'(stage_r[3].total) + ahead_sum;
    stage_nxt[PREDICT_STAGE].ahead_top = SPEC_W'(stage_r[3].total) + ahead_sum +
        top_base(stage_r[3].ploam, stage_r[3].shift);
    stage_nxt[PREDICT_STAGE].behind = valid_r[DECIDE_STAGE]
        & (stage_r[DECIDE_STAGE].onu == stage_r[3].onu);

    // Add the grant decided behind the T-CONT, then form each total plus K - 1, saturating
    // A predicted total is exact below 2^17 whenever the prediction holds, and the stale flag
    // catches every other one.
    stage_nxt[TOTAL_STAGE] = stage_r[PREDICT_STAGE];
    behind_given = stage_r[PREDICT_STAGE].behind ? SPEC_W'(stage_r[GIVEN_STAGE].given) : '0;
    stage_nxt[TOTAL_STAGE].granted = stage_r[PREDICT_STAGE].ahead + behind_given;
    top_sum = stage_r[PREDICT_STAGE].ahead_top + behind_given;
    stage_nxt[TOTAL_STAGE].top_data = top_sat(top_sum);
    stage_nxt[TOTAL_STAGE].top_want = top_sat(top_sum + SPEC_W'(stage_r[PREDICT_STAGE].want));
    stage_nxt[TOTAL_STAGE].top_keep = top_sat(top_sum + SPEC_W'(stage_r[PREDICT_STAGE].keep));

    stage_nxt[TOTAL_STAGE+1] = stage_r[TOTAL_STAGE];

    // Take the ONU's flags and compare the predicted total with the committed one
    // The T-CONT in the decision stage reaches the one behind it through the forwarding here.
    stage_nxt[DECIDE_STAGE] = stage_r[DECIDE_STAGE-1];
    check_gap = stage_r[DECIDE_STAGE-1].granted - SPEC_W'(check_granted);
    stage_nxt[DECIDE_STAGE].holds = check_holds | (decided_same & takes);
    stage_nxt[DECIDE_STAGE].spent = check_spent | (decided_same & spent);
    stage_nxt[DECIDE_STAGE].shut = check_shut | (decided_same & shut);
    stage_nxt[DECIDE_STAGE].stale = check_gap != (decided_same ? SPEC_W'(given_now) : '0);

    // Keep the decision, pick the figure the taking is spent from
    // From here on the credit field holds the deficit in a later round, so the spend in the
    // next stage does not wait on the round flag.
    stage_nxt[GIVEN_STAGE] = decide;
    if (later_r) begin
      stage_nxt[GIVEN_STAGE].credit = CREDIT_W'(decide.deficit);
    end
    stage_nxt[GIVEN_STAGE].given = given_now;

    // Update the T-CONT's figures
    stage_nxt[LAST] = stage_r[GIVEN_STAGE];
    grant_after = {1'b0, stage_r[GIVEN_STAGE].grant} + {1'b0, stage_r[GIVEN_STAGE].given};
    residual_after = stage_r[GIVEN_STAGE].residual - stage_r[GIVEN_STAGE].given;
    deficit_base = SPEND_W'(stage_r[GIVEN_STAGE].credit);
    deficit_spent = deficit_base -
        $signed(SPEND_W'({stage_r[GIVEN_STAGE].given, DEFICIT_FRAC'(0)}));
    if (deficit_spent > DEFICIT_MAX) begin
      deficit_after = DEFICIT_MAX[DEFICIT_W-1:0];
    end else if (deficit_spent < DEFICIT_MIN) begin
      deficit_after = DEFICIT_MIN[DEFICIT_W-1:0];
    end else begin
      deficit_after = deficit_spent[DEFICIT_W-1:0];
    end
    if (stage_r[GIVEN_STAGE].handled) begin
      stage_nxt[LAST].grant = grant_after[UNIT_W-1:0];
      stage_nxt[LAST].records = records_for(grant_after);
      stage_nxt[LAST].residual = residual_after;
      stage_nxt[LAST].deficit = (residual_after == '0) ? '0 : deficit_after;
    end
    stage_nxt[LAST].unmet = stage_r[GIVEN_STAGE].handled & ~later_r
        & (stage_r[GIVEN_STAGE].given < stage_r[GIVEN_STAGE].want);
    later_add = stage_r[GIVEN_STAGE].handled & ~later_r & (residual_after != '0)
        & (grant_after != '0) & (grant_after != SPLIT) & (grant_after != SPLIT_TWICE)
        & (grant_after != SPLIT_THRICE);
  end

  // Weigh a later round's candidate with its ONU's cost factor
  assign weighted = WEIGHTED_W'(stage_r[GIVEN_STAGE].weight)
      * WEIGHTED_W'(stage_r[GIVEN_STAGE].fec ? FACTOR_FEC : FACTOR_PLAIN);

  // Calculate the charges from the predicted total

  cq_charge_calc #(
      .VARIANT(VARIANT)
  ) u_prep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (~hold),
      .i_top_data      (stage_r[TOTAL_STAGE].top_data),
      .i_top_want      (stage_r[TOTAL_STAGE].top_want),
      .i_top_keep      (stage_r[TOTAL_STAGE].top_keep),
      .i_want          (stage_r[TOTAL_STAGE].want),
      .i_keep          (stage_r[TOTAL_STAGE].keep),
      .i_fec           (stage_r[TOTAL_STAGE].fec),
      .i_shift         (stage_r[TOTAL_STAGE].shift),
      .o_cost_want_next(prep_cost_want_next),
      .o_room          (prep_room),
      .o_cost_want     (prep_cost_want),
      .o_cost_keep     (prep_cost_keep),
      .o_cost_first    (prep_cost_first)
  );

  // Committed totals and flags, and the recalculation of a stale T-CONT
  assign decided_same = valid_r[DECIDE_STAGE] & (decide.onu == stage_r[DECIDE_STAGE-1].onu);

  cq_onu_totals #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_totals (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_comp_start       (i_comp_start),
      .i_round_start      (i_round_start),
      .i_mark_valid       (i_mark_valid),
      .i_mark_onu         (i_mark_onu),
      .i_mark_units       (i_mark_units),
      .i_mark_charge      (i_mark_charge),
      .i_mark_fec         (i_mark_fec),
      .i_mark_shift       (i_mark_shift),
      .i_mark_ploam       (i_mark_ploam),
      .o_charges          (o_charges),
      .i_spec_onu         (stage_r[2].onu),
      .o_spec_granted     (spec_granted),
      .i_check_onu        (stage_r[DECIDE_STAGE-1].onu),
      .o_check_granted    (check_granted),
      .o_check_holds      (check_holds),
      .o_check_spent      (check_spent),
      .o_check_shut       (check_shut),
      .i_decide           (live & ~hold),
      .i_decide_onu       (decide.onu),
      .i_decide_given     (given_now),
      .i_decide_take      (takes),
      .i_decide_spent     (spent),
      .i_decide_shut      (shut),
      .i_repair_start     (start_data(decide.ploam, decide.shift)),
      .i_repair_want      (decide.want),
      .i_repair_keep      (decide.keep),
      .i_repair_fec       (decide.fec),
      .i_repair_shift     (decide.shift),
      .o_repair_room      (repair_room),
      .o_repair_cost_want (repair_cost_want),
      .o_repair_cost_keep (repair_cost_keep),
      .o_repair_cost_first(repair_cost_first)
  );

  // Take the recalculated charges once they are through the calculator
  assign repair_ready = repair_count_r == 2'(REPAIR_LATENCY);
  assign fit_ready = fit_count_r == 2'(FIT_LATENCY);
  assign fig_room = repair_ready ? repair_room : prep_room;
  assign fig_cost_want = repair_ready ? repair_cost_want : prep_cost_want;
  assign fig_cost_keep = repair_ready ? repair_cost_keep : prep_cost_keep;
  assign fig_cost_first = repair_ready ? repair_cost_first : prep_cost_first;

  // Form the limits the capacity is compared with, from registers alone
  // A taking pays the ONU's charge and a fill of held records does not, so every limit comes in
  // both forms and the decision picks one after the compares, off the capacity's path.
  assign block = ROOM_W'(DATA_BASE) << decide.shift;
  assign parity = ROOM_W'(PARITY_BASE) << decide.shift;
  assign capacity_wide = LIMIT_W'(capacity_r);
  assign charge_due = decide.holds ? '0 : decide.charge;
  assign limit_trim[0] = LIMIT_W'(parity);
  assign limit_trim[1] = LIMIT_W'(charge_due) + LIMIT_W'(parity);

  // Compare the capacity with every limit of both sets of charges at once
  // The prepared and the recalculated charges each get their own limits and compares, and the
  // recalculation's ready flag picks only the compare results, so its fan-out to every charge
  // bit stays off the path from the capacity to the decision.
  assign source_room = {repair_room, prep_room};
  assign source_cost_want = {repair_cost_want, prep_cost_want};
  assign source_cost_keep = {repair_cost_keep, prep_cost_keep};
  assign source_cost_first = {repair_cost_first, prep_cost_first};

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      source_limit_first[source] = LIMIT_W'(charge_due) + LIMIT_W'(source_cost_first[source]);
      source_limit_want[source] = LIMIT_W'(charge_due) + LIMIT_W'(source_cost_want[source]);
      source_limit_keep[source] = LIMIT_W'(source_cost_keep[source]);
      source_limit_room[source][0] = LIMIT_W'(source_room[source]);
      source_limit_room[source][1] = LIMIT_W'(charge_due) + LIMIT_W'(source_room[source]);
      source_first_fits[source] = capacity_wide >= source_limit_first[source];
      source_want_fits[source] = capacity_wide >= source_limit_want[source];
      source_keep_fits[source] = capacity_wide >= source_limit_keep[source];
      for (int form = 0; form < 2; form++) begin
        source_within_room[source][form] = capacity_wide <= source_limit_room[source][form];
        source_past_pad[source][form] =
            capacity_wide > source_limit_room[source][form] + LIMIT_W'(parity);
        source_past_big[source][form] = capacity_wide >=
            source_limit_room[source][form] + LIMIT_W'(parity) + LIMIT_W'(block);
      end
    end
  end

  // Pick the charges in force
  assign limit_want = source_limit_want[repair_ready];
  assign limit_keep = source_limit_keep[repair_ready];
  assign limit_room = source_limit_room[repair_ready];
  assign first_fits = source_first_fits[repair_ready];
  assign want_fits = source_want_fits[repair_ready];
  assign keep_fits = source_keep_fits[repair_ready];
  assign within_room = source_within_room[repair_ready];
  assign past_pad = source_past_pad[repair_ready];
  assign past_big = source_past_big[repair_ready];

  // Decide one T-CONT against the remaining capacity and records
  // A T-CONT with records has its ONU holding records, so the fill of held records pays no
  // charge. An ONU that came short in this round stays short, because C never grows and the
  // next unit of the ONU costs more than the C left, so its later T-CONTs get nothing. An ONU
  // refused for its charge alone stays shut to T-CONTs without records.
  assign live = valid_r[DECIDE_STAGE] & decide.handled & (decide.want != '0) & ~decide.spent
      & ~(decide.shut & (decide.records == '0));
  assign records_fit = COUNT_W'(decide.extra) <= free_r;
  assign takes = live & ~later_r & records_fit & first_fits;
  assign keeps = live & ~takes & (later_r | (decide.records != '0));
  assign full = takes ? want_fits : keep_fits;
  assign short = (takes | keeps) & ~full;
  assign refused = live & ~later_r & records_fit & ~takes;
  assign spent = short | (refused & decide.holds);
  assign shut = refused & ~decide.holds;
  assign short_form = takes;

  // Hold for a recalculation of a stale T-CONT, then for the fit of a large shortfall
  assign need_repair = live & decide.fec & decide.stale & ~repair_ready;
  assign need_fit = short & decide.fec & past_big[short_form];
  assign o_hold = need_repair | (need_fit & ~fit_ready);

  // Give what a shortfall affords below one more codeword
  always_comb begin
    short_given = UNIT_W'(capacity_wide - LIMIT_W'(short_form ? charge_due : '0));
    short_capacity = '0;
    if (decide.fec && past_pad[short_form]) begin
      short_given = UNIT_W'(capacity_wide - limit_trim[short_form]);
    end else if (decide.fec && !within_room[short_form]) begin
      short_given = UNIT_W'(fig_room);
      short_capacity = UNIT_W'(capacity_wide - limit_room[short_form]);
    end
    if (need_fit) begin
      short_given = fit_given_r;
      short_capacity = fit_capacity_r;
    end
  end

  always_comb begin
    given_now = '0;
    capacity_nxt = capacity_r;
    free_nxt = free_r;
    if (full && takes) begin
      given_now = decide.want;
      capacity_nxt = UNIT_W'(capacity_wide - limit_want);
    end else if (full && keeps) begin
      given_now = decide.keep;
      capacity_nxt = UNIT_W'(capacity_wide - limit_keep);
    end else if (short) begin
      given_now = short_given;
      capacity_nxt = short_capacity;
    end
    if (takes) begin
      free_nxt = free_r - COUNT_W'(decide.extra);
    end
  end

  // Fit the data of a large shortfall, FIT(L(d) + A) - d, beyond the open codeword
  assign fit_excess = UNIT_W'(capacity_wide - limit_room[short_form]);

  cq_codeword_div #(
      .DIVISOR(DATA_BASE + PARITY_BASE),
      .IN_W   (UNIT_W)
  ) u_fit_div (
      .i_value   (fit_excess_r),
      .i_shift   (decide.shift),
      .o_quotient(fit_blocks)
  );

  assign fit_rest = LIMIT_W'(fit_excess_r)
      - ((LIMIT_W'(fit_blocks_r) * LIMIT_W'(DATA_BASE + PARITY_BASE)) << decide.shift);

  always_ff @(posedge i_clk) begin
    if (fit_count_r == 2'd0) begin
      fit_excess_r <= fit_excess;
    end
    if (fit_count_r == 2'd1) begin
      fit_blocks_r <= fit_blocks;
    end
    if (fit_count_r == 2'd2) begin
      fit_given_r <= UNIT_W'(LIMIT_W'(fig_room)
          + ((LIMIT_W'(fit_blocks_r) * LIMIT_W'(DATA_BASE)) << decide.shift)
          + ((fit_rest > LIMIT_W'(parity)) ? fit_rest - LIMIT_W'(parity) : '0));
      fit_capacity_r <= (fit_rest > LIMIT_W'(parity)) ? '0 : UNIT_W'(fit_rest);
    end
  end

  // Count the clock cycles of each hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_count_r <= '0;
      fit_count_r <= '0;
    end else if (!hold) begin
      repair_count_r <= '0;
      fit_count_r <= '0;
    end else begin
      if (need_repair) begin
        repair_count_r <= repair_count_r + 1'b1;
      end
      if (!need_repair && need_fit && !fit_ready) begin
        fit_count_r <= fit_count_r + 1'b1;
      end
    end
  end

  // Hold the round figures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_r <= 1'b0;
      quantum_r <= '0;
      capacity_r <= '0;
      free_r <= '0;
    end else begin
      if (i_round_start) begin
        later_r   <= i_later;
        quantum_r <= i_quantum;
      end
      if (i_load) begin
        capacity_r <= i_capacity;
        free_r <= i_free_records;
      end else if (!hold) begin
        capacity_r <= capacity_nxt;
        free_r <= free_nxt;
      end
    end
  end

  // Sum the charges of a first round's takings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
    end else if (i_round_start) begin
      charged_r <= '0;
    end else if (!hold && takes) begin
      charged_r <= charged_r + UNIT_W'(charge_due);
    end
  end

  // Hand a later round's remainder on to the next T-CONT it gives to
  // The low bits of the share sum come from part_low alone, so this loop is an 8-bit add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fraction_r <= '0;
    end else if (i_round_start) begin
      fraction_r <= '0;
    end else if (!hold && valid_r[1] && later_r && stage_nxt[2].handled) begin
      fraction_r <= product_share[DEFICIT_FRAC-1:0];
    end
  end

  // Record the first unmet T-CONT and the later round's weight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_weight_r <= '0;
      unmet_any_r <= 1'b0;
      first_unmet_r <= '0;
    end else if (i_round_start) begin
      later_weight_r <= '0;
      unmet_any_r <= 1'b0;
      first_unmet_r <= '0;
    end else if (!hold && valid_r[GIVEN_STAGE]) begin
      if (later_add) begin
        later_weight_r <= later_weight_r + COST_SUM_W'(weighted);
      end
      if (stage_nxt[LAST].unmet && !unmet_any_r) begin
        unmet_any_r   <= 1'b1;
        first_unmet_r <= stage_r[GIVEN_STAGE].index;
      end
    end
  end

  // Advance valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!hold) begin
      valid_r <= {valid_r[LAST-1:0], i_valid};
    end
  end

  // Advance the payload
  always_ff @(posedge i_clk) begin
    if (!hold) begin
      for (int stage = 0; stage < SURPLUS_LATENCY; stage++) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
  end

  assign o_valid = valid_r[LAST];
  assign o_index = stage_r[LAST].index;
  assign o_given = stage_r[LAST].given;
  assign o_grant = stage_r[LAST].grant;
  assign o_records = stage_r[LAST].records;
  assign o_residual = stage_r[LAST].residual;
  assign o_deficit = stage_r[LAST].deficit;
  assign o_unmet = stage_r[LAST].unmet;
  assign o_capacity = capacity_r;
  assign o_free_records = free_r;
  assign o_later_weight = later_weight_r;
  assign o_unmet_any = unmet_any_r;
  assign o_first_unmet = first_unmet_r;
  assign o_charged = charged_r;

`ifndef SYNTHESIS
  // The checked total and the calculator's totals come from one forwarded sum
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[TOTAL_STAGE] |-> stage_r[TOTAL_STAGE].top_data == top_sat(
      stage_r[TOTAL_STAGE].granted + top_base(
          stage_r[TOTAL_STAGE].ploam, stage_r[TOTAL_STAGE].shift)
  ));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_valid, i_comp_start, i_mark_valid, i_load, i_round_start, o_hold}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_active, i_weight, i_residual, i_grant, i_records, i_onu, i_fec, i_shift, i_ploam}
  ));

  // Control only while no T-CONT is inside; the next round's first T-CONT may wait at the input
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start || i_load || i_mark_valid |-> !i_valid && valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_round_start |-> valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> !i_load && !i_round_start && !i_mark_valid);

  // C never increases inside a round, Fr never goes below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> capacity_r <= $past(
      capacity_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> free_r <= $past(free_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes |-> COUNT_W'(decide.extra) <= free_r);

  // A taking pays its charge and its cost from C and never leaves C below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && full |-> capacity_wide >= limit_want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && !hold |-> capacity_wide >= LIMIT_W'(charge_due) + LIMIT_W'(capacity_nxt));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !need_fit |-> capacity_wide >= LIMIT_W'(short_form ? charge_due : '0)
      + LIMIT_W'(short_given) + LIMIT_W'(short_capacity));

  // Nothing exceeds the want, a shortfall gives less than its target
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DECIDE_STAGE] && !hold |-> given_now <= decide.want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !hold |-> given_now < (takes ? decide.want : decide.keep));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DECIDE_STAGE] && !hold |-> capacity_r - capacity_nxt >= given_now);

  // Without FEC the charge of a unit is the unit, and a shortfall leaves no capacity
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DECIDE_STAGE] && !decide.fec |-> fig_cost_want == COST_FIG_W'(decide.want)
      && fig_cost_keep == COST_FIG_W'(decide.keep) && fig_cost_first == COST_FIG_W'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !decide.fec |-> capacity_nxt == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> decide.fec);

  // A large shortfall comes once: after any shortfall the capacity is below one codeword
  logic fitted_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      fitted_r <= 1'b0;
    end else if (need_fit && !hold) begin
      fitted_r <= 1'b1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !hold && decide.fec |-> capacity_nxt <= UNIT_W'(parity));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_fit |-> !fitted_r);

  // The holds of a computation stay within their bound
  localparam int HOLD_BOUND = 111;
  int hold_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      hold_count_r <= 0;
    end else if (o_hold) begin
      hold_count_r <= hold_count_r + 1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_count_r <= HOLD_BOUND);

  // Each hold ends within the calculator's latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold |-> ##[1:REPAIR_LATENCY+FIT_LATENCY] !o_hold);

  // Records only grow and cover the grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> {1'b0, o_grant} <= SPLIT_THRICE && o_records == records_for(
      {1'b0, o_grant}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && stage_r[2].handled |-> records_for(
      grant_wanted
  ) >= stage_r[2].records);

  // A later round gives only inside the records held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && later_r |-> !o_unmet);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) later_r |-> !takes);

  // A first round carries no remainder
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !later_r |-> fraction_r == '0);
`endif

endmodule
