// Surplus decision stage

module cq_surplus_decide
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int ONUS_PER_PORT = 256,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int GRANTED_W = UNIT_W + 1,
    localparam int COST_FIG_W = UNIT_W + 1,
    localparam int ROOM_W = 9
) (
    // Clock, reset and control, for the assertions only
    input logic i_clk,
    input logic i_rst_n,
    input logic i_comp_start,
    input logic i_load,

    // Round figures, and whether the decision stage holds or a fit is under way
    input logic               i_later,
    input logic               i_hold,
    input logic               i_fitting,
    input logic [ UNIT_W-1:0] i_capacity,
    input logic [COUNT_W-1:0] i_free_records,

    // The grant decided last and whether its write is still on its way into the ONU's total
    input logic              i_last_pending,
    input logic [OIDX_W-1:0] i_last_onu,
    input logic [UNIT_W-1:0] i_last_given,
    input logic              i_last_take,
    input logic              i_last_spent,
    input logic              i_last_shut,

    // The T-CONT entering the decision stage, and the flags and committed total of its ONU
    input  logic              [   OIDX_W-1:0] i_onu_6,
    input  logic              [     UNIT_W:0] i_charge_6,
    input  logic                              i_ploam_6,
    input  logic              [  SHIFT_W-1:0] i_shift_6,
    input  logic              [GRANTED_W-1:0] i_check_granted,
    input  logic                              i_check_holds,
    input  logic                              i_check_spent,
    input  logic                              i_check_shut,
    output cq_surplus_check_t                 o_check_7,

    // The T-CONT in the decision stage, its predicted total and the charges prepared from it
    input logic                                  i_valid,
    input logic              [       OIDX_W-1:0] i_onu,
    input logic                                  i_handled,
    input logic              [              1:0] i_records,
    input logic                                  i_fec,
    input logic              [      SHIFT_W-1:0] i_shift,
    input logic              [       UNIT_W-1:0] i_want,
    input logic              [              1:0] i_extra,
    input logic              [       UNIT_W-1:0] i_keep,
    input logic              [SURPLUS_SUM_W-1:0] i_granted,
    input cq_surplus_check_t                     i_check,
    input logic              [       ROOM_W-1:0] i_room,
    input logic              [         ROOM_W:0] i_room_pad,
    input logic              [         ROOM_W:0] i_room_big,
    input logic              [   COST_FIG_W-1:0] i_cost_want,
    input logic              [   COST_FIG_W-1:0] i_cost_keep,
    input logic              [   COST_FIG_W-1:0] i_cost_first,

    // Its charges recalculated from its ONU's committed total, in force once ready; each set is
    // zero while the other is in force
    input logic [    ROOM_W-1:0] i_repair_room,
    input logic [      ROOM_W:0] i_repair_room_pad,
    input logic [      ROOM_W:0] i_repair_room_big,
    input logic [COST_FIG_W-1:0] i_repair_cost_want,
    input logic [COST_FIG_W-1:0] i_repair_cost_keep,
    input logic [COST_FIG_W-1:0] i_repair_cost_first,
    input logic                  i_repair_ready,

    // Hold for a recalculation, and its operands: the committed total, the grant it still lacks
    // and the burst's start data plus the codeword data less one
    output logic                      o_hold,
    output logic                      o_need_repair,
    output logic [     GRANTED_W-1:0] o_repair_committed,
    output logic [        UNIT_W-1:0] o_repair_forward,
    output logic [SURPLUS_BASE_W-1:0] o_repair_base,

    // Decision; a large shortfall gives its grant and C with its fit a few clock cycles later, from
    // the capacity left above the open codeword with and without the charge
    output logic                           o_live,
    output logic                           o_takes,
    output logic                           o_spent,
    output logic                           o_shut,
    output logic                           o_need_fit,
    output logic [ UNIT_W-1:0]             o_given,
    output logic [ UNIT_W-1:0]             o_capacity,
    output logic [COUNT_W-1:0]             o_free_records,
    output logic [        1:0][UNIT_W-1:0] o_excess,
    output logic [ ROOM_W-1:0]             o_room
);

  localparam int SPEC_W = SURPLUS_SUM_W;
  localparam int LIMIT_W = UNIT_W + 3;
  localparam int DIFF_W = UNIT_W + 2;
  localparam int CALC_LATENCY = 2;
  localparam int REPAIR_LATENCY = CALC_LATENCY + 1;
  localparam logic [GRANTED_W-1:0] GRANTED_MAX = '1;

  // Codeword figures at rate shift 0
  localparam int DATA_BASE = fec_data(VARIANT, 0);
  localparam int PARITY_BASE = fec_parity(VARIANT, 0);

  // A sum a + b equals c, found without a carry chain
  // a + b = c exactly when a + b + ~c is all ones, and a carry-save sum x + y is all ones
  // exactly when x ^ y is, since no carry can come of it then.
  function automatic logic sum_equals(input logic [SPEC_W-1:0] a, input logic [SPEC_W-1:0] b,
                                      input logic [SPEC_W-1:0] c);
    logic [SPEC_W-1:0] half;
    logic [SPEC_W-1:0] carry;
    half  = a ^ b ^ ~c;
    carry = {(SPEC_W - 1)'((a & b) | (a & ~c) | (b & ~c)), 1'b0};
    return &(half ^ carry);
  endfunction

  // c - a - b with a carry-save sum and a parallel-prefix carry
  // The sign and every bit of the difference come after a few gate levels, not after a carry
  // chain through every bit: c + ~a + ~b + 2 is summed to two words, the shifted carries taking
  // one +1 in their free low bit and the carry in the other.
  function automatic logic [DIFF_W-1:0] difference(
      input logic [DIFF_W-1:0] c, input logic [DIFF_W-1:0] a, input logic [DIFF_W-1:0] b);
    logic [DIFF_W-1:0] half;
    logic [DIFF_W-1:0] carry;
    half  = c ^ ~a ^ ~b;
    carry = {(DIFF_W - 1)'((c & ~a) | (c & ~b) | (~a & ~b)), 1'b1};
    return DIFF_W'(prefix_sum(PREFIX_W'(half), PREFIX_W'(carry), 1'b1));
  endfunction

  // Check of the T-CONT entering the decision stage
  logic pending_same;
  logic decided_same;
  logic holds_next;
  logic [GRANTED_W:0] committed_sum;

  // The prediction checked against the ONU's total
  logic [UNIT_W-1:0] forward_given;
  logic stale;
  logic repair_ready;

  // Charges in force
  logic [ROOM_W-1:0] room;
  logic [ROOM_W:0] room_pad;
  logic [ROOM_W:0] room_big;
  logic [COST_FIG_W-1:0] cost_want;
  logic [COST_FIG_W-1:0] cost_keep;
  logic [COST_FIG_W-1:0] cost_first;

  // Differences of the capacity and each limit, with or without the ONU's charge
  // C is below 2^16, so a difference is taken of the low 16 bits of each limit's parts, and a
  // part at 2^16 or above makes it negative by itself.
  logic [ROOM_W-1:0] parity;
  logic [DIFF_W-1:0] capacity_wide;
  logic [1:0][DIFF_W-1:0] form_charge;
  logic charge_over;
  logic [DIFF_W-1:0] diff_first;
  logic [DIFF_W-1:0] diff_want;
  logic [DIFF_W-1:0] diff_keep;
  logic [UNIT_W-1:0] capacity_want;
  logic [UNIT_W-1:0] capacity_keep;
  logic [1:0][DIFF_W-1:0] diff_rest;
  logic [1:0][DIFF_W-1:0] diff_room;
  logic [1:0][DIFF_W-1:0] diff_inside;
  logic [1:0][DIFF_W-1:0] diff_pad;
  logic [1:0][DIFF_W-1:0] diff_big;
  logic [1:0][DIFF_W-1:0] diff_trim;

  // Decision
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
  logic [1:0][UNIT_W-1:0] short_given;
  logic [1:0][UNIT_W-1:0] short_capacity;
  logic keep_ready;
  logic [UNIT_W-1:0] take_given;
  logic [UNIT_W-1:0] take_capacity;
  logic [UNIT_W-1:0] keep_given;
  logic [UNIT_W-1:0] keep_capacity;
  logic [UNIT_W-1:0] given_now;
  logic [UNIT_W-1:0] capacity_nxt;
  logic [COUNT_W-1:0] free_nxt;

  // Take the ONU's flags, committed total and charge, with the grants its registers still lack
  // The write of the grant decided a clock cycle ago may still be on its way, and the T-CONT in
  // the decision stage decides at this edge; its grant is added in the decision stage itself.
  assign pending_same = i_last_pending & (i_last_onu == i_onu_6);
  assign decided_same = i_valid & (i_onu == i_onu_6);
  assign holds_next = i_check_holds | (pending_same & i_last_take) | (decided_same & takes);
  assign committed_sum = {1'b0, i_check_granted}
      + (GRANTED_W + 1)'(pending_same ? i_last_given : '0);
  assign o_check_7.holds = holds_next;
  assign o_check_7.spent = i_check_spent | (pending_same & i_last_spent) | (decided_same & spent);
  assign o_check_7.shut = i_check_shut | (pending_same & i_last_shut) | (decided_same & shut);
  assign o_check_7.forward = decided_same;
  assign o_check_7.committed = committed_sum[GRANTED_W] ? GRANTED_MAX
      : committed_sum[GRANTED_W-1:0];
  assign o_check_7.due = holds_next ? '0 : i_charge_6;
  assign o_check_7.base = SURPLUS_BASE_W'(surplus_start(
      VARIANT, i_ploam_6, i_shift_6
  )) + (SURPLUS_BASE_W'(DATA_BASE) << i_shift_6) - 1'b1;

  // Check the predicted total against the committed one
  // The grant decided as the T-CONT entered this stage is the last one decided, as no other is
  // decided while it is here.
  assign forward_given = i_check.forward ? i_last_given : '0;
  assign stale = !sum_equals(SPEC_W'(i_check.committed), SPEC_W'(forward_given), i_granted);
  assign repair_ready = i_repair_ready;

  // Take the charges in force, the recalculated ones once they are through the calculator
  // Each set is zero while the other is in force, so an OR takes them, with no select.
  assign room = i_repair_room | i_room;
  assign room_pad = i_repair_room_pad | i_room_pad;
  assign room_big = i_repair_room_big | i_room_big;
  assign cost_want = i_repair_cost_want | i_cost_want;
  assign cost_keep = i_repair_cost_keep | i_cost_keep;
  assign cost_first = i_repair_cost_first | i_cost_first;

  // Subtract every limit from the capacity at once, each difference's sign its compare
  // The limits are sums of two registers, the charge due and a charge in force, and each
  // difference takes them in one sum, so the capacity goes through one subtract before the
  // decision picks among the results. A taking pays the charge and a fill of held records does
  // not, so each limit of a shortfall comes in both forms, picked after the subtract.
  assign parity = ROOM_W'(PARITY_BASE) << i_shift;
  assign capacity_wide = DIFF_W'(i_capacity);
  assign form_charge = {DIFF_W'(i_check.due[UNIT_W-1:0]), DIFF_W'(0)};
  assign charge_over = i_check.due[UNIT_W];
  assign diff_first = difference(capacity_wide, form_charge[1], DIFF_W'(cost_first[UNIT_W-1:0]));
  assign diff_want = difference(capacity_wide, form_charge[1], DIFF_W'(cost_want[UNIT_W-1:0]));
  assign diff_keep = difference(capacity_wide, '0, DIFF_W'(cost_keep[UNIT_W-1:0]));
  assign first_fits = !diff_first[DIFF_W-1] && !charge_over && !cost_first[UNIT_W];
  assign want_fits = !diff_want[DIFF_W-1] && !charge_over && !cost_want[UNIT_W];
  assign keep_fits = !diff_keep[DIFF_W-1] && !cost_keep[UNIT_W];
  assign capacity_want = UNIT_W'(diff_want);
  assign capacity_keep = UNIT_W'(diff_keep);

  always_comb begin
    for (int form = 0; form < 2; form++) begin
      diff_rest[form] = difference(capacity_wide, form_charge[form], '0);
      diff_room[form] = difference(capacity_wide, form_charge[form], DIFF_W'(room));
      diff_inside[form] = difference(capacity_wide, form_charge[form], DIFF_W'(room) + 1'b1);
      diff_pad[form] = difference(capacity_wide, form_charge[form], DIFF_W'(room_pad));
      diff_big[form] = difference(capacity_wide, form_charge[form], DIFF_W'(room_big));
      diff_trim[form] = difference(capacity_wide, form_charge[form], DIFF_W'(parity));
      within_room[form] = diff_inside[form][DIFF_W-1] || (form == 1 && charge_over);
      past_pad[form] = !diff_pad[form][DIFF_W-1] && !(form == 1 && charge_over);
      past_big[form] = !diff_big[form][DIFF_W-1] && !(form == 1 && charge_over);
    end
  end

  // Decide one T-CONT against the remaining capacity and records
  // A T-CONT with records has its ONU holding records, so the fill of held records pays no
  // charge. An ONU that came short in this round stays short, because C never grows and the
  // next unit of the ONU costs more than the C left, so its later T-CONTs get nothing. An ONU
  // refused for its charge alone stays shut to T-CONTs without records.
  assign live = i_valid & i_handled & (i_want != '0) & ~i_check.spent
      & ~(i_check.shut & (i_records == '0));
  assign records_fit = COUNT_W'(i_extra) <= i_free_records;
  assign takes = live & ~i_later & records_fit & first_fits;
  assign keeps = keep_ready & ~takes;
  assign full = takes ? want_fits : keep_fits;
  assign short = (takes | keeps) & ~full;
  assign refused = live & ~i_later & records_fit & ~takes;
  assign spent = short | (refused & i_check.holds);
  assign shut = refused & ~i_check.holds;
  assign short_form = takes;

  // Hold for a recalculation of a stale T-CONT, never during a fit, whose grant it waits for
  assign need_repair = live & i_fec & stale & ~repair_ready & ~i_fitting;
  assign need_fit = short & i_fec & past_big[short_form];

  // Give what a shortfall affords below one more codeword
  // Each form's shortfall is found from its own compares, and the decision then picks among
  // whole results, so no sum waits on it. A large shortfall leaves C as it is until its fit
  // gives the grant and the C after it, and the grant given here stands for nothing until then.
  always_comb begin
    for (int form = 0; form < 2; form++) begin
      short_given[form] = UNIT_W'(diff_rest[form]);
      short_capacity[form] = '0;
      if (i_fec && past_pad[form]) begin
        short_given[form] = UNIT_W'(diff_trim[form]);
      end else if (i_fec && !within_room[form]) begin
        short_given[form] = UNIT_W'(room);
        short_capacity[form] = UNIT_W'(diff_room[form]);
      end
      if (i_fec && past_big[form]) begin
        short_capacity[form] = i_capacity;
      end
    end
  end

  // Pick the results with the compare that decides a taking last
  // With no taking, a T-CONT with records or in a later round fills what it holds.
  assign keep_ready = live & (i_later | (i_records != '0));
  assign take_given = want_fits ? i_want : short_given[1];
  assign take_capacity = want_fits ? capacity_want : short_capacity[1];
  assign keep_given = keep_ready ? (keep_fits ? i_keep : short_given[0]) : '0;
  assign keep_capacity = keep_ready ? (keep_fits ? capacity_keep : short_capacity[0]) : i_capacity;
  assign given_now = takes ? take_given : keep_given;
  assign capacity_nxt = takes ? take_capacity : keep_capacity;
  assign free_nxt = takes ? i_free_records - COUNT_W'(i_extra) : i_free_records;

  // Hand a large shortfall to the fit, FIT(L(d) + A) - d, beyond the open codeword
  always_comb begin
    for (int form = 0; form < 2; form++) begin
      o_excess[form] = UNIT_W'(diff_room[form]);
    end
  end

  assign o_hold = need_repair;
  assign o_need_repair = need_repair;
  assign o_repair_committed = i_check.committed;
  assign o_repair_forward = forward_given;
  assign o_repair_base = i_check.base;
  assign o_live = live;
  assign o_takes = takes;
  assign o_spent = spent;
  assign o_shut = shut;
  assign o_need_fit = need_fit;
  assign o_given = given_now;
  assign o_capacity = capacity_nxt;
  assign o_free_records = free_nxt;
  assign o_room = room;

`ifndef SYNTHESIS
  // The limits as sums, for the checks of the differences
  logic [UNIT_W:0] charge_due;
  logic [LIMIT_W-1:0] limit_want;
  logic [1:0][LIMIT_W-1:0] limit_room;
  assign charge_due = i_check.due;
  assign limit_want = LIMIT_W'(charge_due) + LIMIT_W'(cost_want);
  assign limit_room[0] = LIMIT_W'(room);
  assign limit_room[1] = LIMIT_W'(charge_due) + LIMIT_W'(room);

  // Each difference's sign is its compare, and the check of the total is a plain compare
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> want_fits == (LIMIT_W'(i_capacity) >= limit_want)
      && within_room[1] == (LIMIT_W'(i_capacity) <= limit_room[1])
      && (!i_fec || past_pad[1] == (LIMIT_W'(i_capacity) > limit_room[1] + LIMIT_W'(parity)))
      && (!i_fec || past_big[0] == (LIMIT_W'(i_capacity) >= limit_room[0] + LIMIT_W'(parity)
      + LIMIT_W'(ROOM_W'(DATA_BASE) << i_shift)))
      && stale == (i_granted != SPEC_W'(i_check.committed) + SPEC_W'(forward_given)));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes |-> COUNT_W'(i_extra) <= i_free_records);

  // A taking pays its charge and its cost from C and never leaves C below 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && full |-> LIMIT_W'(i_capacity) >= limit_want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      takes && !i_hold && !need_fit |-> LIMIT_W'(i_capacity)
      >= LIMIT_W'(charge_due) + LIMIT_W'(capacity_nxt));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !need_fit |-> LIMIT_W'(i_capacity) >= LIMIT_W'(short_form ? charge_due : '0)
      + LIMIT_W'(given_now) + LIMIT_W'(capacity_nxt));

  // Nothing exceeds the want, a shortfall gives less than its target
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_hold && !need_fit |-> given_now <= i_want);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !i_hold && !need_fit |-> given_now < (takes ? i_want : i_keep));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_hold && !need_fit |-> i_capacity - capacity_nxt >= given_now);

  // Without FEC the charge of a unit is the unit, and a shortfall leaves no capacity
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_fec |-> cost_want == COST_FIG_W'(i_want)
      && cost_keep == COST_FIG_W'(i_keep) && cost_first == COST_FIG_W'(1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short && !i_fec |-> capacity_nxt == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> i_fec);

  // A large shortfall comes once: after any shortfall the capacity is below one codeword
  logic fitted_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      fitted_r <= 1'b0;
    end else if (need_fit && !i_hold) begin
      fitted_r <= 1'b1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short && !i_hold && i_fec && !need_fit |-> capacity_nxt <= UNIT_W'(parity));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_fit && !i_hold |-> !fitted_r);

  // The recalculation holds of a computation stay within their bound
  localparam int HOLD_BOUND = 108;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> ##[1:REPAIR_LATENCY] !o_hold);

  // A later round takes nothing new, it gives only inside the records held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_later |-> !takes);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_hold, i_fitting, i_load, o_hold}
  ));
`endif

endmodule
