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
  localparam int LAST = SURPLUS_LATENCY - 1;
  localparam int GRANTED_W = UNIT_W + 1;
  localparam int COST_FIG_W = UNIT_W + 1;
  localparam int ROOM_W = 9;
  localparam int WEIGHTED_W = WEIGHT_W + COST_W;

  // Stages of the charge: total read at stage 3, prediction and forwarded sum, running total,
  // the calculator's two stages, decision
  localparam int PREDICT_STAGE = 4;
  localparam int TOTAL_STAGE = 5;
  localparam int DECIDE_STAGE = 7;
  localparam int GIVEN_STAGE = DECIDE_STAGE + 1;
  localparam int CALC_LATENCY = 2;
  localparam int REPAIR_LATENCY = CALC_LATENCY + 1;
  localparam int FIT_LATENCY = 4;

  if (LAST != GIVEN_STAGE + 1 || DECIDE_STAGE != TOTAL_STAGE + CALC_LATENCY) begin : g_stage_check
    $error("cq_surplus_alloc stages do not match SURPLUS_LATENCY");
  end

  // Grant of three records
  localparam logic [UNIT_W:0] SPLIT_THRICE = (UNIT_W + 1)'(3 * split_units(VARIANT));

  // Pipeline payload, grouped by the stage that first sets each field
  typedef struct packed {
    cq_surplus_tcont_t      tcont;
    logic [OIDX_W-1:0]      onu;
    cq_surplus_profile_t    profile;
    // stage 1
    cq_surplus_parts_t      parts;
    // stage 2
    cq_surplus_claim_t      claim;
    // stage 3
    cq_surplus_request_t    request;
    // stage 4
    cq_surplus_prediction_t prediction;
    // stage 5
    cq_surplus_sums_t       sums;
    // stage 7
    cq_surplus_check_t      check;
    // stage 8
    logic [UNIT_W-1:0]      given;
    // stage 9
    logic                   unmet;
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
  logic [DEFICIT_FRAC-1:0] fraction_nxt;

  // Pipeline control
  // A recalculation holds the stages up to the decision at once, and the rest of the round a
  // clock cycle later through the registered o_hold: the T-CONT offered in that clock cycle waits
  // in the skid register, and the stages after the decision go on by one, leaving a bubble
  // behind the decision that its next result fills. A fit holds the whole round from the clock
  // cycle after its T-CONT is decided, through o_hold alone.
  logic decide_hold;
  logic front_advance;
  logic back_advance;
  logic repair_hold_r;
  logic hold_r;
  logic skid_valid_r;
  stage_t skid_r;
  stage_t entry;
  logic entry_valid;

  // Pipeline
  logic [LAST:0] valid_r;
  stage_t stage_r[SURPLUS_LATENCY];
  stage_t stage_nxt[SURPLUS_LATENCY];
  stage_t decide;

  // Work of stages 1 to 5
  logic [GRANTED_W-1:0] spec_granted;
  logic [UNIT_W-1:0] spec_pending;
  cq_surplus_parts_t parts;
  cq_surplus_claim_t claim;
  cq_surplus_request_t request;
  cq_surplus_prediction_t prediction;
  cq_surplus_sums_t sums;
  logic [2:0] older_same;
  logic last_same;
  logic [2:0][UNIT_W-1:0] older_predicted;

  // Charges of the T-CONT in the decision stage, prepared and recalculated, and the room in force
  logic [ROOM_W-1:0] prep_room;
  logic [ROOM_W:0] prep_room_pad;
  logic [ROOM_W:0] prep_room_big;
  logic [COST_FIG_W-1:0] prep_cost_want;
  logic [COST_FIG_W-1:0] prep_cost_keep;
  logic [COST_FIG_W-1:0] prep_cost_first;
  logic [ROOM_W-1:0] repair_room;
  logic [ROOM_W:0] repair_room_pad;
  logic [ROOM_W:0] repair_room_big;
  logic [COST_FIG_W-1:0] repair_cost_want;
  logic [COST_FIG_W-1:0] repair_cost_keep;
  logic [COST_FIG_W-1:0] repair_cost_first;
  logic [ROOM_W-1:0] room;
  logic [GRANTED_W-1:0] check_granted;
  logic check_holds;
  logic check_spent;
  logic check_shut;

  // Decision
  cq_surplus_check_t check;
  logic live;
  logic takes;
  logic spent;
  logic shut;
  logic need_repair;
  logic need_fit;
  logic [GRANTED_W-1:0] repair_committed;
  logic [UNIT_W-1:0] repair_forward;
  logic [SURPLUS_BASE_W-1:0] repair_base;
  logic [UNIT_W-1:0] given_now;
  logic [1:0] repair_count_r;
  logic repair_due;
  logic repair_ready_r;

  // Fit of a large shortfall, a step in each of the clock cycles it holds the round
  logic fit_start;
  logic fitting;
  logic fit_done;
  logic [1:0][UNIT_W-1:0] fit_excess;
  logic [UNIT_W-1:0] fit_given;
  logic [UNIT_W-1:0] fit_capacity;

  // The decision last taken, written into the ONU's total and flags a clock cycle later
  logic write_r;
  logic [OIDX_W-1:0] last_onu_r;
  logic [GRANTED_W:0] last_total_r;
  logic [UNIT_W-1:0] last_given_r;
  logic last_take_r;
  logic last_spent_r;
  logic last_shut_r;

  // Results
  cq_surplus_tcont_t tcont_after;
  logic unmet;
  logic later_add;
  logic [WEIGHTED_W-1:0] weighted;

  // Advance the stages up to the decision unless it holds, and the rest with the round
  // While a recalculation's hold is seen outside the stall from outside changes nothing inside,
  // as nothing is taken or handed on; the stages up to the decision then take the skid register
  // and fill the bubble.
  assign front_advance = ~decide_hold & ~fitting & (repair_hold_r | ~i_stall);
  assign back_advance = ~i_stall & ~hold_r;
  assign fit_start = need_fit & front_advance;
  assign decide = stage_r[DECIDE_STAGE];

  // Find the shares, wants and keeps of stages 1 to 3
  cq_surplus_share #(
      .VARIANT(VARIANT)
  ) u_share (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_later     (later_r),
      .i_quantum   (quantum_r),
      .i_fraction  (fraction_r),
      .i_active_0  (stage_r[0].tcont.active),
      .i_weight_0  (stage_r[0].tcont.weight),
      .i_residual_0(stage_r[0].tcont.residual),
      .i_grant_0   (stage_r[0].tcont.grant),
      .i_records_0 (stage_r[0].tcont.records),
      .o_parts_1   (parts),
      .i_deficit_1 (stage_r[1].tcont.deficit),
      .i_residual_1(stage_r[1].tcont.residual),
      .i_grant_1   (stage_r[1].tcont.grant),
      .i_records_1 (stage_r[1].tcont.records),
      .i_parts_1   (stage_r[1].parts),
      .o_claim_2   (claim),
      .o_fraction  (fraction_nxt),
      .i_valid_2   (valid_r[2]),
      .i_grant_2   (stage_r[2].tcont.grant),
      .i_records_2 (stage_r[2].tcont.records),
      .i_room_2    (stage_r[2].parts.room),
      .i_reach_2   (stage_r[2].parts.reach),
      .i_claim_2   (stage_r[2].claim),
      .i_total     (spec_granted),
      .i_pending   (spec_pending),
      .i_older_same(older_same),
      .i_last_same (last_same),
      .o_request_3 (request)
  );

  // Keep the grant decided last with the committed total read, if its write is still on its way,
  // and find the T-CONTs ahead whose grants the predicted total is to add in stage 4: those that
  // will be in stages 4 to 6 then, and the one decided as this one enters stage 3
  assign spec_pending = (write_r && last_onu_r == stage_r[2].onu) ? last_given_r : '0;
  assign last_same = stage_r[DECIDE_STAGE].onu == stage_r[2].onu;

  always_comb begin
    for (int older = 0; older < 3; older++) begin
      older_same[older] = valid_r[3+older] & (stage_r[3+older].onu == stage_r[2].onu);
    end
  end

  // Predict the totals of stages 4 and 5
  always_comb begin
    for (int older = 0; older < 3; older++) begin
      older_predicted[older] = stage_r[PREDICT_STAGE+older].prediction.predicted;
    end
  end

  cq_surplus_predict #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_predict (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_later          (later_r),
      .i_free_records   (free_r),
      .i_handled_3      (stage_r[3].claim.handled),
      .i_records_3      (stage_r[3].tcont.records),
      .i_onu_3          (stage_r[3].onu),
      .i_ploam_3        (stage_r[3].profile.ploam),
      .i_shift_3        (stage_r[3].profile.shift),
      .i_request_3      (stage_r[3].request),
      .i_older_predicted(older_predicted),
      .i_decide_valid   (valid_r[DECIDE_STAGE]),
      .i_decide_onu     (decide.onu),
      .i_last_given     (last_given_r),
      .o_prediction_4   (prediction),
      .i_valid_4        (valid_r[PREDICT_STAGE]),
      .i_ploam_4        (stage_r[PREDICT_STAGE].profile.ploam),
      .i_shift_4        (stage_r[PREDICT_STAGE].profile.shift),
      .i_want_4         (stage_r[PREDICT_STAGE].request.want),
      .i_keep_4         (stage_r[PREDICT_STAGE].request.keep),
      .i_ahead_4        (stage_r[PREDICT_STAGE].prediction.ahead),
      .i_ahead_top_4    (stage_r[PREDICT_STAGE].prediction.ahead_top),
      .i_behind_4       (stage_r[PREDICT_STAGE].prediction.behind),
      .o_sums_5         (sums)
  );

  // Calculate the charges from the predicted total
  cq_charge_calc #(
      .VARIANT(VARIANT)
  ) u_prep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (front_advance),
      .i_clear      (repair_count_r == 2'(REPAIR_LATENCY - 1)),
      .i_top_data   (stage_r[TOTAL_STAGE].sums.top_data),
      .i_scaled_data(stage_r[TOTAL_STAGE].sums.scaled_data),
      .i_scaled_want(stage_r[TOTAL_STAGE].sums.scaled_want),
      .i_scaled_keep(stage_r[TOTAL_STAGE].sums.scaled_keep),
      .i_want       (stage_r[TOTAL_STAGE].request.want),
      .i_keep       (stage_r[TOTAL_STAGE].request.keep),
      .i_fec        (stage_r[TOTAL_STAGE].profile.fec),
      .i_shift      (stage_r[TOTAL_STAGE].profile.shift),
      .o_room       (prep_room),
      .o_room_pad   (prep_room_pad),
      .o_room_big   (prep_room_big),
      .o_cost_want  (prep_cost_want),
      .o_cost_keep  (prep_cost_keep),
      .o_cost_first (prep_cost_first)
  );

  // Decide the T-CONT in stage 7 against the capacity and the records left
  cq_surplus_decide #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_decide (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_comp_start       (i_comp_start),
      .i_load             (i_load),
      .i_later            (later_r),
      .i_hold             (~front_advance),
      .i_fitting          (fitting),
      .i_capacity         (capacity_r),
      .i_free_records     (free_r),
      .i_last_pending     (write_r),
      .i_last_onu         (last_onu_r),
      .i_last_given       (last_given_r),
      .i_last_take        (last_take_r),
      .i_last_spent       (last_spent_r),
      .i_last_shut        (last_shut_r),
      .i_onu_6            (stage_r[DECIDE_STAGE-1].onu),
      .i_charge_6         (stage_r[DECIDE_STAGE-1].profile.charge),
      .i_ploam_6          (stage_r[DECIDE_STAGE-1].profile.ploam),
      .i_shift_6          (stage_r[DECIDE_STAGE-1].profile.shift),
      .i_check_granted    (check_granted),
      .i_check_holds      (check_holds),
      .i_check_spent      (check_spent),
      .i_check_shut       (check_shut),
      .o_check_7          (check),
      .i_valid            (valid_r[DECIDE_STAGE]),
      .i_onu              (decide.onu),
      .i_handled          (decide.claim.handled),
      .i_records          (decide.tcont.records),
      .i_fec              (decide.profile.fec),
      .i_shift            (decide.profile.shift),
      .i_want             (decide.request.want),
      .i_extra            (decide.request.extra),
      .i_keep             (decide.request.keep),
      .i_granted          (decide.sums.granted),
      .i_check            (decide.check),
      .i_room             (prep_room),
      .i_room_pad         (prep_room_pad),
      .i_room_big         (prep_room_big),
      .i_cost_want        (prep_cost_want),
      .i_cost_keep        (prep_cost_keep),
      .i_cost_first       (prep_cost_first),
      .i_repair_room      (repair_room),
      .i_repair_room_pad  (repair_room_pad),
      .i_repair_room_big  (repair_room_big),
      .i_repair_cost_want (repair_cost_want),
      .i_repair_cost_keep (repair_cost_keep),
      .i_repair_cost_first(repair_cost_first),
      .i_repair_ready     (repair_ready_r),
      .o_hold             (decide_hold),
      .o_need_repair      (need_repair),
      .o_repair_committed (repair_committed),
      .o_repair_forward   (repair_forward),
      .o_repair_base      (repair_base),
      .o_live             (live),
      .o_takes            (takes),
      .o_spent            (spent),
      .o_shut             (shut),
      .o_need_fit         (need_fit),
      .o_given            (given_now),
      .o_capacity         (capacity_nxt),
      .o_free_records     (free_nxt),
      .o_excess           (fit_excess),
      .o_room             (room)
  );

  // Fit a large shortfall over the next clock cycles, while the round holds
  cq_surplus_fit #(
      .VARIANT(VARIANT)
  ) u_fit (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (fit_start),
      .i_form    (takes),
      .i_excess  (fit_excess),
      .i_room    (room),
      .i_shift   (decide.profile.shift),
      .o_fitting (fitting),
      .o_done    (fit_done),
      .o_given   (fit_given),
      .o_capacity(fit_capacity)
  );

  // Committed totals and flags, and the recalculation of a stale T-CONT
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
      .i_decide           (write_r),
      .i_decide_onu       (last_onu_r),
      .i_decide_total     (last_total_r),
      .i_decide_given     (last_given_r),
      .i_decide_take      (last_take_r),
      .i_decide_spent     (last_spent_r),
      .i_decide_shut      (last_shut_r),
      .i_repair_due       (repair_due),
      .i_repair_committed (repair_committed),
      .i_repair_forward   (repair_forward),
      .i_repair_base      (repair_base),
      .i_repair_want      (decide.request.want),
      .i_repair_keep      (decide.request.keep),
      .i_repair_fec       (decide.profile.fec),
      .i_repair_shift     (decide.profile.shift),
      .o_repair_room      (repair_room),
      .o_repair_room_pad  (repair_room_pad),
      .o_repair_room_big  (repair_room_big),
      .o_repair_cost_want (repair_cost_want),
      .o_repair_cost_keep (repair_cost_keep),
      .o_repair_cost_first(repair_cost_first)
  );

  // Take a T-CONT from the input, or from the skid register after a hold
  always_comb begin
    entry = '0;
    entry.tcont.index = i_index;
    entry.tcont.active = i_active;
    entry.tcont.weight = i_weight;
    entry.tcont.residual = i_residual;
    entry.tcont.deficit = i_deficit;
    entry.tcont.grant = i_grant;
    entry.tcont.records = i_records;
    entry.onu = i_onu;
    entry.profile.charge = i_charge;
    entry.profile.fec = i_fec;
    entry.profile.shift = (VARIANT == VARIANT_50G) ? i_shift : '0;
    entry.profile.ploam = i_ploam;
  end

  assign entry_valid = repair_hold_r ? skid_valid_r : i_valid;

  always_comb begin
    // Register the inputs
    stage_nxt[0] = repair_hold_r ? skid_r : entry;

    // Carry each T-CONT on with the work of its stage
    stage_nxt[1] = stage_r[0];
    stage_nxt[1].parts = parts;
    stage_nxt[2] = stage_r[1];
    stage_nxt[2].claim = claim;
    stage_nxt[3] = stage_r[2];
    stage_nxt[3].request = request;
    stage_nxt[PREDICT_STAGE] = stage_r[3];
    stage_nxt[PREDICT_STAGE].prediction = prediction;
    stage_nxt[TOTAL_STAGE] = stage_r[PREDICT_STAGE];
    stage_nxt[TOTAL_STAGE].sums = sums;
    stage_nxt[TOTAL_STAGE+1] = stage_r[TOTAL_STAGE];
    stage_nxt[DECIDE_STAGE] = stage_r[DECIDE_STAGE-1];
    stage_nxt[DECIDE_STAGE].check = check;

    // Keep the decision, pick the figure the taking is spent from
    // From here on the credit field holds the deficit in a later round, so the spend in the
    // next stage does not wait on the round flag.
    stage_nxt[GIVEN_STAGE] = decide;
    if (later_r) begin
      stage_nxt[GIVEN_STAGE].claim.credit = SURPLUS_CREDIT_W'(decide.tcont.deficit);
    end
    stage_nxt[GIVEN_STAGE].given = given_now;

    // Update the T-CONT's figures
    stage_nxt[LAST] = stage_r[GIVEN_STAGE];
    stage_nxt[LAST].tcont = tcont_after;
    stage_nxt[LAST].unmet = unmet;
  end

  // Find the T-CONT's new figures and its weight in a later round
  cq_surplus_update #(
      .VARIANT(VARIANT)
  ) u_update (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_advance  (back_advance),
      .i_later    (later_r),
      .i_valid    (valid_r[GIVEN_STAGE]),
      .i_tcont    (stage_r[GIVEN_STAGE].tcont),
      .i_handled  (stage_r[GIVEN_STAGE].claim.handled),
      .i_credit   (stage_r[GIVEN_STAGE].claim.credit),
      .i_want     (stage_r[GIVEN_STAGE].request.want),
      .i_fec      (stage_r[GIVEN_STAGE].profile.fec),
      .i_given    (stage_r[GIVEN_STAGE].given),
      .o_tcont    (tcont_after),
      .o_unmet    (unmet),
      .o_later_add(later_add),
      .o_weighted (weighted)
  );

  // Hold the round a clock cycle after a recalculation starts, and keep the T-CONT offered
  // meanwhile; hold it through a fit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_hold_r <= 1'b0;
      hold_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      repair_hold_r <= decide_hold & (repair_hold_r | ~i_stall);
      hold_r <= (decide_hold & (repair_hold_r | ~i_stall)) | fit_start | (fitting & ~fit_done);
      if (!hold_r) begin
        skid_valid_r <= i_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold_r) begin
      skid_r <= entry;
    end
  end

  // Keep the decision taken, for the write into its ONU's total and flags and for the forwarding
  // The grant stays until the next decision, and is 0 unless the T-CONT took or was given units.
  // The write takes the total the ONU holds before the grant, the committed one with the grant
  // decided as the T-CONT entered the decision stage. A large shortfall's grant comes with its
  // fit, and so does its write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= (live & front_advance & ~need_fit) | fit_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      last_onu_r <= decide.onu;
      last_total_r <= (GRANTED_W + 1)'(prefix_sum(
          PREFIX_W'(repair_committed), PREFIX_W'(repair_forward), 1'b0
      ));
      last_given_r <= given_now;
      last_take_r <= takes;
      last_spent_r <= spent;
      last_shut_r <= shut;
    end else if (fit_done) begin
      last_given_r <= fit_given;
    end
  end

  // Count the clock cycles of a recalculation, and mark its charges ready in the last
  // The recalculated charges stay until the decision takes them and are zero otherwise, and the
  // prepared ones are cleared as they come, so the decision takes the OR of the two and no select
  // fans out ahead of its compares.
  assign repair_due = ~front_advance
      & (repair_ready_r | (need_repair & (repair_count_r == 2'(REPAIR_LATENCY - 1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_count_r <= '0;
      repair_ready_r <= 1'b0;
    end else begin
      repair_ready_r <= repair_due;
      if (front_advance) begin
        repair_count_r <= '0;
      end else if (need_repair) begin
        repair_count_r <= repair_count_r + 1'b1;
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
      end else if (front_advance) begin
        capacity_r <= capacity_nxt;
        free_r <= free_nxt;
      end else if (fit_done) begin
        capacity_r <= fit_capacity;
      end
    end
  end

  // Sum the charges of a first round's takings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
    end else if (i_round_start) begin
      charged_r <= '0;
    end else if (front_advance && takes) begin
      charged_r <= charged_r + UNIT_W'(decide.check.due);
    end
  end

  // Hand a later round's remainder on to the next T-CONT it gives to
  // The low bits of the share sum come from part_low alone, so this loop is an 8-bit add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fraction_r <= '0;
    end else if (i_round_start) begin
      fraction_r <= '0;
    end else if (front_advance && valid_r[1] && later_r && stage_nxt[2].claim.handled) begin
      fraction_r <= fraction_nxt;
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
    end else if (back_advance && valid_r[GIVEN_STAGE]) begin
      if (later_add) begin
        later_weight_r <= later_weight_r + COST_SUM_W'(weighted);
      end
      if (stage_nxt[LAST].unmet && !unmet_any_r) begin
        unmet_any_r   <= 1'b1;
        first_unmet_r <= stage_r[GIVEN_STAGE].tcont.index;
      end
    end
  end

  // Advance valid: the stages up to the decision, the given stage when it goes on or holds a
  // bubble, the last stage with the round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (front_advance) begin
        valid_r[DECIDE_STAGE:0] <= {valid_r[DECIDE_STAGE-1:0], entry_valid};
      end
      if (back_advance || repair_hold_r) begin
        valid_r[GIVEN_STAGE] <= valid_r[DECIDE_STAGE] & front_advance;
      end
      if (back_advance) begin
        valid_r[LAST] <= valid_r[GIVEN_STAGE];
      end
    end
  end

  // Advance the payload
  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      for (int stage = 0; stage <= DECIDE_STAGE; stage++) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
    if (back_advance || repair_hold_r) begin
      stage_r[GIVEN_STAGE] <= stage_nxt[GIVEN_STAGE];
    end else if (fit_done) begin
      stage_r[GIVEN_STAGE].given <= fit_given;
    end
    if (back_advance) begin
      stage_r[LAST] <= stage_nxt[LAST];
    end
  end

  assign o_hold = hold_r;
  assign o_valid = valid_r[LAST];
  assign o_index = stage_r[LAST].tcont.index;
  assign o_given = stage_r[LAST].given;
  assign o_grant = stage_r[LAST].tcont.grant;
  assign o_records = stage_r[LAST].tcont.records;
  assign o_residual = stage_r[LAST].tcont.residual;
  assign o_deficit = stage_r[LAST].tcont.deficit;
  assign o_unmet = stage_r[LAST].unmet;
  assign o_capacity = capacity_r;
  assign o_free_records = free_r;
  assign o_later_weight = later_weight_r;
  assign o_unmet_any = unmet_any_r;
  assign o_first_unmet = first_unmet_r;
  assign o_charged = charged_r;

`ifndef SYNTHESIS
  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_valid, i_comp_start, i_mark_valid, i_load, i_round_start, o_hold, decide_hold}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_active, i_weight, i_residual, i_grant, i_records, i_onu, i_fec, i_shift, i_ploam}
  ));

  // Control only while no T-CONT is inside; the next round's first T-CONT may wait at the input
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start || i_load || i_mark_valid |-> !i_valid && valid_r == '0 && !fitting
      && !(repair_hold_r && skid_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_round_start |-> valid_r == '0 && !fitting && !(repair_hold_r && skid_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> !i_load && !i_round_start && !i_mark_valid);

  // The round holds a clock cycle after a recalculation or a fit starts, for as many clock
  // cycles, and the given stage holds a bubble behind a recalculation and the fitted T-CONT
  // through its fit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_stall && !hold_r |=> hold_r == $past(
      decide_hold || fit_start
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fit_start |=> hold_r [* FIT_LATENCY] ##1 !hold_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      repair_hold_r |-> !valid_r[GIVEN_STAGE] && decide.profile.fec);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fitting |-> valid_r[GIVEN_STAGE]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fit_done |-> fit_capacity <= capacity_r && fit_given <= stage_r[GIVEN_STAGE].request.want);

  // The holds of a computation stay within their bound, each within a recalculation and a fit
  localparam int HOLD_BOUND = 112;
  int hold_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      hold_count_r <= 0;
    end else if (o_hold) begin
      hold_count_r <= hold_count_r + 1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_count_r <= HOLD_BOUND);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold |-> ##[1:REPAIR_LATENCY+FIT_LATENCY] !o_hold);

  // The recalculated charges are ready when the calculator has had its clock cycles, and the
  // charges of one calculator are zero while the other's are in force
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      repair_ready_r == (repair_count_r == 2'(REPAIR_LATENCY)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DECIDE_STAGE] && repair_ready_r |-> {
      prep_room, prep_room_pad, prep_room_big, prep_cost_want, prep_cost_keep, prep_cost_first
  } == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DECIDE_STAGE] && !repair_ready_r |-> {
      repair_room,
      repair_room_pad,
      repair_room_big,
      repair_cost_want,
      repair_cost_keep,
      repair_cost_first
  } == '0);

  // The decision is written into its ONU's total a clock cycle later, a large shortfall's once
  // its fit is done
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live && front_advance && !need_fit |=> write_r && last_onu_r == $past(
      decide.onu
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fit_start |=> !write_r [* FIT_LATENCY] ##1 write_r);

  // C never increases inside a round, Fr never goes below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> capacity_r <= $past(
      capacity_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> free_r <= $past(free_r));

  // Records only grow and cover the grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> {1'b0, o_grant} <= SPLIT_THRICE && o_records == surplus_records(
      VARIANT, {1'b0, o_grant}
  ));

  // A later round gives only inside the records held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && later_r |-> !o_unmet);

  // A first round carries no remainder
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !later_r |-> fraction_r == '0);
`endif

endmodule
